TEST_DIR ?= $(BUILD_DIR)/$(VARIANT)/tests/manual
DV_COMMON_SOURCES = -f rtl/macros/jsd_macros_sim.f $(COMMON_SOURCES)
DV_UNIT_COMMON := dv/unit/common

# The runner sets TEST, SEED and TEST_DIR. A test passes only if its rule
# exits with 0 and prints the line TEST PASSED.

# $(1) rule, $(2) testbench, $(3) parameters
define common_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(call sim_run,$(2),$(3),$$(DV_COMMON_SOURCES) $(DV_UNIT_COMMON)/$(2).sv,$$(TEST_DIR),$$(SEED))
endef

# COMMON MODULES
$(eval $(call common_unit_test,unit_fifo_flops,jsd_queue_tb,DEPTH=5 WIDTH=8))
$(eval $(call common_unit_test,unit_fifo_min,jsd_queue_tb,DEPTH=2 WIDTH=1))
$(eval $(call common_unit_test,unit_fifo_ram,jsd_queue_tb,DEPTH=40 WIDTH=120))
$(eval $(call common_unit_test,unit_fifo_ram_stream,jsd_queue_tb,DEPTH=40 WIDTH=120 PUSH_PERCENT=100 POP_PERCENT=100))
$(eval $(call common_unit_test,unit_skid,jsd_queue_tb,SKID=1 WIDTH=24))
$(eval $(call common_unit_test,unit_skid_stream,jsd_queue_tb,SKID=1 WIDTH=24 PUSH_PERCENT=100 POP_PERCENT=100))
$(eval $(call common_unit_test,unit_rr_arb,jsd_rr_arb_tb,NUM_REQ=5))
$(eval $(call common_unit_test,unit_rr_arb_wide,jsd_rr_arb_tb,NUM_REQ=12))
$(eval $(call common_unit_test,unit_ram_1p_flops,jsd_ram_1p_tb,DEPTH=20 WIDTH=16))
$(eval $(call common_unit_test,unit_ram_1p_macro,jsd_ram_1p_tb,DEPTH=64 WIDTH=300 EXPECT_ROWS=1 EXPECT_COLS=2))
$(eval $(call common_unit_test,unit_ram_1p_tiled,jsd_ram_1p_tb,DEPTH=600 WIDTH=200 EXPECT_ROWS=3 EXPECT_COLS=2))
$(eval $(call common_unit_test,unit_ram_1p_chosen,jsd_ram_1p_tb,DEPTH=512 WIDTH=20 MACRO_DEPTH=512 MACRO_WIDTH=8 EXPECT_ROWS=1 EXPECT_COLS=3))
$(eval $(call common_unit_test,unit_ram_1p_deep,jsd_ram_1p_tb,DEPTH=3000 WIDTH=40 EXPECT_ROWS=2 EXPECT_COLS=2))
$(eval $(call common_unit_test,unit_ram_2p_flops,jsd_ram_2p_tb,DEPTH=16 WIDTH=32))
$(eval $(call common_unit_test,unit_ram_2p_flops_odd,jsd_ram_2p_tb,DEPTH=20 WIDTH=16))
$(eval $(call common_unit_test,unit_ram_2p_macro,jsd_ram_2p_tb,DEPTH=32 WIDTH=384 EXPECT_ROWS=1 EXPECT_COLS=9))
$(eval $(call common_unit_test,unit_ram_2p_tiled,jsd_ram_2p_tb,DEPTH=200 WIDTH=70 EXPECT_ROWS=2 EXPECT_COLS=2))

# TRANSACTION-LEVEL MODEL
.PHONY: model_selftest model_llr_accuracy
model_selftest:
	$(PYTHON) -B dv/model/test_model.py

model_llr_accuracy:
	$(PYTHON) -B dv/model/llr_accuracy.py --seed $(SEED)

# CSR AND DMA
DV_CSR_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	rtl/core/jsd_csr_ring.sv rtl/core/jsd_csr.sv
DV_DMA_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_dma' rtl/jsd_mm.f)

.PHONY: unit_csr
unit_csr:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_csr_tb,,$(DV_CSR_SOURCES) dv/unit/csr/jsd_csr_tb.sv,$(TEST_DIR),$(SEED))

# SORTED QR BRING-UP
DV_QRD_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_qrd' rtl/jsd_mm.f)

# $(1) rule, $(2) case generator options, $(3) testbench plusargs
define qrd_bringup_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/unit/qrd_bringup/gen_cases.py $$(TEST_DIR)/cases.txt --seed $$(SEED) $(2)
	$$(call sim_run,jsd_qrd_bringup_tb,,$$(DV_QRD_SOURCES) dv/unit/qrd_bringup/jsd_qrd_bringup_tb.sv,$$(TEST_DIR),$$(SEED)) +cases=$$(TEST_DIR)/cases.txt $(3)
endef

$(eval $(call qrd_bringup_test,qrd_bringup_mix,--count 400,))
$(eval $(call qrd_bringup_test,qrd_bringup_backpressure,--count 400,+gap=30 +stall=40))
$(eval $(call qrd_bringup_test,qrd_bringup_reset,--count 300,+gap=20 +stall=30 +reset_after=97))
$(eval $(call qrd_bringup_test,qrd_bringup_rate4x4,--mode rate4 --count 200,+target=8))
$(eval $(call qrd_bringup_test,qrd_bringup_rate8x8,--mode rate8 --count 120,+target=32))

