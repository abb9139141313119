# A build named on the command line or in the environment keeps synth and
# pnr to that build. Without one they take every shipped build in turn.
VARIANT_GIVEN := $(filter-out undefined,$(origin VARIANT))
VARIANT ?= mm
BUILD_DIR ?= build
SEED ?= 1
SIM ?= default
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk
include dv/dv.mk

MACRO_MODELS := rtl/macros/jsd_macros_sim.f
COMMON_SOURCES := $(shell grep '^rtl/common/' rtl/jsd_mm.f)

BUILDS := mm stream

# Common modules are also checked alone, in a flop and a macro size.
COMMON_CONFIGS := \
	jsd_fifo \
	jsd_fifo:DEPTH=5:WIDTH=8 \
	jsd_fifo:DEPTH=40:WIDTH=120 \
	jsd_skid \
	jsd_rr_arb:NUM_REQ=12 \
	jsd_ram_1p \
	jsd_ram_1p:DEPTH=20:WIDTH=16 \
	jsd_ram_1p:DEPTH=600:WIDTH=200 \
	jsd_ram_2p \
	jsd_ram_2p:DEPTH=20:WIDTH=16 \
	jsd_ram_2p:DEPTH=32:WIDTH=384

config_top = $(word 1,$(subst :, ,$(1)))
config_parameters = $(wordlist 2,99,$(subst :, ,$(1)))

.PHONY: help lint elab test coverage formal mutants synth synth-units pnr pnr-layout versions
.PHONY: lint-format lint-common elab-common $(addprefix lint-,mm stream) $(addprefix elab-,mm stream)

.DEFAULT_GOAL := help

help:
	@echo "make lint       lint every shipped build and the common modules"
	@echo "make elab       read every shipped build with synthesis and check the netlist rules"
	@echo "make test       run the tests in dv/tests/VARIANT.list"
	@echo "make test-random-start   run the tests of both lists that start the block from a"
	@echo "                random or an all-ones state (they also run in make test)"
	@echo "make versions   print the tool versions"
	@echo "make synth      synthesize and time the whole of each build, per-unit counts in the"
	@echo "                reports"
	@echo "make synth-units   synthesize and time each unit alone (UNIT=NAME... for some)"
	@echo "make pnr        lay out each unit of each build alone (UNIT=NAME... for some, the QR"
	@echo "                by part with qrd-pnr), then pnr-equiv (qrd-equiv) and pnr-netlist"
	@echo "make pnr-layout lay out and check each unit alone, without the steps that follow"
	@echo "make pnr-equiv  prove each unit's synthesized and routed netlists equal to its RTL"
	@echo "                (NETLIST=synth or routed for one of them, UNIT=NAME... for some)"
	@echo "make pnr-netlist   synthesize the top of VARIANT with one engine (the 12-engine top is about"
	@echo "                2.7 M cells), run the back_to_back test and a reset from x on its"
	@echo "                netlist in the simulator"
	@echo "make mutants    apply every mutant of dv/mutants/mutants.tsv to a copy and run its test"
	@echo "make formal     SymbiYosys proofs of the enumerator, radius, reorder buffer, dispatch,"
	@echo "                matrix slots, ring order and engine progress"
	@echo "make coverage   line, branch and covergroup coverage of the tests in Verilator"
	@echo "make top_llr_accuracy_full   LLR accuracy over 0 to 12 dB in 2 dB steps, 1120 vectors"
	@echo "                per workload, in parts run JOBS at a time (outside CI)"
	@echo "make qrd-synth, qrd-pnr, qrd-equiv   the QR synthesized with its loader and steps kept,"
	@echo "                each of them and the rest of the unit (top) laid out alone"
	@echo "                (PART=NAME for one), and proved by part"
	@echo ""
	@echo "VARIANT=mm|stream (now $(VARIANT), and synth and pnr take $(if $(VARIANT_GIVEN),only it,both)),"
	@echo "SIM=default|verilator (now $(SIM)),"
	@echo "SEED=N for a single test rule, TESTS=NAME,... to run some tests of a list,"
	@echo "REPORT_ONLY=1 to merge and report the coverage data of an earlier run,"
	@echo "BUILD_DIR=DIR for all outputs (now $(BUILD_DIR))."

