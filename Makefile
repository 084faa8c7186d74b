# Winkler-PCU build and check targets

include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:

ROOT := $(CURDIR)
BUILD ?= $(ROOT)/build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= $(JOBS)
VERILATOR ?= verilator
SLANG ?= slang
SBY ?= sby
STA ?= sta
FLOW_HOME ?= /opt/orfs/flow
PYTHON ?= python3

# Caches shared by every build and mutant copy: the compiler cache for the
# harness, which is most of a build's time, and the simulator's own
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_NOHASHDIR ?= 1
export SIM_CACHE ?= $(BUILD)/sim-cache

TOP := wk_pcu
BUILDS := default cores4 cores64 sites1 sites16 bins2 bins16 small sockets2
ALLOC_CORES := 4 32 64

# Parameters of each build, as NUM_CORES NUM_SITES NUM_BINS NUM_SOCKETS. The small
# build runs eight sockets and sockets2 runs two at the default sizes.
PARAMS_default := 32 8 8 8
PARAMS_cores4 := 4 8 8 8
PARAMS_cores64 := 64 8 8 8
PARAMS_sites1 := 32 1 8 8
PARAMS_sites16 := 32 16 8 8
PARAMS_bins2 := 32 8 2 8
PARAMS_bins16 := 32 8 16 8
PARAMS_small := 4 1 2 8
PARAMS_sockets2 := 32 8 8 2
harness_defines = -DWK_NUM_CORES=$(word 1,$(PARAMS_$1)) -DWK_NUM_SITES=$(word 2,$(PARAMS_$1)) \
  -DWK_NUM_BINS=$(word 3,$(PARAMS_$1)) -DWK_NUM_SOCKETS=$(word 4,$(PARAMS_$1))