# SORTED QR, SHARED STEPS
# Mixed sizes both ways round, second passes meeting new matrices, all tags
# in use behind a held output, and a reset while second passes are in flight.
$(eval $(call qrd_bringup_test,qrd_bringup_mix48,--mode mix48 --count 300,+gap=10 +stall=20 +meets=50))
$(eval $(call qrd_bringup_test,qrd_bringup_pass2,--mode pass2 --count 300,+meets=50))
$(eval $(call qrd_bringup_test,qrd_bringup_tags,--mode tags --count 300,+hold=3000 +stall=30 +full_tags=64))
$(eval $(call qrd_bringup_test,qrd_bringup_reset8,--mode pass2 --count 200,+stall=25 +reset_after=60))

# CHANNEL STORE AND DISPATCH
DV_HBUF_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_hbuf' rtl/jsd_mm.f)
DV_DISP_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_disp' rtl/jsd_mm.f)

# $(1) rule, $(2) unit, $(3) sources, $(4) parameters
define hbuf_disp_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(call sim_run,jsd_$(2)_tb,$(4),$$($(3)) dv/unit/$(2)/jsd_$(2)_tb.sv,$$(TEST_DIR),$$(SEED))
endef

$(eval $(call hbuf_disp_test,unit_hbuf,hbuf,DV_HBUF_SOURCES,))
$(eval $(call hbuf_disp_test,unit_hbuf_stream,hbuf,DV_HBUF_SOURCES,READY_PERCENT=100))
$(eval $(call hbuf_disp_test,unit_hbuf_slow_qr,hbuf,DV_HBUF_SOURCES,READY_PERCENT=30 QR_LATENCY=200))
$(eval $(call hbuf_disp_test,unit_hbuf_kills,hbuf,DV_HBUF_SOURCES,KILL_PERCENT=80))
$(eval $(call hbuf_disp_test,unit_hbuf_reset,hbuf,DV_HBUF_SOURCES,RESET_AT=700))
$(eval $(call hbuf_disp_test,unit_hbuf_backpressure,hbuf,DV_HBUF_SOURCES,READY_PERCENT=30))
$(eval $(call hbuf_disp_test,unit_disp,disp,DV_DISP_SOURCES,SCENARIO=0))
$(eval $(call hbuf_disp_test,unit_disp_stream,disp,DV_DISP_SOURCES,SCENARIO=0 READY_PERCENT=100))
$(eval $(call hbuf_disp_test,unit_disp_burst,disp,DV_DISP_SOURCES,SCENARIO=1))
$(eval $(call hbuf_disp_test,unit_disp_utilization,disp,DV_DISP_SOURCES,SCENARIO=2))
$(eval $(call hbuf_disp_test,unit_disp_reset,disp,DV_DISP_SOURCES,SCENARIO=0 RESET_AT=500))
$(eval $(call hbuf_disp_test,unit_disp_killed_backlog,disp,DV_DISP_SOURCES,SCENARIO=3))
$(eval $(call hbuf_disp_test,unit_disp_few_contexts,disp,DV_DISP_SOURCES,SCENARIO=0 CONTEXTS_USED=2))
$(eval $(call hbuf_disp_test,unit_disp_killed_wrap,disp,DV_DISP_SOURCES,SCENARIO=4))
$(eval $(call hbuf_disp_test,unit_disp_stream_hold,disp,DV_DISP_SOURCES,SCENARIO=5 OUT_BYTES=8))
$(eval $(call hbuf_disp_test,unit_disp_end_run,disp,DV_DISP_SOURCES,SCENARIO=6 OUT_BYTES=8))

# $(1) rule, $(2) parameters
define dma_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(call sim_run,jsd_dma_tb,$(2),$$(DV_DMA_SOURCES) dv/unit/dma/jsd_dma_tb.sv,$$(TEST_DIR),$$(SEED))
endef

$(eval $(call dma_unit_test,unit_dma,MODE=0))
$(eval $(call dma_unit_test,unit_dma_rd_err,MODE=1))
$(eval $(call dma_unit_test,unit_dma_kill,MODE=2))
$(eval $(call dma_unit_test,unit_dma_wr_err,MODE=4))
$(eval $(call dma_unit_test,unit_dma_rate,MODE=3 READY_PERCENT=100 LAT_MIN=200 LAT_MAX=200 SLOTS=64))

# Q^H Y AND REORDER BUFFER
DV_QHY_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_qhy' rtl/jsd_mm.f)
DV_ROB_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_rob' rtl/jsd_mm.f)

# $(1) rule, $(2) case options, $(3) plusargs
define qhy_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/unit/qhy/qhy_case.py --seed $$(SEED) --out $$(TEST_DIR) $(2)
	$$(call sim_run,jsd_qhy_tb,,$$(DV_QHY_SOURCES) dv/unit/qhy/jsd_qhy_tb.sv,$$(TEST_DIR),$$(SEED)) \
		+case=$$(TEST_DIR) $(3)
endef

define rob_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/unit/rob/rob_case.py --seed $$(SEED) --out $$(TEST_DIR) $(2)
	$$(call sim_run,jsd_rob_tb,,$$(DV_ROB_SOURCES) dv/unit/rob/jsd_rob_tb.sv,$$(TEST_DIR),$$(SEED)) \
		+case=$$(TEST_DIR) $(3)
