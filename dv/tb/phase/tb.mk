# Phase tracker testbench of 8 bins, as tb_phase at one site or tb_phase_<sites>, built
# without VPI

TB_SOURCES_phase = $(wildcard dv/tb/phase/*.cpp) dv/model/phase_ref.cpp
PHASE_TB_DEPS := $(RTL_SOURCES) $(MODEL_DEPS) $(wildcard dv/tb/phase/* dv/tb/common/* dv/model/phase_ref.*)
TB_BINS += $(BUILD)/tb_phase/tb_phase $(BUILD)/tb_phase_2/tb_phase

# Build one testbench: sites, folder. The root goes to the testbench's own
# object alone, so that a mutant copy's model still comes from the compiler cache.
define phase_tb_build
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build: $2"
	@start=$$(date +%s); \
	{ $(TB_VERILATE) $(filter-out --vpi,$(TB_FLAGS)) --top-module wk_phase -GNUM_SITES=$1 -GNUM_BINS=8 $(WAIVERS) \
	    -F rtl/wk_pcu.f $(call cov_verilate,wk_phase) \
	    -CFLAGS "$(CXX_FLAGS) -DWK_NUM_SITES=$1" \
	    -Mdir $(@D) -o tb_phase $(addprefix $(ROOT)/,$(TB_SOURCES_phase)) $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vwk_phase.mk \
	    --eval "tb_phase.o: CPPFLAGS += -DWK_ROOT='\"$(ROOT)\"'"; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: $2 FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: $2 done in $$(( $$(date +%s) - start )) s"
endef

$(BUILD)/tb_phase/tb_phase: $(PHASE_TB_DEPS)
	$(call phase_tb_build,1,tb_phase)

$(BUILD)/tb_phase_%/tb_phase: $(PHASE_TB_DEPS)
	$(call phase_tb_build,$*,tb_phase_$*)