# LINT
lint: lint-format lint-common $(addprefix lint-,$(BUILDS))
	@echo "lint: passed"

# Every RTL file keeps Verible's formatting with its default settings.
lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "lint format: verible-verilog-format is not installed"; exit 1; }
	@status=0; for file in $(wildcard rtl/core/*.sv rtl/common/*.sv); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 \
	    || { echo "lint format: $$file differs from Verible's formatting"; status=1; }; \
	done; exit $$status
	@echo "lint format: passed"

lint-common:
	@set -e; $(foreach c,$(COMMON_CONFIGS), \
	  echo "lint $(c)"; \
	  $(call lint_verilator,$(call config_top,$(c)),$(call config_parameters,$(c)),-f $(MACRO_MODELS) $(COMMON_SOURCES)); \
	  $(call lint_slang,$(call config_top,$(c)),$(call config_parameters,$(c)),-f $(MACRO_MODELS) $(COMMON_SOURCES));)

lint-mm lint-stream: lint-%:
	@echo "lint $* build"
	@$(call lint_verilator,jsd_top,,-f rtl/jsd_$*.f -f $(MACRO_MODELS))
	@$(call lint_slang,jsd_top,,-f rtl/jsd_$*.f -f $(MACRO_MODELS))

# ELABORATION
elab: elab-common $(addprefix elab-,$(BUILDS))
	@echo "elab: passed"

elab-common:
	@set -e; $(foreach c,$(COMMON_CONFIGS), \
	  $(call elab_design,$(call config_top,$(c)),$(call config_parameters,$(c)),$(COMMON_SOURCES),$(BUILD_DIR)/elab/$(subst :,_,$(subst =,,$(c))).log);)

elab-mm elab-stream: elab-%:
	@$(call elab_design,jsd_top,,-f rtl/jsd_$*.f,$(BUILD_DIR)/elab/jsd_top_$*.log)

# TESTS
test:
	@$(PYTHON) dv/run_tests.py --list dv/tests/$(VARIANT).list --variant $(VARIANT) \
	  --build-dir $(BUILD_DIR) --jobs $(JOBS) --sim $(SIM) $(if $(TESTS),--only $(TESTS))

versions:
	@$(TOOL_VERSIONS)

# SYNTHESIS
# The units are kept apart in the full run only so that the reports can
# count them. Alone, each unit is timed from the same SDC as the top.
SYNTH_DIR = $(BUILD_DIR)/synth/$(VARIANT)
SYNTH_SDC := syn/jsd_top.sdc
build_units = jsd_csr $(if $(filter stream,$(1)),jsd_sif,jsd_dma) \
	jsd_hbuf jsd_qrd jsd_qhy jsd_disp jsd_eng jsd_rob
SYNTH_UNITS = $(call build_units,$(VARIANT))
UNITS = $(if $(UNIT),$(UNIT),$(SYNTH_UNITS))

# Parameters that jsd_top gives a unit apart from its defaults, as
# UNIT:NAME=VALUE, with which the unit is synthesized alone, laid out and
# proved. The engines differ only by ENGINE_ID, and each is taken with its
# default.
UNIT_PARAMETERS_mm :=
UNIT_PARAMETERS_stream := jsd_disp:OUT_BYTES=8
UNIT_PARAMETERS = $(UNIT_PARAMETERS_$(VARIANT))

# Shell expression for the parameters of unit $(1), a shell word
unit_parameters = $$(for entry in $(UNIT_PARAMETERS); do \
	[ "$$(echo $$entry | cut -d: -f1)" = $(1) ] && echo $$entry | cut -d: -f2; done)

# Every input of a synthesis of the build, for deciding whether a netlist is
# up to date
SYNTH_INPUTS = $(shell grep -v '^[+/]' rtl/jsd_$(VARIANT).f) rtl/jsd_$(VARIANT).f \
	$(SYNTH_SDC) tools/synth.tcl tools/tools.mk Makefile

# Synthesize unit $(1) alone unless its netlist is newer than every input.
# Leaves the netlist's path in the shell variable netlist, and fails without
# a netlist where the synthesis fails.
synth_unit_if_stale = netlist=$(SYNTH_DIR)/units/$(1)/$(1).v; \
	if [ -s $$netlist ] && [ -z "$$(find $(SYNTH_INPUTS) -newer $$netlist | head -1)" ]; then \
	  echo "synthesis of $(1) is up to date"; \
	else \
	  echo "synthesis of $(1)"; \
	  ( $(call synth_design,$(1),rtl/jsd_$(VARIANT).f,$(SYNTH_SDC),$(SYNTH_DIR)/units/$(1),,3,$(call unit_parameters,$(1))) ) \
	    || { rm -f $$netlist; false; }; \
	fi

# True only for a file that holds a slack figure of zero or more
slack_met = awk '$$1 ~ /^-?[0-9.]+$$/ { seen = 1; if ($$1 < 0) missed = 1 } \
	END { exit !seen || missed }' $(1)

# Each build leaves its outcome in one line, which the run of both prints
# again at its end.
SYNTH_RESULT = $(BUILD_DIR)/synth/$(1)/jsd_top/result

ifeq ($(VARIANT_GIVEN),)
synth:
	@status=0; for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory synth VARIANT=$$build || status=1; \
	done; \
	echo; for build in $(BUILDS); do \
	  cat $(call SYNTH_RESULT,$$build) 2> /dev/null || echo "synth $$build: no result"; \
	done; \
	if [ $$status -ne 0 ]; then echo "synth: failed"; exit 1; fi; \
	echo "synth: timing met in every build"
else
synth:
	@rm -f $(addprefix $(SYNTH_DIR)/jsd_top/,summary.rpt worst_slack result)
	@( $(call synth_design,jsd_top,rtl/jsd_$(VARIANT).f,$(SYNTH_SDC),$(SYNTH_DIR)/jsd_top,$(SYNTH_UNITS),20) ) \
	  || { echo "synth $(VARIANT): synthesis failed" > $(call SYNTH_RESULT,$(VARIANT)); exit 1; }
	@cat $(SYNTH_DIR)/jsd_top/summary.rpt
	@result=$(call SYNTH_RESULT,$(VARIANT)); figures="$$(head -n 1 $(SYNTH_DIR)/jsd_top/summary.rpt)"; \
	if $(call slack_met,$(SYNTH_DIR)/jsd_top/worst_slack); then \
	  echo "synth $(VARIANT): timing met, $$figures" > $$result; cat $$result; \
	else \
	  echo "synth $(VARIANT): setup slack is negative or was not reported, $$figures" > $$result; \
	  cat $$result; exit 1; \
	fi
endif

synth-units:
	@status=0; for unit in $(UNITS); do \
	  echo "synthesis of $$unit"; \
	  $(call synth_design,$$unit,rtl/jsd_$(VARIANT).f,$(SYNTH_SDC),$(SYNTH_DIR)/units/$$unit,,3,$(call unit_parameters,$$unit)) || exit 1; \
	  cat $(SYNTH_DIR)/units/$$unit/summary.rpt; echo; \
	  $(call slack_met,$(SYNTH_DIR)/units/$$unit/worst_slack) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "synth-units: setup slack is negative or was not reported in some unit"; exit 1; fi; \
	echo "synth-units: timing met"

# LAYOUT
# Each unit is laid out alone from its own netlist and the top's SDC, since
# the build is past the size that the flow takes whole. After the layout checks
# the routed netlists are proved equal to the RTL and the netlist test runs.
LAYOUT_DIR = $(BUILD_DIR)/synth/$(VARIANT)/layout
LAYOUT_CONFIG := syn/layout/config.mk

# The port delays count from one register of the unit (see the SDC), which
# stands for the whole clock tree only while its skew is small, so a layout
# whose tree skews more than this (ps) fails.
LAYOUT_MAX_SKEW := 50

# The tree is built to a tighter skew, because routing adds to it. Built to
# 50 ps, the stream interface unit came out at 49.0 and 51.0 ps in two runs.
LAYOUT_CTS_SKEW := 40

# Units whose tree is built tighter, as UNIT:PS. The engine's tree came out
# at 55.0 ps when built to 40 ps, once the look-ahead was added.
LAYOUT_CTS_SKEW_UNITS := jsd_eng:30

# Shell: append the line in the shell variable note to the summary of the pnr
# call that runs this step, if any
pnr_note = { [ -z "$(PNR_SUMMARY)" ] || echo "$$note" >> "$(PNR_SUMMARY)"; }

# Earlier layouts of the units are removed first, so that no later step can
# take one of them for a layout of this call.
pnr-layout:
	@rm -rf $(addprefix $(LAYOUT_DIR)/,$(UNITS))
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the folder of OpenROAD-flow-scripts"; \
	  note="layout of $(UNITS): not run without FLOW_HOME"; $(pnr_note); exit 1; }
	@test -n "$(LAYOUT_EXE)" || { echo "pnr: the layout tool is not installed"; \
	  note="layout of $(UNITS): not run without the layout tool"; $(pnr_note); exit 1; }
	@status=0; for unit in $(UNITS); do \
	  $(call synth_unit_if_stale,$$unit) \
	    || { note="layout of $$unit: FAILED, synthesis failed"; $(pnr_note); status=1; continue; }; \
	  mkdir -p $(LAYOUT_DIR)/$$unit; \
	  echo "layout of $$unit"; start=$$(date +%s); skew=$(LAYOUT_CTS_SKEW); \
	  for entry in $(LAYOUT_CTS_SKEW_UNITS); do [ "$${entry%%:*}" = "$$unit" ] && skew=$${entry#*:}; done; \
	  $(MAKE) --no-print-directory -C $(LAYOUT_DIR)/$$unit -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) UNIT=$$unit \
	    UNIT_NETLIST=$(abspath $(SYNTH_DIR))/units/$$unit/$$unit.v \
	    OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(JOBS) $(LAYOUT_TOOL_ARGS) > $(LAYOUT_DIR)/$$unit/flow.log 2>&1 \
	    || { echo "layout of $$unit: FAILED, log in $(LAYOUT_DIR)/$$unit/flow.log"; \
	         note="layout of $$unit: FAILED, the flow stopped after $$(( $$(date +%s) - start )) s"; $(pnr_note); \
	         status=1; continue; }; \
	  echo "layout of $$unit took $$(( $$(date +%s) - start )) s"; \
	  result=$$($(PYTHON) syn/layout/check_layout.py --max-skew $(LAYOUT_MAX_SKEW) --sdc $(SYNTH_SDC) \
	    $(LAYOUT_DIR)/$$unit $$unit 2>&1) || status=1; \
	  echo "$$result"; note="$$(echo "$$result" | tail -n 1)"; $(pnr_note); \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr-layout: failed"; exit 1; fi; \
	echo "pnr-layout: passed"

# The QR is laid out and proved by part (syn/qrd.mk), every other unit whole.
PNR_UNITS = $(filter-out jsd_qrd,$(UNITS))
PNR_DIR = $(BUILD_DIR)/pnr/$(VARIANT)

# A unit of UNIT or UNITS that a build lacks fails its call, and is left out
# of that build in a call for both.
ifeq ($(VARIANT_GIVEN),)
PNR_SELECTED = $(if $(UNIT),$(UNIT),$(if $(filter command line,$(origin UNITS)),$(UNITS)))
PNR_UNKNOWN = $(filter-out $(foreach build,$(BUILDS),$(call build_units,$(build))),$(PNR_SELECTED))
pnr_build = $(if $(PNR_SELECTED),$(if $(filter $(PNR_SELECTED),$(call build_units,$(1))), \
	$(MAKE) --no-print-directory pnr VARIANT=$(1) UNIT="$(filter $(PNR_SELECTED),$(call build_units,$(1)))" \
	  UNITS="$(filter $(PNR_SELECTED),$(call build_units,$(1)))" || status=1; ran="$$ran $(1)";, \
	echo "pnr $(1): skipped as no unit of $(PNR_SELECTED) is in this build"; skipped="$$skipped $(1)";), \
	$(MAKE) --no-print-directory pnr VARIANT=$(1) || status=1; ran="$$ran $(1)";)

pnr:
	@$(if $(PNR_UNKNOWN),echo "pnr: $(PNR_UNKNOWN) is no unit of any build"; exit 1)
	@status=0; ran=; skipped=; \
	$(foreach build,$(BUILDS),$(call pnr_build,$(build))) \
	for build in $$ran; do \
	  echo; echo "pnr $$build summary"; \
	  sed 's/^/  /' $(BUILD_DIR)/pnr/$$build/summary.txt 2> /dev/null || echo "  no summary"; \
	done; \
	echo; for build in $$skipped; do echo "pnr $$build: skipped"; done; \
	for build in $$ran; do \
	  cat $(BUILD_DIR)/pnr/$$build/result 2> /dev/null || echo "pnr $$build: no result"; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: failed"; exit 1; fi; \
	echo "pnr: passed in$$ran"
else
pnr:
	@$(if $(filter-out $(SYNTH_UNITS),$(UNITS)),echo "pnr: $(filter-out $(SYNTH_UNITS),$(UNITS)) is no unit of the $(VARIANT) build"; exit 1)
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR); summary=$(abspath $(PNR_DIR))/summary.txt; : > $$summary; status=0; \
	step() { name=$$1; shift; \
	  if $(MAKE) --no-print-directory "$$@" PNR_SUMMARY=$$summary; then \
	    echo "$$name: passed" >> $$summary; \
	  else \
	    echo "$$name: FAILED" >> $$summary; status=1; return 1; \
	  fi; }; \
	$(if $(PNR_UNITS),step pnr-layout pnr-layout UNITS="$(PNR_UNITS)";) \
	$(if $(filter jsd_qrd,$(UNITS)),if step qrd-synth qrd-synth; then \
	  step qrd-pnr qrd-pnr; \
	  step "qrd-equiv synth" qrd-equiv NETLIST=synth; \
	  step "qrd-equiv routed" qrd-equiv NETLIST=routed; \
	else \
	  echo "qrd-pnr and qrd-equiv: not run without the QR parts" >> $$summary; \
	fi;) \
	$(if $(PNR_UNITS),step pnr-equiv pnr-equiv UNITS="$(PNR_UNITS)";) \
	step pnr-netlist pnr-netlist; \
	echo; echo "pnr $(VARIANT) summary"; sed 's/^/  /' $$summary; \
	if [ $$status -ne 0 ]; then result="pnr $(VARIANT): failed"; else result="pnr $(VARIANT): passed"; fi; \
	echo "$$result" > $(PNR_DIR)/result; echo "$$result"; [ $$status -eq 0 ]
endif

# MUTANTS
# Survivors recorded in the table are listed known issues. Any other mutant
# that is not killed fails the run.
mutants: mutants_selftest
	@$(PYTHON) -B dv/mutants/run.py --jobs $(JOBS) --ci --build-dir $(BUILD_DIR)

# FORMAL
# The jobs run in parallel, each with its output kept together.
formal:
	@$(MAKE) --no-print-directory -j$(JOBS) -Otarget dv_formal

# COVERAGE
# Line and branch coverage of the unit and top-level tests of every shipped
# build, with the test plan's covergroups, merged into one report. The run
# fails when the total or a unit is below the target of lines or branches,
# when a covergroup bin is never hit, when an exclusion matches no point,
# when a test fails that is not a known issue, and when any line of a test's
# data, of the merge or of the report cannot be read. A test of the stream
# list with the rule and seed of an mm test runs once.
COV_BUILDS ?= $(BUILDS)
COV_STREAM_ENGINES ?= 2

coverage:
	@COV_BUILD_JOBS=$(COV_BUILD_JOBS) COV_TOP_BUILD_JOBS=$(COV_TOP_BUILD_JOBS) START_VALUE=$(COV_START_VALUE) \
	  $(PYTHON) -B dv/cov/coverage.py $(foreach b,$(COV_BUILDS),--build $(b)=dv/tests/$(b).list) \
	  --build-dir $(BUILD_DIR) --jobs $(JOBS) --engines $(COV_ENGINES) \
	  --stream-engines $(COV_STREAM_ENGINES) --merge "$(COVERAGE_MERGE)" \
	  $(if $(TESTS),--only $(TESTS)) $(if $(REPORT_ONLY),--report-only)

# EQUIVALENCE AND NETLIST TEST
include syn/signoff.mk

# SORTED QR BY PART
include syn/qrd.mk
