# Layout commands

# Synthesis of a layout build at the constraints' own period. Arguments: file
# list, constraints, netlist, threads, and the names of the shell variables that
# hold the slow-corner libraries (macros last) and the barred cell patterns.
# The caller turns off globbing (set -f), since the patterns hold stars. The
# inner stages beside the netlist guide the equivalence checker.
PNR_SYNTHESIS ?= gatesyn
pnr_synthesize = $(PNR_SYNTHESIS) --top $(TOP) --sdc $2 --same-polarity --reset i_rst_n \
  --threads $4 $$(printf -- '--lib %s ' $$$5) $$(printf -- '--dont-use %s ' $$$6) \
  --stages $(dir $3)stages --stat $(dir $3)stat.txt -o $3 -f $1

# Size, slack and worst path of the synthesis log
PNR_SYNTH_SUMMARY ?= grep -E 'FLOW-040|FLOW-046'

# Place and route tool, run by the stock flow in place of OpenROAD
PNR_ROUTER ?= /usr/local/bin/laypnr

# Stock flow on a netlist that is already built. Arguments: work folder,
# netlist, then the flow's targets and variables. The flow would rebuild its
# own synthesis results from the sources, so make takes both as up to date (-o).
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$1 OPENROAD_EXE=$(PNR_ROUTER) SYNTH_NETLIST_FILES=$2 \
  -o $(call pnr_results,$1)/1_2_yosys.v -o $(call pnr_results,$1)/1_2_yosys.sdc $3
