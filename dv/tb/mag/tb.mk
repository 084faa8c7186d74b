# Magnitude engine testbench, built without VPI; MAG_FILELIST can point the build at a copy of the RTL

TB_SOURCES_mag = $(wildcard dv/tb/mag/*.cpp)
TB_BINS += $(BUILD)/tb_mag/tb_mag
MAG_FILELIST ?= rtl/wk_pcu.f

$(BUILD)/tb_mag/tb_mag: $(RTL_SOURCES) $(MODEL_DEPS) $(MAG_FILELIST) $(wildcard dv/tb/mag/* dv/tb/common/*)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build: tb_mag"
	@start=$$(date +%s); \
	{ $(TB_VERILATE) $(filter-out --vpi,$(TB_FLAGS)) --top-module wk_goertzel_mag -GNUM_BINS=8 $(WAIVERS) -F $(MAG_FILELIST) \
	    $(call cov_verilate,wk_goertzel_mag) -CFLAGS "$(CXX_FLAGS)" \
	    -Mdir $(@D) -o tb_mag $(addprefix $(ROOT)/,$(TB_SOURCES_mag)) $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vwk_goertzel_mag.mk; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: tb_mag FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: tb_mag done in $$(( $$(date +%s) - start )) s"
