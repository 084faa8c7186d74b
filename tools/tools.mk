# Tool commands

# Simulator for the proof wrappers and the allocator invariants of make formal
# (Verilator's options). The models of make test are built by Verilator, because
# poppy verilate writes no coverage counts.
SIM_VERILATE ?= poppy verilate --cache $(SIM_CACHE)

# Simulator for the top-level harness builds. poppy verilate ran the whole
# design 8 to 13 times slower than Verilator (droop_hysteresis on the default
# build: 5.96 s without VPI and 9.19 s with it, against 0.69 s), which puts
# make test far past CI's ten minutes, so these builds use Verilator itself.
SIM_VERILATE_TOP ?= verilator

# Structural check of the design
ELAB_CHECK ?= gatesyn lint --rules chip --no-latches
ELAB_TRUSTED_FLAG ?= --ours

# Synthesis
SYNTHESIS ?= gatesyn
SYNTH_SCRIPT ?= tools/synth.tcl

# Commands that CI checks are on PATH
TOOL_COMMANDS := poppy gatesyn
SYNTH_SUMMARY ?= awk '/^endpoints:/ { done = 1 } !done && /FLOW-040|FLOW-046|^summary:|^Endpoint/' 

# Worst setup slack per top-level instance, and the magnitude engines apart
SYNTH_UNIT_SLACK ?= awk '/^endpoints:/ { on = 1; next } \
  on && /^Endpoint / { name = $$2; unit = "top"; \
    if (name ~ /^u_[a-z0-9_]+\./) unit = substr(name, 1, index(name, ".") - 1); \
    if (name ~ /\.u_mag\./) unit = unit "/u_mag"; \
    slack = $$4 + 0; count[unit]++; \
    if (!(unit in worst) || slack < worst[unit]) worst[unit] = slack } \
  END { if (!on) { print "unit slack: no endpoint list in the log"; exit 1 } \
    for (unit in worst) printf "unit slack: %-16s %9.1f ps over %d endpoints\n", unit, worst[unit], count[unit] }' 

# Commands of the other flows, one include each
include $(filter-out tools/tools.mk,$(wildcard tools/*.mk))
