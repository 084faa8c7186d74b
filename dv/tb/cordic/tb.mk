# Coefficient CORDIC testbench, built without VPI, which it does not use and which slows it down

TB_SOURCES_cordic = $(wildcard dv/tb/cordic/*.cpp)
TB_BINS += $(BUILD)/tb_cordic/tb_cordic

$(BUILD)/tb_cordic/tb_cordic: $(RTL_SOURCES) $(MODEL_DEPS) $(wildcard dv/tb/cordic/* dv/tb/common/*)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build: tb_cordic"
	@start=$$(date +%s); \
	{ $(TB_VERILATE) $(filter-out --vpi,$(TB_FLAGS)) --top-module wk_cordic $(WAIVERS) -F rtl/wk_pcu.f \
	    $(call cov_verilate,wk_cordic) -CFLAGS "$(CXX_FLAGS)" \
	    -Mdir $(@D) -o tb_cordic $(addprefix $(ROOT)/,$(TB_SOURCES_cordic)) $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vwk_cordic.mk; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: tb_cordic FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: tb_cordic done in $$(( $$(date +%s) - start )) s"
