# SORTED QR BY PART
# The QR is too large to lay out whole in useful time, so it is synthesized
# once with the loader and the four column steps kept as modules with the
# ports of their text, and each of them is laid out alone from the common
# config and SDC. The rest of the unit (tags, row stores and output) is cut
# out as a sixth part, jsd_qrd_top, whose ports are the unit's own and every
# bit that links it to a kept module. The equivalence proof goes by part as
# well: each kept module against its own RTL, and the top with the kept
# modules as boxes in both designs.
QRD_DIR = $(BUILD_DIR)/synth/$(VARIANT)/qrd
QRD_SYNTH_DIR = $(QRD_DIR)/synth
QRD_NETLIST = $(QRD_SYNTH_DIR)/jsd_qrd.v
QRD_KEPT := jsd_qrd_load jsd_qrd_step
QRD_PART_DIR = $(QRD_DIR)/parts
QRD_LAYOUT_DIR = $(QRD_DIR)/layout

# Parts as NAME:MODULE:P, where the steps differ only by their parameter P
QRD_PARTS := load:jsd_qrd_load:- step0:jsd_qrd_step:0 step1:jsd_qrd_step:1 \
	step2:jsd_qrd_step:2 step3:jsd_qrd_step:3
QRD_PART_NAMES := $(foreach part,$(QRD_PARTS),$(word 1,$(subst :, ,$(part))))
QRD_LAYOUT_PARTS := $(QRD_PART_NAMES) top
QRD_SELECTED = $(if $(PART),$(PART),$(QRD_LAYOUT_PARTS))
qrd_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(QRD_PARTS))))
qrd_module = $(call qrd_field,$(1),2)
qrd_parameters = $(if $(filter -,$(call qrd_field,$(1),3)),,P=$(call qrd_field,$(1),3))

# Module of part $(1) in the netlist: a step goes by the instance of the top
# that holds it, since its variants are named by a hash of their parameters.
qrd_netlist_module = $(if $(filter -,$(call qrd_field,$(1),3)),$(call qrd_module,$(1)),$$(awk \
	'/^  jsd_qrd_step__[0-9a-f]+ .g_step\[$(call qrd_field,$(1),3)\]\.u_step /{ print $$1; exit }' \
	$(QRD_NETLIST)))

.PHONY: qrd-synth qrd-split qrd-pnr qrd-equiv

# SYNTHESIS
qrd-synth: SYNTH_WRITE_STAGES = 1
qrd-synth: SYNTH_KEEP_PORTS = $(QRD_KEPT)
qrd-synth:
	@echo "synthesis of jsd_qrd with $(QRD_KEPT) kept"
	@rm -rf $(QRD_SYNTH_DIR) $(QRD_PART_DIR); start=$$(date +%s); \
	$(call synth_design,jsd_qrd,rtl/jsd_$(VARIANT).f,$(SYNTH_SDC),$(QRD_SYNTH_DIR),,20); \
	echo "synthesis of jsd_qrd took $$(( $$(date +%s) - start )) s"
	@cat $(QRD_SYNTH_DIR)/summary.rpt
	@$(MAKE) --no-print-directory qrd-split

# Each part's module is written to a file of its own, under the name of its
# RTL module. In the unit's top the steps are named by their P, as the proof
# names the boxes of the reference. The cut of the top and the unit's top
# rebuilt around it are written last.
QRD_CUT := index($$0, "module " from "(") == 1 { sub("^module " from, "module " to); found = 1 } \
	found { print } found && /^endmodule/ { exit }
