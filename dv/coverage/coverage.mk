# Line, branch and cover-point coverage

COV_DIR := $(BUILD)/coverage
VERILATOR_COVERAGE ?= verilator_coverage

# Line points (every block, and every if, else and case arm) and branch
# points (both arms of each conditional operator) come with --coverage-line,
# and the cover properties with --coverage-user. Toggle coverage stays off.
COV_FLAGS := --coverage-line --coverage-user

# Model optimization; -O0 builds the whole design in a quarter of the time.
# Verilator's model rules put the user's C++ options after OPT_FAST, so the
# optimization level of CXX_FLAGS is taken out to let COV_OPT apply.
COV_OPT ?= -O0
COV_OPT_FLAGS := $(foreach opt,OPT_FAST OPT_SLOW OPT_GLOBAL,-MAKEFLAGS $(opt)=$(COV_OPT))
COV_CXX_FLAGS := $(filter-out -O%,$(CXX_FLAGS))

COV_SV := $(ROOT)/dv/coverage/wk_cover_points.sv $(ROOT)/dv/coverage/wk_coverage_dump.sv
COV_CPP := $(ROOT)/dv/coverage/wk_coverage_dump.cpp
COV_DEPS := $(RTL_SOURCES) $(COV_SV) $(COV_CPP) dv/coverage/coverage.mk

.PHONY: coverage

# Build, run the test list, merge and report
coverage:
	@$(PYTHON) dv/coverage/run_coverage --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --build $(BUILD)

# Bind the writer into the top of each build
$(COV_DIR)/top_%.sv:
	@mkdir -p $(@D)
	@echo "bind $* wk_coverage_dump u_coverage_dump ();" > $@

# Build one coverage model: folder, top, binary, Verilator options, C++ options, C++ sources
define cov_build
	@mkdir -p $(@D)
	@rm -f $@
	@echo "coverage build: $1"
	@start=$$(date +%s); \
	$(VERILATOR) $4 $(COV_FLAGS) $(COV_OPT_FLAGS) --top-module $2 $(WAIVERS) $(COV_SV) $(COV_DIR)/top_$2.sv \
	  -CFLAGS "$5" -Mdir $(@D) -o $3 $6 $(COV_CPP) \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "coverage build: $1 FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "coverage build: $1 done in $$(( $$(date +%s) - start )) s"
endef

# Top-level harness, one per build
$(COV_DIR)/sim_%/wk_sim: $(COV_DEPS) $(HARNESS_DEPS) $(COV_DIR)/top_wk_pcu.sv
	$(call cov_build,sim_$*,wk_pcu,wk_sim,$(SIM_FLAGS) -F rtl/builds/$*.f,$(COV_CXX_FLAGS) $(call harness_defines,$*),$(addprefix $(ROOT)/,$(HARNESS_SOURCES)))

# Unit testbenches, with the options of their own builds
$(COV_DIR)/tb_alloc_%/tb_alloc: $(COV_DEPS) $(HARNESS_DEPS) $(wildcard dv/tb/alloc/*) $(COV_DIR)/top_wk_alloc.sv
	$(call cov_build,tb_alloc_$*,wk_alloc,tb_alloc,$(SIM_FLAGS) -GNUM_CORES=$* -F rtl/wk_pcu.f,$(COV_CXX_FLAGS) -DWK_NUM_CORES=$*,$(addprefix $(ROOT)/,$(TB_SOURCES_alloc)))

$(COV_DIR)/tb_dvfs/tb_dvfs: $(COV_DEPS) $(HARNESS_DEPS) $(wildcard dv/tb/dvfs/*) $(COV_DIR)/top_wk_dvfs.sv
	$(call cov_build,tb_dvfs,wk_dvfs,tb_dvfs,$(SIM_FLAGS) -GNUM_CORES=32 -F rtl/wk_pcu.f,$(COV_CXX_FLAGS) -DWK_NUM_CORES=32,$(addprefix $(ROOT)/,$(TB_SOURCES_dvfs)))

$(COV_DIR)/tb_dvfs_%/tb_dvfs: $(COV_DEPS) $(HARNESS_DEPS) $(wildcard dv/tb/dvfs/*) $(COV_DIR)/top_wk_dvfs.sv
	$(call cov_build,tb_dvfs_$*,wk_dvfs,tb_dvfs,$(SIM_FLAGS) -GNUM_CORES=$* -F rtl/wk_pcu.f,$(COV_CXX_FLAGS) -DWK_NUM_CORES=$*,$(addprefix $(ROOT)/,$(TB_SOURCES_dvfs)))

$(COV_DIR)/tb_cordic/tb_cordic: $(COV_DEPS) $(wildcard dv/tb/cordic/* dv/tb/common/*) $(COV_DIR)/top_wk_cordic.sv
	$(call cov_build,tb_cordic,wk_cordic,tb_cordic,$(filter-out --vpi,$(SIM_FLAGS)) -F rtl/wk_pcu.f,$(COV_CXX_FLAGS),$(addprefix $(ROOT)/,$(TB_SOURCES_cordic)))

$(COV_DIR)/tb_mag/tb_mag: $(COV_DEPS) $(wildcard dv/tb/mag/* dv/tb/common/*) $(COV_DIR)/top_wk_goertzel_mag.sv
	$(call cov_build,tb_mag,wk_goertzel_mag,tb_mag,$(filter-out --vpi,$(SIM_FLAGS)) -GNUM_BINS=8 -F rtl/wk_pcu.f,$(COV_CXX_FLAGS),$(addprefix $(ROOT)/,$(TB_SOURCES_mag)))

# Spectrum chain: sites, bins
cov_spectrum_flags = $(filter-out --vpi,$(SIM_FLAGS)) -GNUM_SITES=$1 -GNUM_BINS=$2 -F rtl/wk_pcu.f $(ROOT)/dv/tb/spectrum/wk_spectrum_chain.sv
cov_spectrum_cxx = $(COV_CXX_FLAGS) -DWK_NUM_SITES=$1 -DWK_NUM_BINS=$2 -DWK_ROOT=\\\"$(ROOT)\\\"
cov_spectrum_size = $(shell echo $1 | cut -c$2 | sed 's/^0//')

$(COV_DIR)/tb_spectrum/tb_spectrum: $(COV_DEPS) $(SPECTRUM_TB_DEPS) $(COV_DIR)/top_wk_spectrum_chain.sv
	$(call cov_build,tb_spectrum,wk_spectrum_chain,tb_spectrum,$(call cov_spectrum_flags,16,16),$(call cov_spectrum_cxx,16,16),$(ROOT)/dv/tb/spectrum/tb_spectrum.cpp)

$(COV_DIR)/tb_spectrum_%/tb_spectrum: $(COV_DEPS) $(SPECTRUM_TB_DEPS) $(COV_DIR)/top_wk_spectrum_chain.sv
	$(call cov_build,tb_spectrum_$*,wk_spectrum_chain,tb_spectrum,$(call cov_spectrum_flags,$(call cov_spectrum_size,$*,1-2),$(call cov_spectrum_size,$*,3-4)),$(call cov_spectrum_cxx,$(call cov_spectrum_size,$*,1-2),$(call cov_spectrum_size,$*,3-4)),$(ROOT)/dv/tb/spectrum/tb_spectrum.cpp)
