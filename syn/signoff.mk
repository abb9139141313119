# EQUIVALENCE OF THE UNIT NETLISTS
# Each unit's own synthesized netlist and the final netlist of its layout are
# proved against the unit's RTL, macros at their pins, and the synthesis
# stages guide the proof where the unit was synthesized with them. A unit
# whose synthesis is missing or older than the RTL is synthesized here first.
# NETLIST=synth or NETLIST=routed proves one of the two only.
NETLIST ?= both
EQUIV_KINDS = $(if $(filter both,$(NETLIST)),synth routed,$(NETLIST))
EQUIV_ROOT = $(BUILD_DIR)/equiv/$(VARIANT)
ROUTED_NETLIST = $(LAYOUT_DIR)/$(1)/results/asap7/$(1)/base/6_final.v

# The proof is only guided by the stages, so they are written in every unit
# synthesis that may be checked later.
pnr pnr-layout synth-units pnr-equiv: SYNTH_WRITE_STAGES = 1

.PHONY: pnr-equiv pnr-netlist pnr-netlist-test pnr-netlist-reset

# Shell: write to file $(2) the file list of a proof, the build's RTL with
# the parameters $(1) (NAME=VALUE words). The QR proof by part uses it too.
equiv_file_list = { echo "-f rtl/jsd_$(VARIANT).f"; for parameter in $(1); do \
	echo "-G $$parameter"; done; } > $(2)

pnr-equiv:
	@case "$(NETLIST)" in both|routed|synth) ;; \
	  *) echo "pnr-equiv: NETLIST must be both, routed or synth, not $(NETLIST)"; exit 1;; esac
	@mkdir -p $(EQUIV_ROOT); summary=$(EQUIV_ROOT)/summary_$(NETLIST).txt; : > $$summary; status=0; \
	for unit in $(UNITS); do \
	  for kind in $(EQUIV_KINDS); do \
	    work=$(EQUIV_ROOT)/$$kind/$$unit; list=$(EQUIV_ROOT)/$$kind/$$unit.f; mkdir -p $(EQUIV_ROOT)/$$kind; \
	    if [ $$kind = synth ]; then \
	      $(call synth_unit_if_stale,$$unit) || { status=1; rm -rf $$work; \
	        printf "%-10s %-7s %6s    %s\n" $$unit $$kind - "not run: synthesis failed" >> $$summary; continue; }; \
	    else \
	      netlist=$(call ROUTED_NETLIST,$$unit); \
	    fi; \
	    $(call equiv_file_list,$(call unit_parameters,$$unit),$$list); \
	    echo "equivalence of $$unit, $$kind netlist $$netlist"; start=$$(date +%s); \
	    $(call equiv_design,$$work,$$unit,$$list,$$netlist,$(SYNTH_DIR)/units/$$unit/stages) \
	      || status=1; \
	    printf "%-10s %-7s %6d s  %s\n" $$unit $$kind $$(( $$(date +%s) - start )) \
	      "$$(cat $$work/result 2> /dev/null || echo 'not run: no result written')" >> $$summary; \
	  done; \
	done; \
	echo; cat $$summary; \
	[ -z "$(PNR_SUMMARY)" ] || sed 's/^/equivalence /' $$summary >> "$(PNR_SUMMARY)"; \
	if [ $$status -ne 0 ]; then echo "pnr-equiv: some netlist is not proved equal to its RTL"; exit 1; fi; \
	echo "pnr-equiv: every netlist proved equal to its RTL"

# NETLIST TEST
# The top is synthesized with one engine. The full build repeats the same
# engine twelve times at about 2.7 million cells, which is more than the
# simulator can run at gate level in a useful time, and each engine netlist
# is proved equal to its RTL by pnr-equiv. Everything else is at full size.
# Each build runs one of its own top-level scenarios, and the reset check of
# its own ports.
NETLIST_ENGINES := 1
NETLIST_SYNTH_DIR = $(SYNTH_DIR)/netlist_top
NETLIST_DIR = $(BUILD_DIR)/$(VARIANT)/netlist
NETLIST_SOURCES = rtl/pkg/jsd_pkg.sv $(NETLIST_DIR)/jsd_top.v -f $(MACRO_MODELS)
NETLIST_SCENARIO := $(DV_CASES)/back_to_back.scn

# The engine progress checker binds to the engine's internal state, which the
# netlist does not keep, so it stays out of the netlist test.
NETLIST_TB_LEAVE_OUT = dv/formal/jsd_eng_flow_bind.sv

# The reset testbench takes the ports of the stream build under a define.
ifeq ($(VARIANT),stream)
NETLIST_GEN_OPTIONS := --build stream
NETLIST_TB_TOP := jsd_tb_stream_top
NETLIST_TB_SOURCES = $(filter-out $(NETLIST_TB_LEAVE_OUT),$(DV_STREAM_TB_COMMON)) $(DV_TB)/jsd_tb_stream_top.sv
NETLIST_RESET_DEFINES := -DJSD_NETLIST_STREAM
else
NETLIST_GEN_OPTIONS :=
NETLIST_TB_TOP := jsd_tb_top
NETLIST_TB_SOURCES = $(filter-out $(NETLIST_TB_LEAVE_OUT),$(DV_TB_COMMON)) $(DV_TB)/jsd_tb_top.sv
NETLIST_RESET_DEFINES :=
endif

