# Proofs, every job under dv/formal; a job with tasks must pass every task, and
# a job still running after FORMAL_TIMEOUT seconds fails. The properties that
# live only in the proof wrappers and bind files then run in simulation.
FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)
FORMAL_TIMEOUT ?= 1800
FORMAL_SEEDS ?= 1 2 3
FORMAL_SIM := $(BUILD)/formal/sim

.PHONY: formal formal-proofs formal-sva
formal: formal-proofs formal-sva

# Keep the simulator builds off the solvers' cores, even under make -j
.NOTPARALLEL: formal

formal-proofs:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no jobs found under dv/formal"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@fail=0; for job in $(FORMAL_JOBS); do \
	  unit=$$(basename $$(dirname $$job)); name=$$(basename $$job .sby); \
	  out=$(BUILD)/formal/$$unit/$$name; mkdir -p $$(dirname $$out); \
	  echo "formal: $$unit/$$name"; \
	  start=$$(date +%s); \
	  if timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $$out $$job > $$out.log 2>&1 && grep -q "DONE (PASS" $$out.log \
	     && ! grep -Eq "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" $$out.log; then \
	    echo "formal: $$unit/$$name PASS ($$(grep -c 'DONE (PASS' $$out.log) tasks, $$(( $$(date +%s) - start )) s)"; \
	  else echo "formal: $$unit/$$name FAIL (log in $$out.log)"; fail=1; fi; \
	done; exit $$fail

# Run a testbench binary once per seed: name, binary, extra options
define formal_seeds
	@fail=0; for seed in $(FORMAL_SEEDS); do \
	  log=$(FORMAL_SIM)/$1.$$seed.log; \
	  if $2 $3 +verilator+seed+$$seed > $$log 2>&1; then echo "formal-sva: $1 seed $$seed PASS"; \
	  else echo "formal-sva: $1 seed $$seed FAIL (log in $$log)"; fail=1; fi; \
	done; exit $$fail
endef

# Proof wrappers driven at random, and the allocator testbench with the pass invariants bound in
formal-sva: $(FORMAL_SIM)/tb_droop_bound/tb_droop_bound $(FORMAL_SIM)/tb_damp_depth/tb_damp_depth \
            $(FORMAL_SIM)/tb_dvfs_seq/tb_dvfs_seq $(FORMAL_SIM)/tb_alloc_4/tb_alloc
	$(call formal_seeds,tb_droop_bound,$(FORMAL_SIM)/tb_droop_bound/tb_droop_bound,)
	$(call formal_seeds,tb_damp_depth,$(FORMAL_SIM)/tb_damp_depth/tb_damp_depth,)
	$(call formal_seeds,tb_dvfs_seq,$(FORMAL_SIM)/tb_dvfs_seq/tb_dvfs_seq,)
	$(call formal_seeds,tb_alloc_4,$(FORMAL_SIM)/tb_alloc_4/tb_alloc,--seed $$seed)

# Build a wrapper testbench: unit folder, testbench name, extra options, checker file
define formal_wrapper_tb
$(FORMAL_SIM)/tb_$2/tb_$2: $(RTL_SOURCES) $(wildcard dv/formal/$1/*.sv)
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "formal-sva: build tb_$2"
	@$$(SIM_VERILATE) --binary --timing --assert -Wno-fatal -j $$(BUILD_JOBS) $3 --top-module tb_$2 \
	  $$(WAIVERS) -F rtl/wk_pcu.f dv/formal/$1/$(or $4,fv_$2.sv) dv/formal/$1/tb_$2.sv \
	  -Mdir $$(@D) -o tb_$2 > $$(@D)/build.log 2>&1 \
	  || { tail -30 $$(@D)/build.log; echo "formal-sva: tb_$2 build FAILED (log in $$(@D)/build.log)"; exit 1; }
endef
$(eval $(call formal_wrapper_tb,droop,droop_bound))
$(eval $(call formal_wrapper_tb,damp,damp_depth,,fv_damp_depth.sv))
$(eval $(call formal_wrapper_tb,dvfs,dvfs_seq,-DPLANT_CHECK))

$(FORMAL_SIM)/tb_alloc_4/tb_alloc: $(RTL_SOURCES) $(HARNESS_DEPS) $(wildcard dv/tb/alloc/*) $(wildcard dv/formal/alloc/*.sv)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "formal-sva: build tb_alloc_4 with the pass invariants"
	@$(SIM_VERILATE) $(SIM_FLAGS) --top-module wk_alloc -GNUM_CORES=4 $(WAIVERS) -F rtl/wk_pcu.f \
	  dv/formal/alloc/fv_alloc_invariants.sv -CFLAGS "$(CXX_FLAGS) -DWK_NUM_CORES=4" \
	  -Mdir $(@D) -o tb_alloc $(addprefix $(ROOT)/,$(TB_SOURCES_alloc)) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "formal-sva: tb_alloc_4 build FAILED (log in $(@D)/build.log)"; exit 1; }
