# Tool commands

# Simulator for the test builds (Verilator's options)
SIM_VERILATE ?= poppy verilate --cache $(SIM_CACHE)

# Structural check of the design
ELAB_CHECK ?= gatesyn lint --rules chip --no-latches
ELAB_TRUSTED_FLAG ?= --ours

# Synthesis
SYNTHESIS ?= gatesyn
SYNTH_SCRIPT ?= tools/synth.tcl

# Commands that CI checks are on PATH
TOOL_COMMANDS := poppy gatesyn
SYNTH_SUMMARY ?= grep -E "FLOW-040|FLOW-046|^summary:|^Endpoint" | head -8
