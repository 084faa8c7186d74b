# Place and route at reduced sizes

# The default build is some 430,000 cells, far past one layout run, so the
# layout takes the design whole at reduced sizes. Each size is NUM_CORES,
# NUM_SITES and NUM_BINS, and PNR_SIZES picks the sizes that make pnr runs.
PNR_SIZES ?= cores4_sites1_bins2
PNR_PARAMS_cores4_sites1_bins2 := 4 1 2
PNR_PARAMS_cores4_sites2_bins8 := 4 2 8
PNR_THREADS ?= 3
OPENROAD ?= openroad

PNR_BUILD = $(BUILD)/pnr
pnr_results = $1/results/asap7/$(TOP)/base
pnr_reports = $1/reports/asap7/$(TOP)/base
pnr_logs = $1/logs/asap7/$(TOP)/base

.PHONY: pnr
pnr: $(PNR_SIZES:%=$(PNR_BUILD)/%/layout.ok)
	@for size in $(PNR_SIZES); do \
	  $(MAKE) --no-print-directory pnr-check-$$size || failed=1; \
	done; \
	test -z "$$failed" || { echo "pnr: FAILED"; exit 1; }

# Keep the file list and netlist, which the equivalence proof reads
.PRECIOUS: $(PNR_BUILD)/%/design.f $(PNR_BUILD)/%/synth/wk_pcu.v

# Copy of the sources and a file list of one size, with its parameters. The
# copy pins down the RTL that the netlist and its equivalence proof stand for.
$(PNR_BUILD)/%/design.f: $(RTL_SOURCES)
	@test -n "$(PNR_PARAMS_$*)" || { echo "pnr: size $* has no parameters"; exit 1; }
	@rm -rf $(@D)/rtl
	@mkdir -p $(@D)/rtl
	@{ git describe --always; git status --short -- rtl; } > $(@D)/rtl/revision.txt
	@printf -- '-G%s\n' NUM_CORES=$(word 1,$(PNR_PARAMS_$*)) NUM_SITES=$(word 2,$(PNR_PARAMS_$*)) \
	  NUM_BINS=$(word 3,$(PNR_PARAMS_$*)) > $@
	@for file in $$(awk '/^[[:space:]]*($$|\/\/|#)/ || /models\// { next } { print $$1 }' rtl/wk_pcu.f); do \
	  cp rtl/$$file $(@D)/rtl/ && echo "$(@D)/rtl/$$file" >> $@ || exit 1; \
	done

