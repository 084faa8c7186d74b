# Equivalence of the netlists with the RTL, and the gate-level test

GATE_DIR := $(BUILD)/gate
GATE_CLOCK := i_clk
GATE_RESET := i_rst_n

# Netlists that are proved, each a top, its parameters and the modules kept
# as boxes. The default build is too large for one proof, so each unit is
# proved alone and the top with every unit as a box.
GATE_UNITS := sense droop decim goertzel resdet telem damp cap alloc dvfs ldo phase share regs
GATE_DEFAULT_ITEMS := default_top $(GATE_UNITS:%=default_%)
GATE_TOP_reduced := $(TOP)
GATE_PARAMS_reduced := NUM_CORES=4 NUM_SITES=1 NUM_BINS=2
GATE_TOP_default_top := $(TOP)
GATE_BOXES_default_top := $(GATE_UNITS:%=wk_%)
$(foreach unit,$(GATE_UNITS),$(eval GATE_TOP_default_$(unit) := wk_$(unit)))

# ASAP7 RVT cells at the slow corner, with the RAM macros last
GATE_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_CELL_LIBS := $(addprefix $(GATE_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_MACROS := fakeram7_128x64 fakeram7_256x32
GATE_MACRO_LIBS := $(GATE_MACROS:%=$(GATE_LIB_DIR)/%.lib)
GATE_MACRO_MODELS := $(GATE_MACROS:%=$(ROOT)/rtl/models/%.sv)
GATE_LIBS := $(GATE_CELL_LIBS) $(GATE_MACRO_LIBS)

# Cell models for simulation
GATE_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Routed netlist of the reduced build from make pnr, the stages of the
# synthesis it was placed from, and the file list of the sources that layout
# took, with their parameters
ROUTED_SIZE ?= cores4_sites1_bins2
ROUTED_BUILD ?= $(BUILD)/pnr/$(ROUTED_SIZE)
ROUTED_NETLIST ?= $(ROUTED_BUILD)/flow/results/asap7/$(TOP)/base/6_final.v
ROUTED_STAGES ?= $(ROUTED_BUILD)/synth/stages
ROUTED_FILES ?= $(ROUTED_BUILD)/design.f
ROUTED_KEYS ?=

# Proof folder of the routed netlist, one per size, so that a pass of one
# size is never taken for another
ROUTED_DIR = $(GATE_DIR)/routed_$(ROUTED_SIZE)

.PHONY: equiv gate equiv-reduced equiv-routed equiv-default

equiv: equiv-reduced equiv-routed equiv-default
	@cat $(GATE_DIR)/reduced/eq/summary.txt $(ROUTED_DIR)/eq/summary.txt

equiv-reduced: $(GATE_DIR)/reduced/eq/pass
equiv-routed: $(ROUTED_DIR)/eq/pass
equiv-default: $(GATE_DEFAULT_ITEMS:%=$(GATE_DIR)/%/eq/pass)
	@cat $(GATE_DIR)/default_*/eq/summary.txt
	@awk '{ cells += $$2; seconds += $$4 } END { printf "default: %d cells in %d netlists, %d s\n", cells, NR, seconds }' \
	  $(GATE_DIR)/default_*/eq/summary.txt

# Keep the netlists and references that the proofs and the simulation share
.PRECIOUS: $(GATE_DIR)/%/synth/net.v $(GATE_DIR)/%/ref/ref.v

# Design files without the macro models
$(GATE_DIR)/design.f: $(RTL_SOURCES)
	@mkdir -p $(@D)
	@awk '/^[[:space:]]*($$|\/\/|#)/ || /models\// { next } /^[-+]/ { print; next } \
	  { print "$(ROOT)/rtl/" $$1 }' rtl/wk_pcu.f > $@

# Synthesize one netlist
$(GATE_DIR)/%/synth/net.v: $(GATE_DIR)/design.f $(ROOT)/syn/wk_pcu.sdc
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "gate: synthesize $*"
	@start=$$(date +%s); \
	$(call signoff_synth,$(@D),$<,$(GATE_TOP_$*),$(GATE_RESET),$(GATE_PARAMS_$*),$(GATE_LIBS),$(ROOT)/syn/wk_pcu.sdc,$(GATE_BOXES_$*)) \
	  || { tail -20 $(@D)/synth.log; echo "gate: synthesis of $* FAILED"; exit 1; }; \
	cells=$$($(SIGNOFF_SYNTH_CELLS) $(@D)/synth.log); \
	test -n "$$cells" || { echo "gate: no cell count in $(@D)/synth.log"; exit 1; }; \
	echo "$$cells" > $(@D)/cells.txt; \
	echo "gate: $* has $$cells cells, synthesized in $$(( $$(date +%s) - start )) s"

# Write the reference of one netlist
$(GATE_DIR)/%/ref/ref.v: $(GATE_DIR)/design.f
	@mkdir -p $(@D)
	@echo "gate: reference of $*"
	@$(call signoff_ref,$(@D),$<,$(GATE_TOP_$*),$(GATE_PARAMS_$*),$(GATE_MACRO_LIBS),$(GATE_MACROS),$(GATE_MACRO_MODELS),$(GATE_BOXES_$*)) \
	  || { tail -20 $(@D)/ref.log; echo "gate: reference of $* FAILED"; exit 1; }

# Prove a netlist: folder, reference folder, netlist, stages, cell count,
# top, extra keys
define gate_prove
	@rm -rf $1
	@mkdir -p $1/in
	@cp $2/ref.v $2/ref.v.boxes $1/in/
	@cp $3 $1/in/net.v
	@cp -r $4 $1/in/stages
	@$(call signoff_job,$1,$6,$(GATE_CLOCK),$(GATE_LIBS),$7)
	@echo "gate: prove $(notdir $(patsubst %/eq,%,$1)) against the RTL ($5 cells)"
	@start=$$(date +%s); \
	$(call signoff_prove,$1); status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$(notdir $(patsubst %/eq,%,$1)): $5 cells, $$seconds s, $$(cat $1/result.txt)" | tee $1/summary.txt; \
	grep -o 'Verdict: .*' $1/run.log | fold -s -w 100 | sed 's/^/  /'; \
	test $$status -eq 0 || { tail -20 $1/run.log; exit 1; }
	@touch $1/pass
endef

# Prove each synthesized netlist
$(GATE_DIR)/%/eq/pass: $(GATE_DIR)/%/synth/net.v $(GATE_DIR)/%/ref/ref.v
	$(call gate_prove,$(@D),$(GATE_DIR)/$*/ref,$<,$(GATE_DIR)/$*/synth/stages,$$(cat $(GATE_DIR)/$*/synth/cells.txt),$(GATE_TOP_$*))

# Write the reference of the routed netlist from the sources that layout took.
# It follows the netlist, not the file list, because make would copy the list
# afresh from newer RTL and prove the layout against sources that it never read.
$(ROUTED_DIR)/ref/ref.v: $(wildcard $(ROUTED_NETLIST))
	@test -f $(ROUTED_FILES) || { echo "gate: no layout file list at $(ROUTED_FILES)"; exit 1; }
	@mkdir -p $(@D)
	@echo "gate: reference of the routed netlist, from $(ROUTED_FILES)"
	@$(call signoff_ref,$(@D),$(ROUTED_FILES),$(TOP),,$(GATE_MACRO_LIBS),$(GATE_MACROS),$(GATE_MACRO_MODELS),) \
	  || { tail -20 $(@D)/ref.log; echo "gate: reference of the routed netlist FAILED"; exit 1; }

# Prove the routed netlist of the reduced build
$(ROUTED_DIR)/eq/pass: $(ROUTED_DIR)/ref/ref.v $(wildcard $(ROUTED_NETLIST))
	@test -f $(ROUTED_NETLIST) || { echo "gate: no routed netlist at $(ROUTED_NETLIST)"; exit 1; }
	@test -d $(ROUTED_STAGES) || { echo "gate: no synthesis stages at $(ROUTED_STAGES)"; exit 1; }
	@mkdir -p $(@D)
	@$(call signoff_count,$(@D),$(ROUTED_NETLIST),$(TOP),$(GATE_LIBS)) > $(ROUTED_DIR)/counts.txt 2>&1 \
	  || { tail $(ROUTED_DIR)/counts.txt; exit 1; }
	$(call gate_prove,$(@D),$(ROUTED_DIR)/ref,$(ROUTED_NETLIST),$(ROUTED_STAGES),$$(awk '/ cells$$/ { print $$1; exit }' $(ROUTED_DIR)/counts.txt),$(TOP),$(ROUTED_KEYS))

# Run the top-level test on a netlist: folder, netlist
define gate_sim
	@mkdir -p $1
	@printf '%s\n' $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) $2 $(ROOT)/dv/gate/tb_gate.sv > $1/files.f
	@echo "gate: simulate $2 from unknown state"
	@$(call signoff_gate_sim,$1,$1/files.f,tb_gate) \
	  || { grep -E 'gate:|rror' $1/sim.log | tail -20; echo "gate: FAILED"; exit 1; }
	@grep '^gate:' $1/sim.log
	@grep -q '^gate: PASS' $1/sim.log || { echo "gate: FAILED, no pass line"; exit 1; }
endef

.PHONY: gate-routed

# Synthesized netlist of the reduced build
gate: $(GATE_DIR)/reduced/synth/net.v
	$(call gate_sim,$(GATE_DIR)/sim,$<)

# Routed netlist of the reduced build, which has the same ports
gate-routed:
	@test -f $(ROUTED_NETLIST) || { echo "gate: no routed netlist at $(ROUTED_NETLIST)"; exit 1; }
	$(call gate_sim,$(GATE_DIR)/sim_routed,$(ROUTED_NETLIST))