# A simulation passes only if it exits with 0 and prints TEST PASSED.
# $(1) name, $(2) command, $(3) log
netlist_run = start=$$(date +%s); status=0; ( $(2) ) > $(3) 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(3); then \
	  echo "$(1): passed in $$seconds s"; note="$(1): passed in $$seconds s"; $(pnr_note); \
	else \
	  tail -n 20 $(3); echo "$(1): FAILED (exit $$status) after $$seconds s, log in $(3)"; \
	  note="$(1): FAILED (exit $$status) after $$seconds s"; $(pnr_note); exit 1; \
	fi

pnr-netlist:
	@status=0; \
	if $(MAKE) --no-print-directory $(NETLIST_DIR)/jsd_top.v; then \
	  $(MAKE) --no-print-directory pnr-netlist-test || status=1; \
	  $(MAKE) --no-print-directory pnr-netlist-reset || status=1; \
	else \
	  status=1; note="pnr-netlist $(VARIANT) test and reset: not run without a netlist"; $(pnr_note); \
	fi; \
	if [ $$status -ne 0 ]; then echo "pnr-netlist $(VARIANT): failed"; exit 1; fi; \
	echo "pnr-netlist $(VARIANT): passed"

# The engine keeps its ports, so that the testbench's engine monitors bind to
# it as they do in the RTL.
$(NETLIST_SYNTH_DIR)/jsd_top.v: SYNTH_KEEP_PORTS = jsd_eng
$(NETLIST_SYNTH_DIR)/jsd_top.v: $(SYNTH_INPUTS)
	@echo "synthesis of the $(VARIANT) jsd_top with $(NETLIST_ENGINES) engine"
	@rm -rf $(NETLIST_SYNTH_DIR); start=$$(date +%s); \
	( $(call synth_design,jsd_top,rtl/jsd_$(VARIANT).f,$(SYNTH_SDC),$(NETLIST_SYNTH_DIR),,3,ENGINES=$(NETLIST_ENGINES)) ) \
	  || { rm -f $@; note="pnr-netlist $(VARIANT): synthesis of the top failed"; $(pnr_note); exit 1; }; \
	echo "synthesis of jsd_top took $$(( $$(date +%s) - start )) s"; \
	head -n 1 $(NETLIST_SYNTH_DIR)/summary.rpt

# The netlist has no parameters, so the engine count that the testbench
# passes, and the engine number that the monitors read, are added back.
$(NETLIST_DIR)/jsd_top.v: $(NETLIST_SYNTH_DIR)/jsd_top.v
	@mkdir -p $(NETLIST_DIR)
	@sed -E -e 's/^module jsd_top\(/module jsd_top #(parameter int unsigned ENGINES = $(NETLIST_ENGINES)) (/' \
	  -e 's/^module jsd_eng\(/module jsd_eng #(parameter int unsigned ENGINE_ID = 0) (/' $< > $@.tmp
	@for module in jsd_top jsd_eng; do \
	  test $$(grep -c "^module $$module #(parameter" $@.tmp) -eq 1 \
	    || { echo "pnr-netlist: the netlist has no single module $$module"; rm -f $@.tmp; exit 1; }; \
	done
	@mv $@.tmp $@

# One top-level test on the netlist, with results checked against the model
pnr-netlist-test: $(NETLIST_DIR)/jsd_top.v
	@$(DV_GEN) $(NETLIST_SCENARIO) $(NETLIST_GEN_OPTIONS) --seed $(SEED) -o $(NETLIST_DIR)/test.tst
	@$(call netlist_run,pnr-netlist $(VARIANT) test $(notdir $(basename $(NETLIST_SCENARIO))),\
	  $(call sim_netlist,$(NETLIST_TB_TOP),ENGINES=$(NETLIST_ENGINES) TEST_FILE=\"$(NETLIST_DIR)/test.tst\",$(NETLIST_SOURCES) $(NETLIST_TB_SOURCES),$(SEED)),\
	  $(NETLIST_DIR)/test.log)

# Reset from an unknown start, with every control output checked
pnr-netlist-reset: $(NETLIST_DIR)/jsd_top.v
	@$(call netlist_run,pnr-netlist $(VARIANT) reset,\
	  $(call sim_netlist,jsd_netlist_reset_tb,ENGINES=$(NETLIST_ENGINES),$(NETLIST_SOURCES) $(NETLIST_RESET_DEFINES) dv/netlist/jsd_netlist_reset_tb.sv,$(SEED)),\
	  $(NETLIST_DIR)/reset.log)