qrd-split:
	@test -s $(QRD_NETLIST) || { echo "qrd-split: no netlist at $(QRD_NETLIST), run make qrd-synth"; exit 1; }
	@rm -rf $(QRD_PART_DIR); mkdir -p $(QRD_PART_DIR)
	@$(foreach part,$(QRD_PART_NAMES), \
	  module=$(call qrd_netlist_module,$(part)); \
	  test -n "$$module" || { echo "qrd-split: no module for $(part)"; exit 1; }; \
	  awk -v from="$$module" -v to=$(call qrd_module,$(part)) '$(QRD_CUT)' $(QRD_NETLIST) > $(QRD_PART_DIR)/$(part).v; \
	  grep -q '^endmodule' $(QRD_PART_DIR)/$(part).v || { echo "qrd-split: $$module not found"; exit 1; }; \
	  echo "$(part): $$module, $$(grep -c ';' $(QRD_PART_DIR)/$(part).v) statements";)
	@awk -v from=jsd_qrd -v to=jsd_qrd '$(QRD_CUT)' $(QRD_NETLIST) \
	  | sed -E 's/^  jsd_qrd_step__[0-9a-f]+ (.g_step\[([0-9])\]\.u_step )/  jsd_qrd_step__P\2 \1/' \
	  > $(QRD_PART_DIR)/unit.v
	@grep -q '^endmodule' $(QRD_PART_DIR)/unit.v || { echo "qrd-split: jsd_qrd not found"; exit 1; }
	@$(PYTHON) syn/qrd_top_cut.py $(QRD_PART_DIR)/unit.v --kept $(QRD_KEPT) \
	  --part $(QRD_PART_DIR)/top.v --wrapper $(QRD_PART_DIR)/top_wrapper.v

# LAYOUT
# Every part takes the common config and SDC, as a unit of the build does.
qrd-pnr:
	@rm -rf $(addprefix $(QRD_LAYOUT_DIR)/,$(QRD_SELECTED))
	@test -n "$(FLOW_HOME)" || { echo "qrd-pnr: FLOW_HOME must name the folder of OpenROAD-flow-scripts"; \
	  note="QR parts $(QRD_SELECTED): not run without FLOW_HOME"; $(pnr_note); exit 1; }
	@test -n "$(LAYOUT_EXE)" || { echo "qrd-pnr: the layout tool is not installed"; \
	  note="QR parts $(QRD_SELECTED): not run without the layout tool"; $(pnr_note); exit 1; }
	@status=0; for part in $(QRD_SELECTED); do \
	  netlist=$(abspath $(QRD_PART_DIR))/$$part.v; \
	  test -s $$netlist || { echo "qrd-pnr: no netlist of $$part, run make qrd-synth"; \
	    note="QR part $$part: FAILED, no netlist"; $(pnr_note); status=1; continue; }; \
	  module=$$(awk '/^module /{ sub(/\(.*/, "", $$2); print $$2; exit }' $$netlist); \
	  mkdir -p $(QRD_LAYOUT_DIR)/$$part; \
	  echo "layout of $$part ($$module)"; start=$$(date +%s); \
	  $(MAKE) --no-print-directory -C $(QRD_LAYOUT_DIR)/$$part -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) UNIT=$$module UNIT_NETLIST=$$netlist \
	    OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(JOBS) $(LAYOUT_TOOL_ARGS) $(QRD_LAYOUT_ARGS) \
	    > $(QRD_LAYOUT_DIR)/$$part/flow.log 2>&1 \
	    || { echo "layout of $$part: FAILED after $$(( $$(date +%s) - start )) s, log in $(QRD_LAYOUT_DIR)/$$part/flow.log"; \
	         note="QR part $$part: FAILED, the flow stopped after $$(( $$(date +%s) - start )) s"; $(pnr_note); \
	         status=1; continue; }; \
	  echo "layout of $$part took $$(( $$(date +%s) - start )) s"; \
	  result=$$($(PYTHON) syn/layout/check_layout.py --max-skew $(LAYOUT_MAX_SKEW) --sdc $(SYNTH_SDC) \
	    $(QRD_LAYOUT_DIR)/$$part $$module 2>&1) || status=1; \
	  echo "$$result"; note="QR part $$part: $$(echo "$$result" | tail -n 1)"; $(pnr_note); \
	done; \
	if [ $$status -ne 0 ]; then echo "qrd-pnr: failed"; exit 1; fi; \
	echo "qrd-pnr: passed"