# Synthesis at the slow corner, with the libraries and barred cells of the flow
$(PNR_BUILD)/%/synth/wk_pcu.v: $(PNR_BUILD)/%/design.f syn/wk_pcu.sdc tools/pnr.mk
	@mkdir -p $(@D)
	@$(call pnr_flow,$(PNR_BUILD)/$*/flow,$@,print-WC_LIB_FILES print-BC_LIB_FILES print-DONT_USE_CELLS \
	  print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS) > $(PNR_BUILD)/$*/flow_vars.txt
	@echo "pnr: $* synthesis at the constraints' period, slow corner"
	@set -f; libs=$$(sed -n 's/^WC_LIB_FILES: //p' $(PNR_BUILD)/$*/flow_vars.txt); \
	dont_use=$$(sed -n 's/^DONT_USE_CELLS: //p' $(PNR_BUILD)/$*/flow_vars.txt); \
	test -n "$$libs" || { echo "pnr: the flow gave no slow-corner libraries"; exit 1; }; \
	start=$$(date +%s); \
	$(call pnr_synthesize,$<,$(ROOT)/syn/wk_pcu.sdc,$@.tmp,$(PNR_THREADS),libs,dont_use) \
	  > $(@D)/synth.log 2>&1 || { tail -30 $(@D)/synth.log; echo "pnr: $* synthesis FAILED"; exit 1; }; \
	mv $@.tmp $@; \
	$(PNR_SYNTH_SUMMARY) $(@D)/synth.log > $(@D)/summary.txt || { echo "pnr: $* no summary in the synthesis log"; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds; \
	echo "pnr: $* synthesis done in $$(cat $(@D)/seconds) s"

# Layout from the netlist: floorplan, placement, clock tree, routing and the GDS
# merge. The flow's folder is cleared first, because make takes the copied
# netlist as up to date and would keep older stages.
$(PNR_BUILD)/%/layout.ok: $(PNR_BUILD)/%/synth/wk_pcu.v syn/config.mk syn/wk_pcu.sdc syn/floorplan.tcl syn/port_clock.tcl \
  tools/pnr.mk
	@rm -rf $(PNR_BUILD)/$*/flow $(PNR_BUILD)/$*/summary.txt $@
	@mkdir -p $(call pnr_results,$(PNR_BUILD)/$*/flow)
	@cp $< $(call pnr_results,$(PNR_BUILD)/$*/flow)/1_2_yosys.v
	@cp syn/wk_pcu.sdc $(call pnr_results,$(PNR_BUILD)/$*/flow)/1_2_yosys.sdc
	@echo "pnr: $* floorplan, placement, clock tree, routing and GDS merge ($(PNR_THREADS) threads)"
	@start=$$(date +%s); \
	$(call pnr_flow,$(PNR_BUILD)/$*/flow,$<,NUM_CORES=$(PNR_THREADS) finish) \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || { tail -40 $(PNR_BUILD)/$*/flow.log; \
	  echo "pnr: $* layout FAILED (log in $(PNR_BUILD)/$*/flow.log)"; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(PNR_BUILD)/$*/flow_seconds; \
	echo "pnr: $* layout done in $$(cat $(PNR_BUILD)/$*/flow_seconds) s"
	@touch $@

# Checks of a finished layout, which make pnr runs every time
pnr-check-%:
	@rm -f $(PNR_BUILD)/$*/summary.txt
	$(call pnr_check,$*,$(PNR_BUILD)/$*,$(PNR_BUILD)/$*/flow)

# Check a layout from its DEF, routed netlist and extracted wires. Arguments:
# size, its folder, the flow's folder.
define pnr_check
	@for file in $(addprefix $(call pnr_results,$3)/,6_final.def 6_final.v 6_final.spef 6_final.gds); do \
	  test -s $$file || { echo "pnr: $1 FAILED, $$file is missing or empty"; exit 1; }; \
	done
	@test -f $(call pnr_reports,$3)/5_route_drc.rpt || { echo "pnr: $1 FAILED, no router DRC report"; exit 1; }
	@test -s $(call pnr_logs,$3)/5_2_route.json || { echo "pnr: $1 FAILED, no routing metrics"; exit 1; }
	@echo "pnr: $1 routing check of the final DEF, and timing at WC and BC"
	@LEFS="$$(sed -n 's/^\(TECH_LEF\|SC_LEF\|ADDITIONAL_LEFS\): //p' $2/flow_vars.txt)" \
	  DEF=$(call pnr_results,$3)/6_final.def \
	  $(OPENROAD) -exit -no_init -no_splash syn/pnr_check.tcl > $2/check.log 2>&1 & pids=$$!; \
	for corner in WC BC; do \
	  CORNER=$$corner LIBS="$$(sed -n "s/^$${corner}_LIB_FILES: //p" $2/flow_vars.txt)" \
	  NETLIST=$(call pnr_results,$3)/6_final.v SPEF=$(call pnr_results,$3)/6_final.spef \
	  SDC=$(ROOT)/syn/wk_pcu.sdc $(STA) -no_init -exit syn/pnr_timing.tcl > $2/timing_$$corner.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	test $$status = 0 || { tail -n 5 $2/check.log $2/timing_*.log; echo "pnr: $1 check or timing FAILED"; exit 1; }
	@{ sed 's/^/synthesis: /' $2/synth/summary.txt; \
	  awk -v size="$1" -v params="$(PNR_PARAMS_$1)" -v synth_seconds="$$(cat $2/synth/seconds)" \
	    -v seconds="$$(cat $2/flow_seconds)" \
	    -f syn/pnr_summary.awk $2/check.log $(call pnr_reports,$3)/5_route_drc.rpt \
	    $(call pnr_logs,$3)/5_2_route.json \
	    $2/timing_WC.log $2/timing_BC.log; } > $2/summary.txt || { cat $2/summary.txt; exit 1; }
	@cat $2/summary.txt
endef
