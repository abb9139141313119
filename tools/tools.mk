VERILATOR ?= verilator
SLANG ?= slang
GATESYN ?= gatesyn
POPPY ?= poppy

SIM_TIMESCALE := 1ns/1ps

# LINT
# $(1) top, $(2) parameters as NAME=VALUE, $(3) sources and file lists
lint_verilator = $(VERILATOR) --lint-only -Wall --quiet-stats --top-module $(1) \
	$(addprefix -G,$(2)) rtl/lint/verilator.vlt $(3)
lint_slang = $(SLANG) -q -Wextra -Werror --top $(1) \
	$(foreach p,$(2),-G $(p)) -f rtl/lint/slang.f $(3)

# ELABORATION BY SYNTHESIS
# $(1) top, $(2) parameters, $(3) sources and file lists, $(4) log file
elab_design = tools/elab.sh $(4) $(1) rtl/macros/jsd_macros_sim.f $(foreach p,$(2),-G $(p)) $(3)

# SIMULATION
# $(1) testbench top, $(2) parameters, $(3) sources and file lists,
# $(4) work folder, $(5) seed
sim_poppy = $(POPPY) sim --timescale $(SIM_TIMESCALE) $(addprefix -G,$(2)) $(3) \
	--top $(1) --seed $(5)
sim_verilator = mkdir -p $(4) && $(VERILATOR) --binary --timing --assert --timescale $(SIM_TIMESCALE) \
	-Wno-fatal --quiet-stats -j 2 -Mdir $(4)/verilator --top-module $(1) \
	$(addprefix -G,$(2)) $(3) > $(4)/verilator_build.log 2>&1 \
	|| { cat $(4)/verilator_build.log; exit 1; }; \
	$(4)/verilator/V$(1) +verilator+seed+$(5) +verilator+rand+reset+2

sim_run = $(if $(filter verilator,$(SIM)),$(sim_verilator),$(sim_poppy))

TOOL_VERSIONS = $(VERILATOR) --version; $(SLANG) --version; $(GATESYN) --version; \
	$(POPPY) --version; laypnr --version; eqcheck --version