endef

$(eval $(call qhy_unit_test,unit_qhy,--jobs 12,))
$(eval $(call qhy_unit_test,unit_qhy_slow,--jobs 12,+ready=30))
$(eval $(call qhy_unit_test,unit_qhy_rate,--jobs 1 --rate,+valid=100 +ready=100 +delay=4 +min_rate=400))
$(eval $(call qhy_unit_test,unit_qhy_reset,--jobs 12,+reset_at=150))

.PHONY: unit_qhy_clip
unit_qhy_clip:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_qhy_clip_tb,,rtl/pkg/jsd_pkg.sv rtl/core/jsd_qhy_clip.sv dv/unit/qhy/jsd_qhy_clip_tb.sv,$(TEST_DIR),$(SEED))
$(eval $(call rob_unit_test,unit_rob,--jobs 14,+full=1))
$(eval $(call rob_unit_test,unit_rob_slow,--jobs 14,+ready=20 +full=1))
$(eval $(call rob_unit_test,unit_rob_rate,--jobs 1 --rate,+ready=100 +gap=0 +min_rate=750))
$(eval $(call rob_unit_test,unit_rob_reset,--jobs 14,+reset_at=300))

# RESET WITH OUT-OF-RANGE RECORDS
# They sit on the idle allocation bus through both resets.
$(eval $(call rob_unit_test,unit_rob_reset_garbage,--jobs 14,+reset_at=300 +garbage=1))

