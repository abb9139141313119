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

# The stream build ships once its interface unit exists.
BUILDS := mm $(if $(wildcard rtl/core/jsd_sif.sv),stream)
SKIPPED_BUILDS := $(filter-out $(BUILDS),mm stream)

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

.PHONY: help lint elab test coverage formal mutants model synth pnr versions
.PHONY: lint-common elab-common $(addprefix lint-,mm stream) $(addprefix elab-,mm stream)

help:
	@echo "make lint       lint every shipped build and the common modules"
	@echo "make elab       read every shipped build with synthesis and check the netlist rules"
	@echo "make test       run the tests in dv/tests/VARIANT.list"
	@echo "make versions   print the tool versions"
	@echo "make coverage formal mutants model synth pnr   not yet available"
	@echo ""
	@echo "VARIANT=mm|stream (now $(VARIANT)), SIM=default|verilator (now $(SIM)),"
	@echo "SEED=N for a single test rule, TESTS=NAME,... to run some tests of a list,"
	@echo "BUILD_DIR=DIR for all outputs (now $(BUILD_DIR))."

# LINT
lint: lint-common $(addprefix lint-,$(BUILDS))
	@$(foreach b,$(SKIPPED_BUILDS),echo "lint $(b): not run, its interface unit is not written yet";)
	@echo "lint: passed"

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
	@$(foreach b,$(SKIPPED_BUILDS),echo "elab $(b): not run, its interface unit is not written yet";)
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

# NOT YET AVAILABLE
coverage formal mutants model synth pnr:
	@echo "make $@: not yet available"
	@exit 1
