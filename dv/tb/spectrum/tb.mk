# Spectrum chain testbench, as tb_spectrum_<sites><bins> (two digits each) or
# tb_spectrum for 16 sites of 16 bins

# Optimization of the chain's model. At -O1 tb_spectrum.1 ran 12% slower.
SPECTRUM_OPT ?= -O2

# The reference scripts' byte-code cache appears when the tests first import
# them, so it stays out of the dependencies.
SPECTRUM_TB_DEPS := $(RTL_SOURCES) $(MODEL_DEPS) \
  $(filter-out %/__pycache__,$(wildcard dv/tb/spectrum/* dv/tb/common/* dv/spectrum/*))

# Build one chain: sites, bins, folder. The chain reads no signal through VPI,
# and leaving it out makes the simulation about ten times faster.
# The root goes to the testbench's own object alone, so that the chain's model
# built in a mutant copy, under another root, still comes from the compiler cache.
define spectrum_tb_build
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build: $3"
	@start=$$(date +%s); \
	{ $(TB_VERILATE) $(filter-out --vpi,$(TB_FLAGS)) --top-module wk_spectrum_chain -GNUM_SITES=$1 -GNUM_BINS=$2 $(WAIVERS) \
	    -F rtl/wk_pcu.f dv/tb/spectrum/wk_spectrum_chain.sv $(call cov_verilate,wk_spectrum_chain) \
	    -CFLAGS "$(CXX_FLAGS) $(SPECTRUM_OPT) -DWK_NUM_SITES=$1 -DWK_NUM_BINS=$2" \
	    -Mdir $(@D) -o tb_spectrum $(ROOT)/dv/tb/spectrum/tb_spectrum.cpp $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vwk_spectrum_chain.mk \
	    --eval "tb_spectrum.o: CPPFLAGS += -DWK_ROOT='\"$(ROOT)\"'"; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: $3 FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: $3 done in $$(( $$(date +%s) - start )) s"
endef

$(BUILD)/tb_spectrum/tb_spectrum: $(SPECTRUM_TB_DEPS)
	$(call spectrum_tb_build,16,16,tb_spectrum)

$(BUILD)/tb_spectrum_%/tb_spectrum: $(SPECTRUM_TB_DEPS)
	$(call spectrum_tb_build,$(shell echo $* | cut -c1-2 | sed 's/^0//'),$(shell echo $* | cut -c3-4 | sed 's/^0//'),tb_spectrum_$*)