# TOP-LEVEL TESTBENCH OF THE MM BUILD
DV_TB := dv/tb
DV_TB_COMMON := $(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_apb.sv $(DV_TB)/jsd_tb_axi_mem.sv \
	$(DV_TB)/jsd_tb_axi_check.sv $(DV_TB)/jsd_tb_trace.sv
DV_TOP_SOURCES = -f rtl/jsd_mm.f -f rtl/macros/jsd_macros_sim.f $(DV_TB_COMMON) $(DV_TB)/jsd_tb_top.sv
DV_GEN = $(PYTHON) -B dv/gen/gen_test.py
DV_CASES := dv/tests/cases

# Testbench components on their own
.PHONY: tb_apb tb_axi tb_axi_faults tb_trace
tb_apb:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_tb_apb_test,,$(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_apb.sv $(DV_TB)/jsd_tb_apb_model.sv $(DV_TB)/jsd_tb_apb_test.sv,$(TEST_DIR),$(SEED))

tb_axi:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_tb_axi_test,,$(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_axi_mem.sv $(DV_TB)/jsd_tb_axi_check.sv $(DV_TB)/jsd_tb_axi_test.sv,$(TEST_DIR),$(SEED))

tb_axi_faults:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_tb_axi_fault_test,,$(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_axi_check.sv $(DV_TB)/jsd_tb_axi_fault_test.sv,$(TEST_DIR),$(SEED))

tb_trace:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_tb_trace_test,,$(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_trace.sv $(DV_TB)/jsd_tb_trace_test.sv,$(TEST_DIR),$(SEED))

# $(1) rule, $(2) scenario, $(3) generator options. The list's seed replaces
# the scenario's own.
define top_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(DV_GEN) $(2) --seed $$(SEED) $(3) -o $$(TEST_DIR)/test.tst
	$$(call sim_run,jsd_tb_top,TEST_FILE=\"$$(TEST_DIR)/test.tst\",$$(DV_TOP_SOURCES),$$(TEST_DIR),$$(SEED))
endef

DV_TOP_CASES := $(filter-out bad_desc,$(basename $(notdir $(wildcard $(DV_CASES)/*.scn))))
$(foreach c,$(DV_TOP_CASES),$(eval $(call top_test,top_$(c),$(DV_CASES)/$(c).scn,)))

DV_BAD_RULES := nt_zero nt_high nr_low nr_high qam_zero qam_high qam_unused budget_low \
	budget_high clip_zero nsc_zero reuse_zero reserved0 reserved0_mid reserved0_high reserved2 \
	reserved7 h_align y_align o_align h_end y_end o_end
$(foreach r,$(DV_BAD_RULES),$(eval $(call top_test,top_bad_$(r),$(DV_CASES)/bad_desc.scn,--set rule=$(r))))
$(eval $(call dma_unit_test,unit_dma_reset,MODE=5))
$(eval $(call dma_unit_test,unit_dma_random,MODE=6))
$(eval $(call dma_unit_test,unit_dma_random_kill,MODE=7))
$(eval $(call dma_unit_test,unit_dma_stress,MODE=7 SLOTS=1 READY_PERCENT=40 LAT_MAX=300))

# DMA LANDING BUFFER
$(eval $(call dma_unit_test,unit_dma_h_rate,MODE=8 READY_PERCENT=100 LAT_MIN=200 LAT_MAX=200 SLOTS=64))

# LANDING BUFFER KILLS, LATE ERRORS AND Y RATE
DMA_LAT200 := READY_PERCENT=100 LAT_MIN=200 LAT_MAX=200
$(eval $(call dma_unit_test,unit_dma_kill_reads,MODE=9 $(DMA_LAT200) SLOTS=64))
$(eval $(call dma_unit_test,unit_dma_kill_parked,MODE=10 $(DMA_LAT200) SLOTS=1))
$(eval $(call dma_unit_test,unit_dma_rd_err_next,MODE=11 $(DMA_LAT200) SLOTS=64))
$(eval $(call dma_unit_test,unit_dma_rd_err_next_y,MODE=11 ERR_Y=1 $(DMA_LAT200) SLOTS=64))
$(eval $(call dma_unit_test,unit_dma_y_rate,MODE=12 $(DMA_LAT200) SLOTS=4 FREE_AFTER_Y=1))

# The many-jobs case again, with a probe bound into the mover that prints the
# job rate and fails if a launched job never retires.
.PHONY: top_many_jobs_1x1_rate
top_many_jobs_1x1_rate:
	@mkdir -p $(TEST_DIR)
	$(DV_GEN) $(DV_CASES)/many_jobs_1x1.scn --seed $(SEED) -o $(TEST_DIR)/test.tst
	$(call sim_run,jsd_tb_top,TEST_FILE=\"$(TEST_DIR)/test.tst\",$(DV_TOP_SOURCES) dv/unit/dma/jsd_dma_job_probe.sv,$(TEST_DIR),$(SEED))

# ENGINE BRING-UP
DV_ENG_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep -E '^rtl/core/jsd_(pen|llr|eng)' rtl/jsd_mm.f)

# $(1) rule, $(2) case options, $(3) plusargs
define eng_bringup_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/unit/eng_bringup/eng_cases.py $$(TEST_DIR)/vectors.txt --seed $$(SEED) $(2)
	$$(call sim_run,jsd_eng_bringup_tb,,$$(DV_ENG_SOURCES) dv/unit/eng_bringup/jsd_eng_bringup_tb.sv,$$(TEST_DIR),$$(SEED)) \
		+VECTORS=$$(TEST_DIR)/vectors.txt $(3)
endef

$(eval $(call eng_bringup_test,eng_bringup_small,--mode small --count 300,))
$(eval $(call eng_bringup_test,eng_bringup_mid,--mode mid --count 300,))
$(eval $(call eng_bringup_test,eng_bringup_full,--mode full --count 300,+READY=50 +GAP=40))
$(eval $(call eng_bringup_test,eng_bringup_edge,--mode edge --count 300,))
$(eval $(call eng_bringup_test,eng_bringup_model,--mode model --count 300,))
$(eval $(call eng_bringup_test,eng_bringup_kill,--mode full --count 300,+KILL=15))
$(eval $(call eng_bringup_test,eng_bringup_reset,--mode full --count 200,+RESET_AT=3000 +KILL=5))
$(eval $(call eng_bringup_test,eng_bringup_rate,--mode full --count 200,+READY=100 +GAP=0))

# SORTED QR AND ENGINE UNIT TESTBENCHES
DV_QRD_UNIT_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_qrd' rtl/jsd_mm.f)
DV_ENG_UNIT_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep -E '^rtl/core/jsd_(pen|llr|eng)' rtl/jsd_mm.f)

# $(1) rule, $(2) case options, $(3) plusargs
define qrd_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/unit/qrd/qrd_cases.py $$(TEST_DIR)/cases.txt --seed $$(SEED) $(2)
	$$(call sim_run,jsd_qrd_tb,,$$(DV_QRD_UNIT_SOURCES) dv/unit/qrd/jsd_qrd_tb.sv,$$(TEST_DIR),$$(SEED)) \
		+cases=$$(TEST_DIR)/cases.txt +out=$$(TEST_DIR)/outputs.txt $(3)
	$$(PYTHON) -B dv/unit/qrd/qrd_residual.py $$(TEST_DIR)/cases.txt $$(TEST_DIR)/outputs.txt
endef

define eng_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/unit/eng/eng_cases.py $$(TEST_DIR)/cases.txt --seed $$(SEED) $(2)
	$$(call sim_run,jsd_eng_tb,,$$(DV_ENG_UNIT_SOURCES) dv/unit/eng/jsd_eng_tb.sv,$$(TEST_DIR),$$(SEED)) \
		+cases=$$(TEST_DIR)/cases.txt $(3)
endef

$(eval $(call qrd_unit_test,unit_qrd,--mode mix,))
$(eval $(call qrd_unit_test,unit_qrd_rate4x4,--mode rate4 --count 200,+gap=0 +stall=0 +rate=8))
$(eval $(call qrd_unit_test,unit_qrd_rate8x8,--mode rate8 --count 120,+gap=0 +stall=0 +rate=32))
$(eval $(call qrd_unit_test,unit_qrd_reset,--mode mix,+reset_at=97))
$(eval $(call eng_unit_test,unit_eng,--set small --jitter,))
$(eval $(call eng_unit_test,unit_eng_wide,--set wide,))
$(eval $(call eng_unit_test,unit_eng_edge,--set edge --jitter,))
$(eval $(call eng_unit_test,unit_eng_junk,--set small,+junk=1 +ready=50 +gap=50))
$(eval $(call eng_unit_test,unit_eng_stream,--set small,+ready=100 +gap=0 +grant=100 +foreign=0))
$(eval $(call eng_unit_test,unit_eng_reset,--set small,+reset_at=40))
$(eval $(call eng_unit_test,unit_eng_kill,--set small,+kill=20 +reset_at=60))
$(eval $(call eng_unit_test,unit_eng_reset_idle,--set edge,+reset_idle=1))

# Hazards of the engine's stage split, each on vectors whose model trace
# shows the event
$(eval $(call eng_unit_test,unit_eng_radius,--set radius --jitter,))
$(eval $(call eng_unit_test,unit_eng_backtrack,--set backtrack --jitter,))
$(eval $(call eng_unit_test,unit_eng_single,--set single --jitter,))
$(eval $(call eng_unit_test,unit_eng_kill_mid,--set backtrack,+kill_mid=70))
$(eval $(call eng_unit_test,unit_eng_ties,--set ties --jitter,))
$(eval $(call eng_unit_test,unit_eng_review,--set review --jitter,))
$(eval $(call eng_unit_test,unit_eng_masks,--set masks,+serial=1))
$(eval $(call eng_unit_test,unit_eng_limit,--set limit --jitter,))

# Four results queued at the result buffer: from the first load beat to the
# first result beat, 8 cycles to the root turn, 4 for the end turn, 3 to the
# bus and 3 (n + 2) for the results ahead, with n = 6 beats.
$(eval $(call eng_unit_test,unit_eng_drain,--set drain,+ready=100 +gap=0 +grant=100 +foreign=0 +overhead_limit=39))

# MUTANTS
# Every survivor fails this rule. The Makefile's mutants target runs the
# same script with --ci, which accepts the survivors that the table records.
.PHONY: dv_mutants
dv_mutants:
	$(PYTHON) -B dv/mutants/run.py --jobs $(JOBS)

# FORMAL PROPERTIES
# The Makefile's formal target runs dv_formal. Each job runs from dv/formal,
# where its file list is relative, and sby exits non-zero on a failed,
# undecided or timed-out proof. A job prints its result, its depth (as set
# in its sby file, or full proof when unbounded) and its wall time.
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS := pen:qam4 pen:bmc10_qam16 pen:bmc10_mixed llr:bmc12 rob:bmc16 rob:rows_induction disp:bmc18 \
	disp:bmc18_two hbuf:bmc15 csr:bmc28 csr:order_induction eng:flow_k12
# Jobs run only by name: proofs that do not fit the time of CI, and the
# reach check of the slot proof. The formal notes give their state
# (Jungfrau-SD formal proofs, section Results).
FORMAL_OPEN := pen:qam16 pen:mixed llr:qam4 llr:qam16 llr:mixed csr:order csr:status csr:status_given_order \
	hbuf:reach

formal_file = $(word 1,$(subst :, ,$(1)))
formal_task = $(word 2,$(subst :, ,$(1)))
formal_name = $(subst :,_,$(1))
formal_log = $(abspath $(FORMAL_DIR))/$(call formal_name,$(1)).log

# Depth of task $(2) in dv/formal/jsd_$(1).sby, whose lines may also be
# given under a tag of the task. A task in prove mode is a full proof, and
# its depth is then the length of its induction.
formal_depth = $(shell awk -v task="$(2)" '/^\[/ { section = $$0 } \
	(section == "[tasks]" && $$1 == task) { for (i = 1; i <= NF; i++) label[$$i ":"] = 1 } \
	(section == "[options]" && (($$1 in label) || NF == 2)) { key = NF == 2 ? $$1 : $$2; \
	value = NF == 2 ? $$2 : $$3; if (key == "depth") depth = value; if (key == "mode") mode = value } \
	(section == "[engines]" && (($$1 in label) || $$1 !~ /:$$/)) { engine = engine " " $$0 } \
	END { if (mode == "prove") print (depth == "" || engine !~ /smtbmc/ ? "full proof" : \
	"full proof, induction length " depth); else print "depth " depth }' dv/formal/jsd_$(1).sby)

.PHONY: dv_formal $(addprefix formal_,$(subst :,_,$(FORMAL_JOBS) $(FORMAL_OPEN)))
dv_formal: $(addprefix formal_,$(subst :,_,$(FORMAL_JOBS)))
	@echo "formal: every proof passed"

define formal_job
formal_$(call formal_name,$(1)):
	@mkdir -p $$(FORMAL_DIR)
	@start=$$$$(date +%s); \
	cd dv/formal && sby -f -d $$(abspath $$(FORMAL_DIR))/$(call formal_name,$(1)) \
	  jsd_$(call formal_file,$(1)).sby $(call formal_task,$(1)) > $(call formal_log,$(1)) 2>&1; \
	status=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	result=$$$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $(call formal_log,$(1)) | tail -n 1); \
	if [ $$$$status -eq 0 ] && [ "$$$$result" = PASS ]; then \
	  echo "formal $(1): PASS, $(call formal_depth,$(call formal_file,$(1)),$(call formal_task,$(1))), $$$$seconds s"; \
	else \
	  tail -n 20 $(call formal_log,$(1)); \
	  echo "formal $(1): $$$${result:-ERROR}, $(call formal_depth,$(call formal_file,$(1)),$(call formal_task,$(1))), $$$$seconds s"; \
	  exit 1; \
	fi
endef

$(foreach j,$(FORMAL_JOBS) $(FORMAL_OPEN),$(eval $(call formal_job,$(j))))

# The same checkers bound into unit testbenches
DV_FORMAL_ENG_FLOW_BIND := dv/formal/jsd_eng_flow.sv dv/formal/jsd_eng_flow_bind.sv
# The engine unit test checks progress at the bound proved for small vectors,
# 4 x budget + 32, and the other tests at the dispatcher's allowance.
DV_FORMAL_ENG_BIND := dv/formal/jsd_pen_check.sv dv/formal/jsd_llr_check.sv \
	dv/formal/jsd_eng_check.sv dv/formal/jsd_pen_bind.sv dv/formal/jsd_llr_bind.sv \
	dv/formal/jsd_eng_bind.sv -DJSD_ENG_FLOW_SLACK=32 $(DV_FORMAL_ENG_FLOW_BIND)
# The engine progress invariants also run in every top-level test.
DV_TB_COMMON += $(DV_FORMAL_ENG_FLOW_BIND)
DV_FORMAL_ROB_BIND := dv/formal/jsd_rob_check.sv dv/formal/jsd_rob_rows.sv dv/formal/jsd_rob_bind.sv
DV_FORMAL_DISP_BIND := dv/formal/jsd_disp_check.sv dv/formal/jsd_disp_bind.sv
DV_FORMAL_HBUF_BIND := dv/formal/jsd_hbuf_check.sv dv/formal/jsd_hbuf_bind.sv
DV_FORMAL_CSR_BIND := dv/formal/jsd_csr_check.sv dv/formal/jsd_csr_ring_inv.sv dv/formal/jsd_csr_bind.sv

.PHONY: sva_eng sva_rob sva_disp sva_hbuf sva_csr
sva_eng:
	@mkdir -p $(TEST_DIR)
	$(PYTHON) -B dv/unit/eng/eng_cases.py $(TEST_DIR)/cases.txt --seed $(SEED) --set small --jitter
	$(call sim_run,jsd_eng_tb,,$(DV_ENG_UNIT_SOURCES) $(DV_FORMAL_ENG_BIND) dv/unit/eng/jsd_eng_tb.sv,$(TEST_DIR),$(SEED)) \
		+cases=$(TEST_DIR)/cases.txt

sva_rob:
	@mkdir -p $(TEST_DIR)
	$(PYTHON) -B dv/unit/rob/rob_case.py --seed $(SEED) --out $(TEST_DIR) --jobs 14
	$(call sim_run,jsd_rob_tb,,$(DV_ROB_SOURCES) $(DV_FORMAL_ROB_BIND) dv/unit/rob/jsd_rob_tb.sv,$(TEST_DIR),$(SEED)) \
		+case=$(TEST_DIR) +full=1

sva_disp:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_disp_tb,SCENARIO=0 CONTEXTS_USED=2,$(DV_DISP_SOURCES) $(DV_FORMAL_DISP_BIND) dv/unit/disp/jsd_disp_tb.sv,$(TEST_DIR),$(SEED))

sva_hbuf:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_hbuf_tb,KILL_PERCENT=50,$(DV_HBUF_SOURCES) $(DV_FORMAL_HBUF_BIND) dv/unit/hbuf/jsd_hbuf_tb.sv,$(TEST_DIR),$(SEED))

sva_csr:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_csr_tb,,$(DV_CSR_SOURCES) $(DV_FORMAL_CSR_BIND) dv/unit/csr/jsd_csr_tb.sv,$(TEST_DIR),$(SEED))

# The dispatcher's load and drain allowance against one engine whose four
# contexts end in consecutive cycles with six-beat results
.PHONY: unit_disp_drain
unit_disp_drain:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_disp_drain_tb,,$(DV_DISP_SOURCES) $(shell grep -E '^rtl/core/jsd_(pen|llr|eng)' rtl/jsd_mm.f) $(DV_FORMAL_ENG_FLOW_BIND) dv/unit/disp/jsd_disp_drain_tb.sv,$(TEST_DIR),$(SEED))

# One engine instead of twelve, on the back-to-back scenario
.PHONY: top_one_engine
top_one_engine:
	@mkdir -p $(TEST_DIR)
	$(DV_GEN) $(DV_CASES)/back_to_back.scn --seed $(SEED) -o $(TEST_DIR)/test.tst
	$(call sim_run,jsd_tb_top,ENGINES=1 TEST_FILE=\"$(TEST_DIR)/test.tst\",$(DV_TOP_SOURCES),$(TEST_DIR),$(SEED))

# MUTANT EQUIVALENCE
# Outside CI. Every job stops after its own SymbiYosys time limit.
.PHONY: mutants_equiv
mutants_equiv:
	$(PYTHON) -B dv/mutants/equiv/run_equiv.py --jobs $(JOBS) $(if $(IDS),--ids $(IDS))

# LLR ACCURACY THROUGH THE TOP LEVEL
# The testbench dumps every write beat, and the sweep script compares the
# written LLRs with its floating-point reference. The check runs even when the
# simulation fails, so that the figure is always printed.
# $(1) rule, $(2) sweep size
define llr_sweep_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(PYTHON) -B dv/gen/llr_sweep.py prepare $$(TEST_DIR) --seed $$(SEED) $(2)
	rm -f $$(TEST_DIR)/writes.txt
	$$(call sim_run,jsd_tb_top,TEST_FILE=\"$$(TEST_DIR)/test.tst\",$$(DV_TOP_SOURCES),$$(TEST_DIR),$$(SEED)) \
		+dump=$$(abspath $$(TEST_DIR))/writes.txt; status=$$$$?; \
		$$(PYTHON) -B dv/gen/llr_sweep.py check $$(TEST_DIR) && exit $$$$status
endef

$(eval $(call llr_sweep_test,top_llr_accuracy,--channels 1 --vectors 4))
$(eval $(call llr_sweep_test,top_llr_accuracy_large,--channels 4 --vectors 4))

# 0 to 12 dB in 2 dB steps. The list runs one part, and the full run takes
# LLR_FULL_PARTS parts of its own seeds side by side and merges their figures.
LLR_SNRS := 0,2,4,6,8,10,12
LLR_FULL_CHANNELS ?= 5
LLR_FULL_PARTS ?= 8
LLR_FULL_SEED ?= 300
LLR_FULL_DIR ?= $(BUILD_DIR)/$(VARIANT)/llr_accuracy_full
$(eval $(call llr_sweep_test,top_llr_accuracy_2db,--channels 1 --vectors 4 --snrs $(LLR_SNRS)))
$(eval $(call llr_sweep_test,top_llr_accuracy_part,--channels $(LLR_FULL_CHANNELS) --vectors 4 --snrs $(LLR_SNRS)))

.PHONY: top_llr_accuracy_full
top_llr_accuracy_full:
	@rm -rf $(LLR_FULL_DIR) && mkdir -p $(LLR_FULL_DIR)
	@status=0; seq 1 $(LLR_FULL_PARTS) | xargs -P $(JOBS) -I{} sh -c \
	  'start=$$(date +%s); $(MAKE) --no-print-directory top_llr_accuracy_part SEED=$$(($(LLR_FULL_SEED) + {})) \
	    TEST_DIR=$(LLR_FULL_DIR)/part{} > $(LLR_FULL_DIR)/part{}.log 2>&1; code=$$?; \
	   echo "part {}: exit $$code, $$(( $$(date +%s) - start )) s, log $(LLR_FULL_DIR)/part{}.log"; exit $$code' \
	  || status=1; \
	$(PYTHON) -B dv/gen/llr_sweep.py merge $(addprefix $(LLR_FULL_DIR)/part,$(shell seq 1 $(LLR_FULL_PARTS))) \
	  || status=1; exit $$status

# Q^H REQUESTS IN FLIGHT
# Reuse 1 against a channel store that answers every other cycle. The QR
# takes nt + nr cycles per matrix, so 2x2 must reach 250 and 4x4 125
# vectors per 1000 cycles to keep up with it.
$(eval $(call qhy_unit_test,unit_qhy_rate_r1_2x2,--jobs 1 --rate --antennas 2 --reuse 1,+valid=100 +ready=100 +delay=0 +min_rate=250))
$(eval $(call qhy_unit_test,unit_qhy_rate_r1_4x4,--jobs 1 --rate --antennas 4 --reuse 1,+valid=100 +ready=100 +delay=0 +min_rate=125))

# Q^H KILLS AND LANDING TIMES
# Most jobs are killed while their requests are in flight, against a slow
# channel store (kill_flight) or just as the store answers (kill_landing).
# The sweeps step the response gap from 0 to 12 cycles at reuse 1, so that
# responses land on every row of a group.
$(eval $(call qhy_unit_test,unit_qhy_kill_flight,--jobs 12 --kill-share 0.7,+delay=30 +kill_on_request=1))
$(eval $(call qhy_unit_test,unit_qhy_kill_landing,--jobs 12 --kill-share 0.7,+delay=8 +kill_on_request=2 +cover=1))
$(eval $(call qhy_unit_test,unit_qhy_sweep_8x8,--jobs 1 --rate --antennas 8 --reuse 1,+valid=100 +ready=100 +sweep=12 +cover=2))
$(eval $(call qhy_unit_test,unit_qhy_sweep_2x2,--jobs 1 --rate --antennas 2 --reuse 1,+valid=100 +ready=100 +sweep=12))

# TOP-LEVEL COVERAGE AND ENGINE MONITORS
DV_TB_COMMON += $(DV_TB)/jsd_tb_perf_pkg.sv $(DV_TB)/jsd_tb_eng_mon.sv $(DV_TB)/jsd_tb_eng_bind.sv \
	$(DV_TB)/jsd_tb_perf_window.sv $(DV_TB)/jsd_tb_cover.sv

# COVERAGE BUILDS
# Coverage runs the top level with fewer engines than the shipped build, so
# that its build fits a CI run. The makes of the single tests get these from
# the environment.
COV_ENGINES ?= 2
COV_BUILD_JOBS ?= 2
COV_TOP_BUILD_JOBS ?= 4
COV_BUILD_DIR ?= $(abspath $(BUILD_DIR))/coverage/builds

# STREAM DATA MOVER
DV_SIF_SOURCES = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) \
	$(shell grep '^rtl/core/jsd_sif' rtl/jsd_stream.f)

# $(1) rule, $(2) parameters
define sif_unit_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(call sim_run,jsd_sif_tb,$(2),$$(DV_SIF_SOURCES) dv/unit/sif/jsd_sif_tb.sv,$$(TEST_DIR),$$(SEED))
endef

$(eval $(call sif_unit_test,unit_sif,MODE=0))
$(eval $(call sif_unit_test,unit_sif_backpressure,MODE=0 READY_PERCENT=30 VALID_PERCENT=40 SLOTS=2))
$(eval $(call sif_unit_test,unit_sif_malformed,MODE=1))
$(eval $(call sif_unit_test,unit_sif_abort,MODE=2))
$(eval $(call sif_unit_test,unit_sif_rate,MODE=3))
$(eval $(call sif_unit_test,unit_sif_reset,MODE=4))

# TOP-LEVEL TESTBENCH OF THE STREAM BUILD
DV_STREAM_TB_COMMON := $(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_apb.sv $(DV_TB)/jsd_tb_trace.sv \
	$(DV_TB)/jsd_tb_axis_source.sv $(DV_TB)/jsd_tb_axis_sink.sv $(DV_FORMAL_ENG_FLOW_BIND)
DV_STREAM_SOURCES = -f rtl/jsd_stream.f -f rtl/macros/jsd_macros_sim.f $(DV_STREAM_TB_COMMON) \
	$(DV_TB)/jsd_tb_stream_top.sv
DV_STREAM_CASES := $(DV_CASES)/stream

.PHONY: tb_axis
tb_axis:
	@mkdir -p $(TEST_DIR)
	$(call sim_run,jsd_tb_axis_test,,$(DV_TB)/jsd_tb_pkg.sv $(DV_TB)/jsd_tb_axis_source.sv $(DV_TB)/jsd_tb_axis_sink.sv $(DV_TB)/jsd_tb_axis_test.sv,$(TEST_DIR),$(SEED))

# $(1) rule, $(2) scenario, $(3) generator options
define stream_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$$(DV_GEN) $(2) --build stream --seed $$(SEED) $(3) -o $$(TEST_DIR)/test.tst
	$$(call sim_run,jsd_tb_stream_top,TEST_FILE=\"$$(TEST_DIR)/test.tst\",$$(DV_STREAM_SOURCES),$$(TEST_DIR),$$(SEED))
endef

# The mm scenarios that apply to the stream build, then its own
DV_STREAM_SHARED := smoke_2x2_hard smoke_2x2_llr nt1_qam4 nt1_qam16_nr4 nt2_qam16_b32_r4 \
	nt2_nr4_mixed_bnt nt2_unbounded sigma_per_sc back_to_back abort_mid reset_mid singular \
	corner_4096 bound_small_budget workload_4x4_16 workload_3x3_64 csr_basic ring_wrap \
	many_jobs_1x1 abort_full reset_full sweep_nt random_mix first_reset_short reset_ring_access
$(foreach c,$(DV_STREAM_SHARED),$(eval $(call stream_test,stream_$(c),$(DV_CASES)/$(c).scn,)))
$(foreach c,$(filter-out malformed,$(basename $(notdir $(wildcard $(DV_STREAM_CASES)/*.scn)))), \
	$(eval $(call stream_test,stream_$(c),$(DV_STREAM_CASES)/$(c).scn,)))
DV_MALFORM_KINDS := kind sc early late missing extra
$(foreach k,$(DV_MALFORM_KINDS),$(eval $(call stream_test,stream_malformed_$(k),$(DV_STREAM_CASES)/malformed.scn,--set kind=$(k))))

# LATE WRITE ERROR
# SLVERR on the last burst of the last job, with its response held back 400 cycles.
$(eval $(call dma_unit_test,unit_dma_wr_err_late,MODE=13))

# START FROM ANY STATE
# Top-level tests of both builds with every register of the block started
# from a state drawn from the list's seed (random_) or from all ones (ones_),
# in place of unknowns. In Verilator the start applies to every variable.
DV_START_RULES := top_smoke_2x2_hard top_smoke_2x2_llr top_nt2_qam16_b32_r4 top_reset_mid \
	top_abort_mid stream_smoke_2x2_hard stream_smoke_2x2_llr stream_reset_mid \
	top_first_reset_short stream_first_reset_short

.PHONY: test-random-start $(addprefix random_,$(DV_START_RULES)) $(addprefix ones_,$(DV_START_RULES))
$(foreach r,$(DV_START_RULES),$(eval random_$(r) ones_$(r): START_MODULE := jsd_top))
$(foreach r,$(DV_START_RULES),$(eval random_$(r): START_VALUE := random))
$(foreach r,$(DV_START_RULES),$(eval ones_$(r): START_VALUE := 1))
$(foreach r,$(DV_START_RULES),$(eval random_$(r) ones_$(r): $(r)))

# Coverage runs start the other tests from zero, since a random start of
# every test has not had a full run yet.
COV_START_VALUE ?= 0

# The tests of both lists whose rule starts so
test-random-start:
	@status=0; for variant in $(BUILDS); do \
	  tests=$$(awk '$$2 ~ /^(random|ones)_/ { printf "%s%s", sep, $$1; sep = "," }' dv/tests/$$variant.list); \
	  $(PYTHON) dv/run_tests.py --list dv/tests/$$variant.list --variant $$variant \
	    --build-dir $(BUILD_DIR) --jobs $(JOBS) --sim $(SIM) --only "$$tests" || status=1; \
	done; exit $$status
# TOP-LEVEL PORT LOG
# +port_log=FILE writes a cycle log of the port handshakes, for comparing the
# traffic of two simulators.
DV_TB_COMMON += $(DV_TB)/jsd_tb_port_log.sv

# SHARED SEQUENCER
# Both testbench tops include jsd_tb_seq.svh from the testbench folder.
DV_TB_COMMON += -I$(DV_TB)
DV_STREAM_TB_COMMON += -I$(DV_TB)
