VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
GATESYN ?= gatesyn
POPPY ?= poppy

SIM_TIMESCALE := 1ns/1ps

# Tests run side by side, one per core, so each simulation keeps to two
# threads.
POPPY_THREADS ?= 2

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
# START_VALUE (random, 0 or 1) is the state the registers of START_MODULE
# start from in the simulator, and every variable in Verilator. Random values
# are drawn from the seed.
START_VALUE ?= random
START_MODULE ?=
sim_start_poppy = $(if $(START_MODULE),--two-state=$(START_VALUE)$(if $(filter random,$(START_VALUE)),:$(1)) \
	--two-state-module $(START_MODULE))
sim_start_verilator = $(if $(filter 0 1,$(START_VALUE)),$(START_VALUE),2)

# $(1) testbench top, $(2) parameters, $(3) sources and file lists,
# $(4) work folder, $(5) seed
sim_poppy = $(POPPY) sim --threads $(POPPY_THREADS) --timescale $(SIM_TIMESCALE) $(addprefix -G,$(2)) $(3) \
	--top $(1) --seed $(5) $(call sim_start_poppy,$(5))
sim_verilator = mkdir -p $(4) && $(VERILATOR) --binary --timing --assert --timescale $(SIM_TIMESCALE) \
	-Wno-fatal --quiet-stats -j 2 -Mdir $(4)/verilator --top-module $(1) \
	$(addprefix -G,$(2)) $(3) > $(4)/verilator_build.log 2>&1 \
	|| { cat $(4)/verilator_build.log; exit 1; }; \
	$(4)/verilator/V$(1) +verilator+seed+$(5) +verilator+rand+reset+$(sim_start_verilator)

# Coverage runs build each testbench configuration once and share it among
# its tests (dv/cov/cov_run.py). The slow code is compiled without
# optimization, as it only sets up the model and takes most of the build.
COVERAGE_BUILD = $(VERILATOR) --binary --timing --assert --timescale $(SIM_TIMESCALE) \
	-Wno-fatal --quiet-stats --coverage-line --coverage-user \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
	$(if $(COVERAGE_CCACHE),-MAKEFLAGS OBJCACHE=$(COVERAGE_CCACHE))
COVERAGE_MERGE = $(VERILATOR_COVERAGE) --write
COVERAGE_CCACHE ?= $(shell command -v ccache)
sim_coverage = $(PYTHON) -B dv/cov/cov_run.py --builds $(COV_BUILD_DIR) \
	--build-command "$(COVERAGE_BUILD)" --build-jobs $(COV_BUILD_JOBS) \
	--top-build-jobs $(COV_TOP_BUILD_JOBS) \
	--default-param jsd_tb_top:ENGINES=$(COV_ENGINES) \
	--default-param jsd_tb_stream_top:ENGINES=$(COV_STREAM_ENGINES) --top $(1) $(addprefix --param ,$(2)) \
	--work $(4) --seed $(5) --rand-reset $(sim_start_verilator) -- $(3)

sim_run = $(if $(filter coverage,$(SIM)),$(sim_coverage),$(if $(filter verilator,$(SIM)),$(sim_verilator),$(sim_poppy)))

# Elaboration alone, in the simulator of SIM, where coverage means Verilator
# $(1) top, $(2) parameters, $(3) sources and file lists
sim_elab_poppy = $(POPPY) elab --timescale $(SIM_TIMESCALE) $(addprefix -G,$(2)) $(3) --top $(1)
sim_elab_verilator = $(VERILATOR) --lint-only --timing --timescale $(SIM_TIMESCALE) -Wno-fatal \
	--quiet-stats --top-module $(1) $(addprefix -G,$(2)) $(3)
sim_elab = $(if $(filter coverage verilator,$(SIM)),$(sim_elab_verilator),$(sim_elab_poppy))

