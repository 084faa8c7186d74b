# Commands of the equivalence proofs and the gate-level simulation

SIGNOFF_THREADS ?= 3
SIGNOFF_BUDGET_S ?= 3600
SIGNOFF_BUDGET_GB ?= 12
SIGNOFF_SYNTH ?= gatesyn
SIGNOFF_CHECKER ?= eqcheck
SIGNOFF_SIM ?= poppy sim

# Synthesize for the proof: folder, file list, top, reset, parameters,
# libraries, constraints, modules kept as boxes. Registers keep their
# polarity, and the inner stages are kept as hints for the checker. Boxes
# that take parameters are named by them, as the reference names them.
define signoff_synth
cd $1 && $(SIGNOFF_SYNTH) --top $3 --reset $4 $(foreach p,$5,-G $p) \
  $(foreach lib,$6,--lib $(lib)) $(foreach box,$8,--blackbox $(box)) \
  $(if $8,--boxes-by-parameters) --sdc $7 --same-polarity \
  --stages stages --stat stat.txt --threads $(SIGNOFF_THREADS) -o net.v -f $2 \
  > synth.log 2>&1
endef

# Cell count that synthesis reports
SIGNOFF_SYNTH_CELLS ?= sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p'

# Cell count of any netlist: folder, netlist, top, libraries
define signoff_count
cd $1 && $(SIGNOFF_SYNTH) counts --top $3 $(foreach lib,$4,--lib $(lib)) $2
endef

# Write the reference: folder, file list, top, parameters, macro libraries,
# macro modules, macro models, other modules kept as boxes. The boxes are
# compared at their pins.
define signoff_ref
cd $1 && $(SIGNOFF_SYNTH) ref --top $3 $(foreach p,$4,-G $p) \
  $(foreach lib,$5,--lib $(lib)) $(foreach box,$6 $8,--blackbox $(box)) \
  $(if $8,--boxes-by-parameters) \
  --findings ref.findings -o ref.v $7 -f $2 > ref.log 2>&1
endef

# Write the job: folder, top, clock, libraries, extra keys. The inputs lie in
# in/ below the folder where the checker runs. Reads past the end of an array
# are x in the reference (the findings list them), so x is taken as don't-care.
define signoff_job
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$2'"; \
  echo "verilog_design2_top: '$2'"; \
  echo "liberty_files: [$(subst $(signoff_space),$(signoff_comma) ,$(strip $(foreach lib,$4,'$(lib)')))]"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "coarse_cells: true"; \
  echo "clock: ['$3']"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(SIGNOFF_THREADS)"; \
  echo "budget_wall_s: $(SIGNOFF_BUDGET_S)"; \
  echo "budget_rss_gb: $(SIGNOFF_BUDGET_GB)"; \
  echo "report_json: report.json"; \
  echo "log_file: eqcheck.log"; \
  $(foreach key,$5,echo "$(subst =,: ,$(key))";) \
} > $1/job.yaml
endef
signoff_comma := ,
signoff_empty :=
signoff_space := $(signoff_empty) $(signoff_empty)

# Run the proof in its folder. Exit 0 alone is a pass; 2 is no answer.
define signoff_prove
cd $1 && $(SIGNOFF_CHECKER) --config job.yaml > run.log 2>&1; status=$$?; \
case $$status in \
  0) result="equivalent" ;; \
  1) result="NOT EQUIVALENT" ;; \
  2) result="NO ANSWER" ;; \
  3) result="NETLIST REFUSED" ;; \
  4) result="JOB, LIBRARY OR REFERENCE REFUSED" ;; \
  *) result="CHECKER DID NOT RUN" ;; \
esac; \
echo "$$result (exit $$status)" > result.txt; \
test $$status -eq 0
endef

# Simulate the netlist from unknown state with cell models, no timing
define signoff_gate_sim
cd $1 && $(SIGNOFF_SIM) -f $2 -nospecify --top $3 --seed 1 --threads 1 > sim.log 2>&1
endef