# EQUIVALENCE BY PART
# NETLIST=routed takes each part's final layout netlist and NETLIST=synth its
# cut of the synthesized netlist. The top is proved as the unit's top with the
# loader and the steps as boxes: from the synthesized netlist, or from the
# routed cut inside the unit's top rebuilt around it. A step is proved against
# jsd_qrd_step with its own P, given in a file list of its own.
QRD_EQUIV_DIR = $(QRD_DIR)/equiv/$(NETLIST)
QRD_EQUIV_PARTS = $(if $(PART),$(PART),$(QRD_PART_NAMES) top)
qrd_equiv_netlist = $(if $(filter synth,$(NETLIST)),$(QRD_PART_DIR)/$(1).v,$(QRD_LAYOUT_DIR)/$(1)/results/asap7/$(call qrd_module,$(1))/base/6_final.v)
QRD_TOP_ROUTED = $(QRD_LAYOUT_DIR)/top/results/asap7/jsd_qrd_top/base/6_final.v

qrd-equiv:
	@case "$(NETLIST)" in routed|synth) ;; \
	  *) echo "qrd-equiv: NETLIST must be routed or synth, not $(NETLIST)"; exit 1;; esac
	@mkdir -p $(QRD_EQUIV_DIR); : > $(QRD_EQUIV_DIR)/summary.txt; status=0; \
	$(foreach part,$(QRD_PART_NAMES),module_$(part)=$(call qrd_module,$(part)); \
	  parameters_$(part)="$(call qrd_parameters,$(part))"; netlist_$(part)=$(call qrd_equiv_netlist,$(part));) \
	for part in $(QRD_EQUIV_PARTS); do \
	  start=$$(date +%s); boxes=; \
	  if [ $$part = top ]; then \
	    module=jsd_qrd; parameters=; boxes="$(QRD_KEPT)"; netlist=$(QRD_PART_DIR)/unit.v; \
	    if [ $(NETLIST) = routed ]; then \
	      netlist=$(QRD_EQUIV_DIR)/top_routed.v; \
	      test -s $(QRD_TOP_ROUTED) && cat $(QRD_PART_DIR)/top_wrapper.v $(QRD_TOP_ROUTED) > $$netlist \
	        || { rm -f $$netlist; echo "qrd-equiv: no routed netlist of the top at $(QRD_TOP_ROUTED)"; }; \
	    fi; \
	  else \
	    eval "module=\$$module_$$part parameters=\$$parameters_$$part netlist=\$$netlist_$$part"; \
	    test -n "$$module" || { echo "qrd-equiv: no part $$part"; exit 1; }; \
	  fi; \
	  list=$(QRD_EQUIV_DIR)/$$part.f; \
	  $(call equiv_file_list,$$parameters,$$list); \
	  echo "equivalence of $$part ($$module $$parameters), $(NETLIST) netlist $$netlist"; \
	  $(call equiv_design,$(QRD_EQUIV_DIR)/$$part,$$module,$$list,$$netlist,$(QRD_SYNTH_DIR)/stages,$$boxes) \
	    || status=1; \
	  printf "%-6s %-7s %6d s  %s\n" $$part $(NETLIST) $$(( $$(date +%s) - start )) \
	    "$$(cat $(QRD_EQUIV_DIR)/$$part/result 2> /dev/null || echo 'not run: no result written')" \
	    >> $(QRD_EQUIV_DIR)/summary.txt; \
	done; \
	echo; cat $(QRD_EQUIV_DIR)/summary.txt; \
	[ -z "$(PNR_SUMMARY)" ] || sed 's/^/QR equivalence /' $(QRD_EQUIV_DIR)/summary.txt >> "$(PNR_SUMMARY)"; \
	if [ $$status -ne 0 ]; then echo "qrd-equiv: some part is not proved equal to its RTL"; exit 1; fi; \
	echo "qrd-equiv: every part proved equal to its RTL"
