# Proofs, every job under dv/formal, then the properties that live only in the
# proof wrappers and bind files in simulation. FORMAL_CORES caps the solvers and
# builds that run at once, shared through make's job slots, which sby takes too.
FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)
FORMAL_CORES ?= 3
FORMAL_TIMEOUT ?= 1200
FORMAL_SEEDS ?= 1 2 3
FORMAL_OUT := $(BUILD)/formal
FORMAL_SIM := $(FORMAL_OUT)/sim

# One target per task, or per job where the job has no tasks
formal_tasks = $(shell awk '/^\[/ { tasks = ($$0 == "[tasks]"); next } tasks && NF && !/^#/ { print $$1 }' $1)
formal_name = $(patsubst dv/formal/%.sby,%,$1)

define formal_proof
FORMAL_PROOFS += formal-proof/$(call formal_name,$1)$(if $2,/$2)
formal-proof/$(call formal_name,$1)$(if $2,/$2): $1
	+@dv/formal/prove $1 $(FORMAL_OUT)/$(call formal_name,$1) $$(FORMAL_TIMEOUT) $2
endef

FORMAL_PROOFS :=
$(foreach job,$(FORMAL_JOBS),$(foreach task,$(or $(call formal_tasks,$(job)),-),\
  $(eval $(call formal_proof,$(job),$(filter-out -,$(task))))))

# Start the two long inductions and the long cover first, so that the short
# proofs and the testbench builds fill the spare slot
FORMAL_FIRST := formal-proof/alloc/wk_alloc/prove formal-proof/droop/droop_bound/prove formal-proof/alloc/wk_alloc/cover
FORMAL_ORDER := $(filter $(FORMAL_PROOFS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))

FORMAL_TBS := tb_alloc_4 tb_droop_bound tb_dvfs_seq tb_damp_depth tb_phase_lane tb_share_coord
FORMAL_RUNS := $(foreach tb,$(FORMAL_TBS),$(FORMAL_SEEDS:%=formal-sva/$(tb)/%))

.PHONY: formal formal-proofs formal-sva formal-all $(FORMAL_PROOFS) $(FORMAL_RUNS)

# Run everything in one make with its own slots, and go on past a failure so
# that every job reports
formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no jobs found under dv/formal"; exit 1; }
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_CORES) BUILD_JOBS=1 formal-all; status=$$?; \
	if [ $$status = 0 ]; then echo "formal: PASS in $$(( $$(date +%s) - start )) s"; \
	else echo "formal: FAILED in $$(( $$(date +%s) - start )) s"; fi; exit $$status

formal-all: $(FORMAL_ORDER) $(FORMAL_RUNS)
formal-proofs: $(FORMAL_ORDER)
formal-sva: $(FORMAL_RUNS)

# Run a testbench once per seed: testbench, binary, extra options
define formal_run
$(FORMAL_SEEDS:%=formal-sva/$1/%): formal-sva/$1/%: $2
	@log=$(FORMAL_SIM)/$1.$$*.log; \
	if $2 $3 +verilator+seed+$$* > $$$$log 2>&1; then echo "formal-sva: $1 seed $$* PASS"; \
	else echo "formal-sva: $1 seed $$* FAIL (log in $$$$log)"; exit 1; fi
endef

$(eval $(call formal_run,tb_alloc_4,$(FORMAL_SIM)/tb_alloc_4/tb_alloc,--seed $$*))
$(eval $(call formal_run,tb_droop_bound,$(FORMAL_SIM)/tb_droop_bound/tb_droop_bound,))
$(eval $(call formal_run,tb_dvfs_seq,$(FORMAL_SIM)/tb_dvfs_seq/tb_dvfs_seq,))
$(eval $(call formal_run,tb_damp_depth,$(FORMAL_SIM)/tb_damp_depth/tb_damp_depth,))
$(eval $(call formal_run,tb_phase_lane,$(FORMAL_SIM)/tb_phase_lane/tb_phase_lane,))
$(eval $(call formal_run,tb_share_coord,$(FORMAL_SIM)/tb_share_coord/tb_share_coord,))

# Build a testbench of the proof files: testbench, sources, extra options
define formal_tb
$(FORMAL_SIM)/$1/$1: $(RTL_SOURCES) $2
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "formal-sva: build $1"
	@start=$$$$(date +%s); \
	$$(SIM_VERILATE) --binary --timing --assert -Wno-fatal -j $$(BUILD_JOBS) $3 --top-module $1 \
	  $$(WAIVERS) -F rtl/wk_pcu.f $2 -Mdir $$(@D) -o $1 > $$(@D)/build.log 2>&1 \
	  || { tail -30 $$(@D)/build.log; echo "formal-sva: $1 build FAILED (log in $$(@D)/build.log)"; exit 1; }; \
	echo "formal-sva: $1 built in $$$$(( $$$$(date +%s) - start )) s"
endef
$(eval $(call formal_tb,tb_droop_bound,dv/formal/droop/fv_droop_bound.sv dv/formal/droop/tb_droop_bound.sv))
$(eval $(call formal_tb,tb_damp_depth,dv/formal/damp/fv_damp_depth.sv dv/formal/damp/tb_damp_depth.sv))
$(eval $(call formal_tb,tb_phase_lane,dv/formal/phase/fv_phase_checks.sv dv/formal/phase/fv_phase_lane.sv dv/formal/phase/tb_phase_lane.sv))
$(eval $(call formal_tb,tb_share_coord,dv/formal/share/fv_share_coord.sv dv/formal/share/tb_share_coord.sv))
$(eval $(call formal_tb,tb_dvfs_seq,dv/formal/dvfs/fv_dvfs_seq.sv dv/formal/dvfs/tb_dvfs_seq.sv,-DPLANT_CHECK -DLDO_LANES))

# The allocator testbench with the pass invariants bound in, in its own folder
# so that it never races the copy that make test builds
$(FORMAL_SIM)/tb_alloc_4/tb_alloc: $(RTL_SOURCES) $(HARNESS_DEPS) $(wildcard dv/tb/alloc/*) $(wildcard dv/formal/alloc/*.sv)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "formal-sva: build tb_alloc_4 with the pass invariants"
	@start=$$(date +%s); \
	$(SIM_VERILATE) $(SIM_FLAGS) --top-module wk_alloc -GNUM_CORES=4 $(WAIVERS) -F rtl/wk_pcu.f \
	  dv/formal/alloc/fv_alloc_invariants.sv -CFLAGS "$(CXX_FLAGS) -DWK_NUM_CORES=4" \
	  -Mdir $(@D) -o tb_alloc $(addprefix $(ROOT)/,$(TB_SOURCES_alloc)) > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "formal-sva: tb_alloc_4 build FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "formal-sva: tb_alloc_4 built in $$(( $$(date +%s) - start )) s"
