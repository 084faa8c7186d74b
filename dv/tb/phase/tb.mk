# Phase tracker testbench at one site of 8 bins, built without VPI

TB_SOURCES_phase = $(wildcard dv/tb/phase/*.cpp)
TB_BINS += $(BUILD)/tb_phase/tb_phase

$(BUILD)/tb_phase/tb_phase: $(RTL_SOURCES) $(MODEL_DEPS) $(wildcard dv/tb/phase/* dv/tb/common/*)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build: tb_phase"
	@start=$$(date +%s); \
	{ $(TB_VERILATE) $(filter-out --vpi,$(TB_FLAGS)) --top-module wk_phase -GNUM_SITES=1 -GNUM_BINS=8 $(WAIVERS) \
	    -F rtl/wk_pcu.f $(call cov_verilate,wk_phase) \
	    -CFLAGS "$(CXX_FLAGS) -DWK_ROOT=\\\"$(ROOT)\\\"" \
	    -Mdir $(@D) -o tb_phase $(addprefix $(ROOT)/,$(TB_SOURCES_phase)) $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vwk_phase.mk; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: tb_phase FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: tb_phase done in $$(( $$(date +%s) - start )) s"