RTL_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/builds/*.f rtl/*.vlt)
HARNESS_SOURCES := $(wildcard dv/harness/*.cpp dv/model/*.cpp)
HARNESS_DEPS := $(wildcard dv/harness/* dv/model/* dv/tb/common/* sw/*.h)
WAIVERS := rtl/wk_pcu.vlt

# Options shared by every simulation build
SIM_CHECKS := --vpi --assert --x-assign unique --x-initial unique -Wno-fatal

# Unit testbenches are built by Verilator, which counts coverage
TB_VERILATE ?= $(VERILATOR)

# Coverage of every model that make test runs, so that make coverage merges the
# data of that run: line and branch points, the cover properties bound into the
# units, and a writer bound into the top that saves the counts as the model ends.
# COVERAGE=0 builds plain models.
COVERAGE ?= 1
COV_SV := dv/coverage/wk_cover_points.sv dv/coverage/wk_coverage_dump.sv
COV_CPP := dv/coverage/wk_coverage_dump.cpp
ifeq ($(COVERAGE),1)
cov_verilate = --coverage-line --coverage-user +define+WK_COVERAGE_TOP=$1 $(COV_SV)
COV_SOURCES := $(ROOT)/$(COV_CPP)
endif

SIM_FLAGS := --cc --exe --build -j $(BUILD_JOBS) $(SIM_CHECKS)
CXX_FLAGS := -std=c++17 -O1 -I$(ROOT)/dv/harness -I$(ROOT)/dv/model -I$(ROOT)/dv/tb/common -I$(ROOT)/sw

# Unit testbenches, compiled by a recursive make that shares make's job slots
TB_FLAGS := --cc --exe $(SIM_CHECKS)

# Top-level builds. Verilator only writes the model, one C++ file per class and
# none grouped, and a recursive make compiles it. That way every build draws on
# the same job slots, and a mutant copy recompiles only the files that its change
# touches and takes the rest from the compiler cache.
SIM_FLAGS_TOP := --cc --exe $(SIM_CHECKS) --output-groups 0
SIM_CXX_FLAGS_TOP := -std=c++17 -I$(ROOT)/dv/harness -I$(ROOT)/dv/model -I$(ROOT)/dv/tb/common -I$(ROOT)/sw

# Optimization of the model's per-cycle code, its set-up code, the Verilator
# runtime and the harness. The per-cycle code stays at -O1, because at -O0 the
# default build's tests ran four to five times slower, and with coverage counts
# -O2 ran them no faster for 1.7 times the compile time. The runtime is built at
# -O3, which unrolls the assertion-control query that every cover property makes
# twice a cycle. The harness is built at -O2, so that its bit vectors and small
# accessors are inlined.
SIM_OPT_FAST ?= -O1
SIM_OPT_SLOW ?= -O0
SIM_OPT_GLOBAL ?= -O3
SIM_OPT_HARNESS ?= -O2

# Library headers that the harness files read, compiled once per build. Parsing
# them was most of each harness file's compile time. The harness's own headers
# stay out, because one edited while a build runs no longer matches its copy in
# the precompiled header and the build stops on redefinitions.
define SIM_HARNESS_PCH
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"
#include "V$(TOP).h"
endef

# Settings read after Verilator's own makefile
define SIM_BUILD_MK
OPT_FAST := $(SIM_OPT_FAST)
OPT_SLOW := $(SIM_OPT_SLOW)
OPT_GLOBAL := $(SIM_OPT_GLOBAL)
$$(VK_USER_OBJS): OPT_FAST := $(SIM_OPT_HARNESS) -include wk_harness.h -Winvalid-pch
$$(VK_USER_OBJS): wk_harness.h.gch
wk_harness.h.gch: wk_harness.h V$(TOP).h
	$$(OBJCACHE) $$(CXX) $$(CXXFLAGS) $$(CPPFLAGS) $(SIM_OPT_HARNESS) -x c++-header $$< -o $$@
endef

# Rebuild every model when its instrumentation or optimization changes
MODEL_OPTIONS := $(BUILD)/model_options.txt
MODEL_OPTIONS_TEXT := COVERAGE=$(COVERAGE) SIM_OPT_FAST=$(SIM_OPT_FAST) SIM_OPT_SLOW=$(SIM_OPT_SLOW) SIM_OPT_GLOBAL=$(SIM_OPT_GLOBAL) SIM_OPT_HARNESS=$(SIM_OPT_HARNESS)
$(shell mkdir -p $(BUILD) && { echo '$(MODEL_OPTIONS_TEXT)' | cmp -s - $(MODEL_OPTIONS) || echo '$(MODEL_OPTIONS_TEXT)' > $(MODEL_OPTIONS); })
MODEL_DEPS := $(MODEL_OPTIONS) $(COV_SV) $(COV_CPP)

.PHONY: all lint test elab formal synth mutants measure sims tbs clean tool-list
all: lint test elab

# Lint each build with Verilator and slang
LINT_STAMPS := $(BUILDS:%=$(BUILD)/lint/%.ok)
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) $(LINT_STAMPS)
	@echo "lint: $(words $(BUILDS)) builds clean"

$(BUILD)/lint/%.ok: $(RTL_SOURCES)
	@mkdir -p $(@D)
	@echo "lint: $* (verilator)"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS) -F rtl/builds/$*.f \
	  > $(@D)/$*.verilator.log 2>&1 || { cat $(@D)/$*.verilator.log; exit 1; }
	@echo "lint: $* (slang)"
	@$(SLANG) --quiet -Werror --top $(TOP) -F rtl/builds/$*.f \
	  > $(@D)/$*.slang.log 2>&1 || { cat $(@D)/$*.slang.log; exit 1; }
	@touch $@

# Top-level simulation builds, one folder each
SIM_BINS := $(BUILDS:%=$(BUILD)/sim_%/wk_sim)
sims: $(SIM_BINS)

$(BUILD)/sim_%/wk_sim: $(RTL_SOURCES) $(HARNESS_DEPS) $(MODEL_DEPS)
	@rm -f $@
	@echo "build: sim_$*"
	$(shell mkdir -p $(@D))$(file >$(@D)/wk_harness.h,$(SIM_HARNESS_PCH))$(file >$(@D)/wk_build.mk,$(SIM_BUILD_MK))
	@start=$$(date +%s); \
	{ $(SIM_VERILATE_TOP) $(SIM_FLAGS_TOP) --top-module $(TOP) $(WAIVERS) -F rtl/builds/$*.f \
	    $(call cov_verilate,$(TOP)) -CFLAGS "$(SIM_CXX_FLAGS_TOP) $(call harness_defines,$*)" \
	    -Mdir $(@D) -o wk_sim $(addprefix $(ROOT)/,$(HARNESS_SOURCES)) $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f V$(TOP).mk -f wk_build.mk; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: sim_$* FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: sim_$* done in $$(( $$(date +%s) - start )) s"

# Unit testbenches, as tb_<unit>_<cores> (tb_dvfs alone is 32 cores)
TB_SOURCES_alloc = $(wildcard dv/tb/alloc/*.cpp dv/model/alloc_ref*.cpp)
TB_SOURCES_dvfs = $(wildcard dv/tb/dvfs/*.cpp)

# Pass invariants of the budget proof, bound into the allocator testbenches
TB_RTL_alloc = dv/formal/alloc/fv_alloc_invariants.sv
TB_BINS := $(ALLOC_CORES:%=$(BUILD)/tb_alloc_%/tb_alloc) $(BUILD)/tb_dvfs/tb_dvfs $(BUILD)/tb_dvfs_4/tb_dvfs
tbs: $(TB_BINS)

# Build one testbench: unit, cores, folder
define tb_build
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build: $3"
	@start=$$(date +%s); \
	{ $(TB_VERILATE) $(TB_FLAGS) --top-module wk_$1 -GNUM_CORES=$2 $(WAIVERS) -F rtl/wk_pcu.f $(TB_RTL_$1) \
	    $(call cov_verilate,wk_$1) -CFLAGS "$(CXX_FLAGS) -DWK_NUM_CORES=$2" \
	    -Mdir $(@D) -o tb_$1 $(addprefix $(ROOT)/,$(TB_SOURCES_$1)) $(COV_SOURCES) && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vwk_$1.mk; } \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "build: $3 FAILED (log in $(@D)/build.log)"; exit 1; }; \
	echo "build: $3 done in $$(( $$(date +%s) - start )) s"
endef

$(BUILD)/tb_alloc_%/tb_alloc: $(RTL_SOURCES) $(HARNESS_DEPS) $(MODEL_DEPS) $(wildcard dv/tb/alloc/*) $(TB_RTL_alloc)
	$(call tb_build,alloc,$*,tb_alloc_$*)

$(BUILD)/tb_dvfs_%/tb_dvfs: $(RTL_SOURCES) $(HARNESS_DEPS) $(MODEL_DEPS) $(wildcard dv/tb/dvfs/*)
	$(call tb_build,dvfs,$*,tb_dvfs_$*)

$(BUILD)/tb_dvfs/tb_dvfs: $(RTL_SOURCES) $(HARNESS_DEPS) $(MODEL_DEPS) $(wildcard dv/tb/dvfs/*)
	$(call tb_build,dvfs,32,tb_dvfs)

# Testbenches and flows that bring their own rules
include $(wildcard dv/tb/*/tb.mk dv/*/*.mk syn/*.mk)

# Run the test list; the runner builds what the list needs
TEST_TIMEOUT ?= 600
test:
	@$(PYTHON) dv/run_tests --jobs $(JOBS) --build $(BUILD) --timeout $(TEST_TIMEOUT)

# Target measurements that run too long for CI
MEASURE_TIMEOUT ?= 3600
measure:
	@$(PYTHON) dv/run_tests --jobs $(JOBS) --build $(BUILD) --list dv/tests/measure/list.txt \
	  --timeout $(MEASURE_TIMEOUT) --results $(BUILD)/measure/results.txt

# Structural check of the default build; the macro models are simulation-only, so they
# are read as trusted files and left out of the checked list
ELAB_MODELS := $(wildcard rtl/models/*.sv)
SYNTH_BUILD ?= default
elab: $(BUILD)/elab/elab.ok

$(BUILD)/elab/design.f: $(RTL_SOURCES)
	@mkdir -p $(@D)
	@grep -v '^-F' rtl/builds/$(SYNTH_BUILD).f > $@ || true
	@awk '/^[[:space:]]*($$|\/\/|#)/ || /models\// { next } /^[-+]/ { print; next } \
	  { print "$(ROOT)/rtl/" $$1 }' rtl/wk_pcu.f >> $@

$(BUILD)/elab/elab.ok: $(BUILD)/elab/design.f
	@echo "elab: $(TOP) default build"
	@$(ELAB_CHECK) --top $(TOP) $(foreach m,$(ELAB_MODELS),$(ELAB_TRUSTED_FLAG) $(m)) -f $< \
	  > $(@D)/elab.log 2>&1 || { cat $(@D)/elab.log; echo "elab: FAILED"; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"
	@touch $@

# Synthesis of one build at the slow corner, the default one unless SYNTH_BUILD
# names another; give each build its own BUILD, since design.f keeps the first
synth: $(BUILD)/elab/design.f
	@mkdir -p $(BUILD)/synth
	@echo "synth: $(TOP) $(SYNTH_BUILD) build, slow corner"
	@$(SYNTHESIS) $(SYNTH_SCRIPT) $< $(ROOT)/syn/wk_pcu.sdc $(BUILD)/synth $(JOBS) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -30 $(BUILD)/synth/synth.log; echo "synth: FAILED"; exit 1; }
	@$(SYNTH_SUMMARY) $(BUILD)/synth/synth.log > $(BUILD)/synth/summary.txt
	@$(SYNTH_UNIT_SLACK) $(BUILD)/synth/synth.log | sort >> $(BUILD)/synth/summary.txt
	@echo "synth: open timer on the netlist, slow and fast corners"
	@for corner in SS FF; do \
	  NETLIST=$(BUILD)/synth/wk_pcu.v SDC=$(ROOT)/syn/wk_pcu.sdc CORNER=$$corner \
	  LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM $(STA) -no_init -exit syn/sta.tcl \
	    > $(BUILD)/synth/sta_$$corner.log 2>&1 || { tail $(BUILD)/synth/sta_$$corner.log; exit 1; }; \
	  grep -E "^summary|^worst slack" $(BUILD)/synth/sta_$$corner.log >> $(BUILD)/synth/summary.txt; \
	done
	@cat $(BUILD)/synth/summary.txt

# Deliberate test bugs from the mutant table, each in a copy of the tree
mutants:
	@$(PYTHON) dv/mutants/run --jobs $(JOBS) --build $(BUILD)

# Commands the targets call, for CI to check
tool-list:
	@echo $(VERILATOR) $(SLANG) $(SBY) yosys $(PYTHON) $(TOOL_COMMANDS)

clean:
	rm -rf $(BUILD)