# SYNTHESIS
# Slow corner of the platform's RVT cells, then every macro view. The macro
# views are in ns and the cells in ps, so the cells are read first.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(SYNTH_LIB_DIR)/fake*.lib))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The layout estimate takes the routing layers and cell sizes from the
# platform's LEF, the wire RC from its RC script, as layout does.
SYNTH_LEF_DIR = $(PLATFORM_DIR)/lef
SYNTH_LEFS = $(SYNTH_LEF_DIR)/asap7_tech_1x_201209.lef $(SYNTH_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(patsubst $(SYNTH_LIB_DIR)/%.lib,$(SYNTH_LEF_DIR)/%.lef,$(SYNTH_MACRO_LIBS))
SYNTH_WIRE_RC = $(PLATFORM_DIR)/setRC.tcl
SYNTH_THREADS ?= $(JOBS)

# With SYNTH_WRITE_STAGES=1 the run also writes the inner stages that guide
# the equivalence check, in the stages folder beside the netlist. The modules
# of SYNTH_KEEP_PORTS keep the ports of their text in the netlist.
SYNTH_WRITE_STAGES ?=
SYNTH_KEEP_PORTS ?=

# Late derate of the synthesis estimate on paths between registers (0.10
# builds them for 90% of the period). Layout and every timing report use
# the SDC alone.
SYNTH_DERATE ?= 0.10

# With SYNTH_PROVABLE=1 synthesis leaves out the rewrites that are hardest for
# the equivalence check.
SYNTH_PROVABLE ?=

# $(1) top, $(2) file list, $(3) SDC, $(4) output folder, $(5) modules kept
# apart for the reports, $(6) number of paths reported, $(7) parameters of
# the top as NAME=VALUE
synth_design = mkdir -p $(4) && \
	SYNTH_TOP=$(1) SYNTH_FILE_LIST=$(2) SYNTH_SDC=$(3) SYNTH_OUT_DIR=$(4) \
	SYNTH_KEEP="$(5)" SYNTH_PATHS=$(6) SYNTH_THREADS=$(SYNTH_THREADS) \
	$(if $(7),SYNTH_PARAMETERS="$(7)") $(if $(SYNTH_WRITE_STAGES),SYNTH_STAGES=$(4)/stages) \
	$(if $(SYNTH_KEEP_PORTS),SYNTH_KEEP_PORTS="$(SYNTH_KEEP_PORTS)") \
	$(if $(SYNTH_PROVABLE),SYNTH_PROVABLE=1) SYNTH_DERATE=$(SYNTH_DERATE) \
	SYNTH_CELL_LIBS="$(SYNTH_CELL_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_LEFS="$(SYNTH_LEFS)" \
	$(if $(SYNTH_WIRE_RC),SYNTH_WIRE_RC=$(SYNTH_WIRE_RC)) \
	$(GATESYN) tools/synth.tcl > $(4)/synth.log 2>&1 \
	|| { tail -20 $(4)/synth.log; echo "synthesis of $(1) failed, log in $(4)/synth.log"; exit 1; }

# EQUIVALENCE
# $(1) work folder, $(2) top, $(3) file list, $(4) netlist, $(5) stages
# folder of its synthesis, $(6) modules kept as boxes in both designs
EQUIV_THREADS ?= 2
EQUIV_WALL_S ?= 3600
equiv_design = EQUIV_CELL_LIBS="$(SYNTH_CELL_LIBS)" EQUIV_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_WALL_S=$(EQUIV_WALL_S) \
	tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)

# NETLIST SIMULATION
# The netlist starts from x, with the platform's cell models and no timing.
NETLIST_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
# $(1) testbench top, $(2) parameters, $(3) sources and file lists, $(4) seed
sim_netlist = $(POPPY) sim --threads $(POPPY_THREADS) --timescale $(SIM_TIMESCALE) -nospecify \
	$(addprefix -G,$(2)) $(addprefix -v ,$(NETLIST_CELL_MODELS)) $(3) --top $(1) --seed $(4)

# LAYOUT
# The stock flow runs with the router in place of openroad.
LAYOUT_EXE ?= $(shell command -v laypnr)

# Port delays are taken from the clock at one register of the unit (see the
# SDC), which stands for the whole tree only where its skew is small. The
# default bound is a tenth of the period, and a unit with macros came out with
# 300 ps, so the tree is built to the Makefile's LAYOUT_CTS_SKEW, or to the
# unit's own target where the recipe sets skew.
LAYOUT_TOOL_ARGS = CTS_ARGS="-max_skew $${skew:-$(LAYOUT_CTS_SKEW)}"

TOOL_VERSIONS = $(VERILATOR) --version; $(SLANG) --version; $(GATESYN) --version; \
	$(POPPY) --version; laypnr --version; eqcheck --version; \
	sby --version; yosys -V; verible-verilog-format --version
