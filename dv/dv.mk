TEST_DIR ?= $(BUILD_DIR)/$(VARIANT)/tests/manual
DV_COMMON_SOURCES = -f rtl/macros/jsd_macros_sim.f $(COMMON_SOURCES)
DV_UNIT_COMMON := dv/unit/common

# The runner sets TEST, SEED and TEST_DIR. A test passes only if its rule
# exits with 0 and prints the line TEST PASSED.

# $(1) rule, $(2) testbench top, $(3) parameters, $(4) sources, $(5) plusargs,
# $(6) command that writes the test's inputs, $(7) command that checks its
# outputs
define sim_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TEST_DIR)
	$(6)
	$$(call sim_run,$(2),$(3),$(4),$$(TEST_DIR),$$(SEED)) $(5)
	$(7)
endef
sim_test_rule = $(eval $(call sim_test,$(1),$(2),$(3),$(4),$(5),$(6),$(7)))

# RTL of the units whose files start with jsd_$(1), a pattern such as
# pen|llr|eng. The stream mover is in the stream build only.
dv_core_files = $(shell grep -E '^rtl/core/jsd_($(1))' rtl/jsd_$(if $(filter sif,$(1)),stream,mm).f)
dv_unit_sources = -f rtl/macros/jsd_macros_sim.f rtl/pkg/jsd_pkg.sv $(COMMON_SOURCES) $(call dv_core_files,$(1))

# Testbench dv/unit/$(2)/jsd_$(2)_tb.sv on its unit: $(1) rule, $(3)
# parameters, $(4) more sources
unit_test = $(call sim_test_rule,$(1),jsd_$(2)_tb,$(3),$$(call dv_unit_sources,$(2)) $(4) dv/unit/$(2)/jsd_$(2)_tb.sv)

# COMMON MODULES
# $(1) rule, $(2) testbench, $(3) parameters
common_test = $(call sim_test_rule,$(1),$(2),$(3),$$(DV_COMMON_SOURCES) $(DV_UNIT_COMMON)/$(2).sv)

$(call common_test,unit_fifo_flops,jsd_queue_tb,DEPTH=5 WIDTH=8)
$(call common_test,unit_fifo_min,jsd_queue_tb,DEPTH=2 WIDTH=1)
$(call common_test,unit_fifo_ram,jsd_queue_tb,DEPTH=40 WIDTH=120)
$(call common_test,unit_fifo_ram_stream,jsd_queue_tb,DEPTH=40 WIDTH=120 PUSH_PERCENT=100 POP_PERCENT=100)
$(call common_test,unit_skid,jsd_queue_tb,SKID=1 WIDTH=24)
$(call common_test,unit_skid_stream,jsd_queue_tb,SKID=1 WIDTH=24 PUSH_PERCENT=100 POP_PERCENT=100)
$(call common_test,unit_rr_arb,jsd_rr_arb_tb,NUM_REQ=5)
$(call common_test,unit_rr_arb_wide,jsd_rr_arb_tb,NUM_REQ=12)
$(call common_test,unit_ram_1p_flops,jsd_ram_1p_tb,DEPTH=20 WIDTH=16)
$(call common_test,unit_ram_1p_macro,jsd_ram_1p_tb,DEPTH=64 WIDTH=300 EXPECT_ROWS=1 EXPECT_COLS=2)
$(call common_test,unit_ram_1p_tiled,jsd_ram_1p_tb,DEPTH=600 WIDTH=200 EXPECT_ROWS=3 EXPECT_COLS=2)
$(call common_test,unit_ram_1p_chosen,jsd_ram_1p_tb,DEPTH=512 WIDTH=20 MACRO_DEPTH=512 MACRO_WIDTH=8 EXPECT_ROWS=1 EXPECT_COLS=3)
$(call common_test,unit_ram_1p_deep,jsd_ram_1p_tb,DEPTH=3000 WIDTH=40 EXPECT_ROWS=2 EXPECT_COLS=2)
$(call common_test,unit_ram_2p_flops,jsd_ram_2p_tb,DEPTH=16 WIDTH=32)
$(call common_test,unit_ram_2p_flops_odd,jsd_ram_2p_tb,DEPTH=20 WIDTH=16)
$(call common_test,unit_ram_2p_macro,jsd_ram_2p_tb,DEPTH=32 WIDTH=384 EXPECT_ROWS=1 EXPECT_COLS=9)
$(call common_test,unit_ram_2p_tiled,jsd_ram_2p_tb,DEPTH=200 WIDTH=70 EXPECT_ROWS=2 EXPECT_COLS=2)

# TRANSACTION-LEVEL MODEL
.PHONY: model_selftest model_llr_accuracy
model_selftest:
	$(PYTHON) -B dv/model/test_model.py

model_llr_accuracy:
	$(PYTHON) -B dv/model/llr_accuracy.py --seed $(SEED)

# CSR
$(call unit_test,unit_csr,csr)

# SORTED QR BRING-UP
# $(1) rule, $(2) case generator options, $(3) testbench plusargs
qrd_bringup_test = $(call sim_test_rule,$(1),jsd_qrd_bringup_tb,, \
	$$(call dv_unit_sources,qrd) dv/unit/qrd_bringup/jsd_qrd_bringup_tb.sv,+cases=$$(TEST_DIR)/cases.txt $(3), \
	$$(PYTHON) -B dv/unit/qrd_bringup/gen_cases.py $$(TEST_DIR)/cases.txt --seed $$(SEED) $(2))

$(call qrd_bringup_test,qrd_bringup_mix,--count 400,)
$(call qrd_bringup_test,qrd_bringup_backpressure,--count 400,+gap=30 +stall=40)
$(call qrd_bringup_test,qrd_bringup_reset,--count 300,+gap=20 +stall=30 +reset_after=97)
$(call qrd_bringup_test,qrd_bringup_rate4x4,--mode rate4 --count 200,+target=8)
$(call qrd_bringup_test,qrd_bringup_rate8x8,--mode rate8 --count 120,+target=32)

# SORTED QR, SHARED STEPS
# Mixed sizes both ways round, second passes meeting new matrices, all tags
# in use behind a held output, and a reset while second passes are in flight.
$(call qrd_bringup_test,qrd_bringup_mix48,--mode mix48 --count 300,+gap=10 +stall=20 +meets=50)
$(call qrd_bringup_test,qrd_bringup_pass2,--mode pass2 --count 300,+meets=50)
$(call qrd_bringup_test,qrd_bringup_tags,--mode tags --count 300,+hold=3000 +stall=30 +full_tags=64)
$(call qrd_bringup_test,qrd_bringup_reset8,--mode pass2 --count 200,+stall=25 +reset_after=60)

# CHANNEL STORE AND DISPATCH
$(call unit_test,unit_hbuf,hbuf,)
$(call unit_test,unit_hbuf_stream,hbuf,READY_PERCENT=100)
$(call unit_test,unit_hbuf_slow_qr,hbuf,READY_PERCENT=30 QR_LATENCY=200)
$(call unit_test,unit_hbuf_kills,hbuf,KILL_PERCENT=80)
$(call unit_test,unit_hbuf_reset,hbuf,RESET_AT=700)
$(call unit_test,unit_hbuf_backpressure,hbuf,READY_PERCENT=30)
$(call unit_test,unit_hbuf_qh_held,hbuf,SCENARIO=1)
$(call unit_test,unit_disp,disp,SCENARIO=0)
$(call unit_test,unit_disp_stream,disp,SCENARIO=0 READY_PERCENT=100)
$(call unit_test,unit_disp_burst,disp,SCENARIO=1)
$(call unit_test,unit_disp_utilization,disp,SCENARIO=2)
$(call unit_test,unit_disp_reset,disp,SCENARIO=0 RESET_AT=500)
$(call unit_test,unit_disp_killed_backlog,disp,SCENARIO=3)
$(call unit_test,unit_disp_few_contexts,disp,SCENARIO=0 CONTEXTS_USED=2)
$(call unit_test,unit_disp_killed_wrap,disp,SCENARIO=4)
$(call unit_test,unit_disp_stream_hold,disp,SCENARIO=5 OUT_BYTES=8)
$(call unit_test,unit_disp_end_run,disp,SCENARIO=6 OUT_BYTES=8)

# A run of bad jobs still waiting behind a held output when the budget-1
# vector after it is dispatched, for the stream and the mm output
$(call unit_test,unit_disp_end_hold,disp,SCENARIO=7 OUT_BYTES=8 END_RUN=60)
$(call unit_test,unit_disp_end_hold_mm,disp,SCENARIO=7 END_RUN=60)

# The dispatcher's load and drain allowance against one engine whose four
# contexts end in consecutive cycles with six-beat results
$(call sim_test_rule,unit_disp_drain,jsd_disp_drain_tb,,$$(call dv_unit_sources,disp) \
	$$(call dv_core_files,pen|llr|eng) $$(DV_FORMAL_ENG_FLOW_BIND) dv/unit/disp/jsd_disp_drain_tb.sv)

# DMA
$(call unit_test,unit_dma,dma,MODE=0)
$(call unit_test,unit_dma_rd_err,dma,MODE=1)
$(call unit_test,unit_dma_kill,dma,MODE=2)
$(call unit_test,unit_dma_wr_err,dma,MODE=4)
$(call unit_test,unit_dma_rate,dma,MODE=3 READY_PERCENT=100 LAT_MIN=200 LAT_MAX=200 SLOTS=64)
$(call unit_test,unit_dma_reset,dma,MODE=5)
$(call unit_test,unit_dma_random,dma,MODE=6)
$(call unit_test,unit_dma_random_kill,dma,MODE=7)
$(call unit_test,unit_dma_stress,dma,MODE=7 SLOTS=1 READY_PERCENT=40 LAT_MAX=300)

# DMA LANDING BUFFER
$(call unit_test,unit_dma_h_rate,dma,MODE=8 READY_PERCENT=100 LAT_MIN=200 LAT_MAX=200 SLOTS=64)

# LANDING BUFFER KILLS, LATE ERRORS AND Y RATE
DMA_LAT200 := READY_PERCENT=100 LAT_MIN=200 LAT_MAX=200
$(call unit_test,unit_dma_kill_reads,dma,MODE=9 $(DMA_LAT200) SLOTS=64)
$(call unit_test,unit_dma_kill_parked,dma,MODE=10 $(DMA_LAT200) SLOTS=1)
$(call unit_test,unit_dma_rd_err_next,dma,MODE=11 $(DMA_LAT200) SLOTS=64)
$(call unit_test,unit_dma_rd_err_next_y,dma,MODE=11 ERR_Y=1 $(DMA_LAT200) SLOTS=64)
$(call unit_test,unit_dma_y_rate,dma,MODE=12 $(DMA_LAT200) SLOTS=4 FREE_AFTER_Y=1)

# LATE WRITE ERROR
# SLVERR on the last burst of the last job, with its response held back 400 cycles.
$(call unit_test,unit_dma_wr_err_late,dma,MODE=13)

# Q^H Y AND REORDER BUFFER
# $(1) rule, $(2) unit, $(3) case options, $(4) plusargs, $(5) more sources
case_dir_test = $(call sim_test_rule,$(1),jsd_$(2)_tb,,$$(call dv_unit_sources,$(2)) $(5) dv/unit/$(2)/jsd_$(2)_tb.sv, \
	+case=$$(TEST_DIR) $(4),$$(PYTHON) -B dv/unit/$(2)/$(2)_case.py --seed $$(SEED) --out $$(TEST_DIR) $(3))

$(call case_dir_test,unit_qhy,qhy,--jobs 12,)
$(call case_dir_test,unit_qhy_slow,qhy,--jobs 12,+ready=30)
$(call case_dir_test,unit_qhy_rate,qhy,--jobs 1 --rate,+valid=100 +ready=100 +delay=4 +min_rate=400)
$(call case_dir_test,unit_qhy_reset,qhy,--jobs 12,+reset_at=150)
$(call sim_test_rule,unit_qhy_clip,jsd_qhy_clip_tb,,rtl/pkg/jsd_pkg.sv rtl/core/jsd_qhy_clip.sv dv/unit/qhy/jsd_qhy_clip_tb.sv)
$(call case_dir_test,unit_rob,rob,--jobs 14,+full=1)
$(call case_dir_test,unit_rob_slow,rob,--jobs 14,+ready=20 +full=1)
$(call case_dir_test,unit_rob_rate,rob,--jobs 1 --rate,+ready=100 +gap=0 +min_rate=750)
$(call case_dir_test,unit_rob_reset,rob,--jobs 14,+reset_at=300)

# RESET WITH OUT-OF-RANGE RECORDS
# They sit on the idle allocation bus through both resets.
$(call case_dir_test,unit_rob_reset_garbage,rob,--jobs 14,+reset_at=300 +garbage=1)

# Q^H REQUESTS IN FLIGHT
# Reuse 1 against a channel store that answers every other cycle. The QR
# takes nt + nr cycles per matrix, so 2x2 must reach 250 and 4x4 125
# vectors per 1000 cycles to keep up with it.
$(call case_dir_test,unit_qhy_rate_r1_2x2,qhy,--jobs 1 --rate --antennas 2 --reuse 1,+valid=100 +ready=100 +delay=0 +min_rate=250)
$(call case_dir_test,unit_qhy_rate_r1_4x4,qhy,--jobs 1 --rate --antennas 4 --reuse 1,+valid=100 +ready=100 +delay=0 +min_rate=125)

# Q^H KILLS AND LANDING TIMES
# Most jobs are killed while their requests are in flight, against a slow
# channel store (kill_flight) or just as the store answers (kill_landing).
# The sweeps step the response gap from 0 to 12 cycles at reuse 1, so that
# responses land on every row of a group.
$(call case_dir_test,unit_qhy_kill_flight,qhy,--jobs 12 --kill-share 0.7,+delay=30 +kill_on_request=1)
$(call case_dir_test,unit_qhy_kill_landing,qhy,--jobs 12 --kill-share 0.7,+delay=8 +kill_on_request=2 +cover=1)
$(call case_dir_test,unit_qhy_sweep_8x8,qhy,--jobs 1 --rate --antennas 8 --reuse 1,+valid=100 +ready=100 +sweep=12 +cover=2)
$(call case_dir_test,unit_qhy_sweep_2x2,qhy,--jobs 1 --rate --antennas 2 --reuse 1,+valid=100 +ready=100 +sweep=12)

# ENGINE BRING-UP
# $(1) rule, $(2) case options, $(3) plusargs
eng_bringup_test = $(call sim_test_rule,$(1),jsd_eng_bringup_tb,, \
	$$(call dv_unit_sources,pen|llr|eng) dv/unit/eng_bringup/jsd_eng_bringup_tb.sv,+VECTORS=$$(TEST_DIR)/vectors.txt $(3), \
	$$(PYTHON) -B dv/unit/eng_bringup/eng_cases.py $$(TEST_DIR)/vectors.txt --seed $$(SEED) $(2))

$(foreach m,small mid edge model,$(call eng_bringup_test,eng_bringup_$(m),--mode $(m) --count 300,))
$(call eng_bringup_test,eng_bringup_full,--mode full --count 300,+READY=50 +GAP=40)
$(call eng_bringup_test,eng_bringup_kill,--mode full --count 300,+KILL=15)
$(call eng_bringup_test,eng_bringup_reset,--mode full --count 200,+RESET_AT=3000 +KILL=5)
$(call eng_bringup_test,eng_bringup_rate,--mode full --count 200,+READY=100 +GAP=0)

# SORTED QR AND ENGINE UNIT TESTBENCHES
# $(1) rule, $(2) case options, $(3) plusargs, $(4) more sources
qrd_unit_test = $(call sim_test_rule,$(1),jsd_qrd_tb,,$$(call dv_unit_sources,qrd) dv/unit/qrd/jsd_qrd_tb.sv, \
	+cases=$$(TEST_DIR)/cases.txt +out=$$(TEST_DIR)/outputs.txt $(3), \
	$$(PYTHON) -B dv/unit/qrd/qrd_cases.py $$(TEST_DIR)/cases.txt --seed $$(SEED) $(2), \
	$$(PYTHON) -B dv/unit/qrd/qrd_residual.py $$(TEST_DIR)/cases.txt $$(TEST_DIR)/outputs.txt)
eng_unit_test = $(call sim_test_rule,$(1),jsd_eng_tb,,$$(call dv_unit_sources,pen|llr|eng) $(4) dv/unit/eng/jsd_eng_tb.sv, \
	+cases=$$(TEST_DIR)/cases.txt $(3),$$(PYTHON) -B dv/unit/eng/eng_cases.py $$(TEST_DIR)/cases.txt --seed $$(SEED) $(2))

$(call qrd_unit_test,unit_qrd,--mode mix,)
$(call qrd_unit_test,unit_qrd_rate4x4,--mode rate4 --count 200,+gap=0 +stall=0 +rate=8)
$(call qrd_unit_test,unit_qrd_rate8x8,--mode rate8 --count 120,+gap=0 +stall=0 +rate=32)
$(call qrd_unit_test,unit_qrd_reset,--mode mix,+reset_at=97)

# Every other vector of these sets has the look-ahead on, so that vectors
# with and without it share the engine.
$(call eng_unit_test,unit_eng,--set small --jitter --lookahead alternate,)
$(call eng_unit_test,unit_eng_wide,--set wide --lookahead alternate,)
$(call eng_unit_test,unit_eng_edge,--set edge --jitter --lookahead alternate,)
$(call eng_unit_test,unit_eng_junk,--set small --lookahead alternate,+junk=1 +ready=50 +gap=50)
$(call eng_unit_test,unit_eng_stream,--set small --lookahead alternate,+ready=100 +gap=0 +grant=100 +foreign=0)
$(call eng_unit_test,unit_eng_reset,--set small --lookahead alternate,+reset_at=40)
$(call eng_unit_test,unit_eng_kill,--set small --lookahead alternate,+kill=20 +reset_at=60)
$(call eng_unit_test,unit_eng_reset_idle,--set edge --lookahead alternate,+reset_idle=1)

# Hazards of the engine's stage split, each on vectors whose model trace
# shows the event
$(foreach s,radius backtrack single ties review limit,$(call eng_unit_test,unit_eng_$(s),--set $(s) --jitter,))
# Every other vector of the kills in mid-visit has the look-ahead on, so that
# a kill also meets a probe in flight.
$(call eng_unit_test,unit_eng_kill_mid,--set backtrack --lookahead alternate,+kill_mid=70)
$(call eng_unit_test,unit_eng_masks,--set masks,+serial=1)

# Four results queued at the result buffer: from the first load beat to the
# first result beat, 8 cycles to the root turn, 4 for the end turn, 3 to the
# bus and 3 (n + 2) for the results ahead, with n = 6 beats.
$(call eng_unit_test,unit_eng_drain,--set drain,+ready=100 +gap=0 +grant=100 +foreign=0 +overhead_limit=39)

# Look-ahead: random vectors with the probe on, and the fixed vectors of the
# three look-ahead review cases. The l1 and l3 runs also compare every probe
# and the visits of every vector with the model's trace at u_pen's ports.
$(call eng_unit_test,unit_eng_lookahead,--set lookahead --jitter,)
$(call eng_unit_test,unit_eng_l1,--set l1 --probes,+probes=1)
$(call eng_unit_test,unit_eng_l2,--set l2,)
$(call eng_unit_test,unit_eng_l3,--set l3 --probes,+probes=1)

# STREAM DATA MOVER
$(call unit_test,unit_sif,sif,MODE=0)
$(call unit_test,unit_sif_backpressure,sif,MODE=0 READY_PERCENT=30 VALID_PERCENT=40 SLOTS=2)
$(call unit_test,unit_sif_malformed,sif,MODE=1)
$(call unit_test,unit_sif_abort,sif,MODE=2)
$(call unit_test,unit_sif_rate,sif,MODE=3)
$(call unit_test,unit_sif_reset,sif,MODE=4)
# Kills with the output held: the first beat waits and the next one, or the
# tlast beat, is staged behind it, and kills between packets
$(call unit_test,unit_sif_staged_kill,sif,MODE=5 READY_PERCENT=100 VALID_PERCENT=100)

# CHECKERS OF THE FORMAL PROPERTIES IN SIMULATION
DV_FORMAL_ENG_FLOW_BIND := dv/formal/jsd_eng_flow.sv dv/formal/jsd_eng_flow_bind.sv
# The engine unit test checks progress at the bound proved for small vectors,
# 4 x budget + 32, and the other tests at the dispatcher's allowance.
DV_FORMAL_ENG_BIND := dv/formal/jsd_pen_check.sv dv/formal/jsd_llr_check.sv \
	dv/formal/jsd_eng_check.sv dv/formal/jsd_pen_bind.sv dv/formal/jsd_llr_bind.sv \
	dv/formal/jsd_eng_bind.sv -DJSD_ENG_FLOW_SLACK=32 $(DV_FORMAL_ENG_FLOW_BIND)
DV_FORMAL_ROB_BIND := dv/formal/jsd_rob_check.sv dv/formal/jsd_rob_rows.sv dv/formal/jsd_rob_bind.sv
DV_FORMAL_DISP_BIND := dv/formal/jsd_disp_check.sv dv/formal/jsd_disp_bind.sv
DV_FORMAL_HBUF_BIND := dv/formal/jsd_hbuf_check.sv dv/formal/jsd_hbuf_bind.sv
DV_FORMAL_CSR_BIND := dv/formal/jsd_csr_check.sv dv/formal/jsd_csr_ring_inv.sv dv/formal/jsd_csr_bind.sv

$(call eng_unit_test,sva_eng,--set small --jitter,,$$(DV_FORMAL_ENG_BIND))
# The same checkers on model vectors of which every other one searches with
# the look-ahead
$(call sim_test_rule,sva_eng_lookahead,jsd_eng_tb,,$$(call dv_unit_sources,pen|llr|eng) $$(DV_FORMAL_ENG_BIND) \
	dv/unit/eng/jsd_eng_tb.sv,+cases=$$(TEST_DIR)/cases.txt, \
	$$(PYTHON) -B dv/model/dump_eng.py $$(TEST_DIR)/cases.txt --seed $$(SEED) --lookahead alternate)
$(call case_dir_test,sva_rob,rob,--jobs 14,+full=1,$$(DV_FORMAL_ROB_BIND))
$(call unit_test,sva_disp,disp,SCENARIO=0 CONTEXTS_USED=2,$$(DV_FORMAL_DISP_BIND))
$(call unit_test,sva_hbuf,hbuf,KILL_PERCENT=50,$$(DV_FORMAL_HBUF_BIND))
$(call unit_test,sva_hbuf_qh_held,hbuf,SCENARIO=1,$$(DV_FORMAL_HBUF_BIND))
$(call unit_test,sva_csr,csr,,$$(DV_FORMAL_CSR_BIND))

# TOP-LEVEL TESTBENCHES
# Both tops include jsd_tb_seq.svh from the testbench folder. The engine
# progress invariants run in every top-level test, and the port log
# (+port_log=FILE) writes a cycle log of the port handshakes, for comparing
# the traffic of two simulators.
DV_TB := dv/tb
DV_TB_COMMON := $(addprefix $(DV_TB)/jsd_tb_,pkg.sv apb.sv axi_mem.sv axi_check.sv kill_check.sv trace.sv) \
	$(DV_FORMAL_ENG_FLOW_BIND) $(addprefix $(DV_TB)/jsd_tb_,perf_pkg.sv eng_mon.sv eng_bind.sv \
	perf_window.sv cover.sv port_log.sv) -I$(DV_TB)
DV_STREAM_TB_COMMON := $(addprefix $(DV_TB)/jsd_tb_,pkg.sv apb.sv kill_check.sv trace.sv axis_source.sv axis_sink.sv) \
	$(DV_FORMAL_ENG_FLOW_BIND) -I$(DV_TB)
DV_TOP_SOURCES = -f rtl/jsd_mm.f -f rtl/macros/jsd_macros_sim.f $(DV_TB_COMMON) $(DV_TB)/jsd_tb_top.sv
DV_STREAM_SOURCES = -f rtl/jsd_stream.f -f rtl/macros/jsd_macros_sim.f $(DV_STREAM_TB_COMMON) \
	$(DV_TB)/jsd_tb_stream_top.sv
DV_GEN = $(PYTHON) -B dv/gen/gen_test.py
DV_CASES := dv/tests/cases
DV_STREAM_CASES := $(DV_CASES)/stream

# Testbench components on their own
$(call sim_test_rule,tb_apb,jsd_tb_apb_test,,$(addprefix $(DV_TB)/jsd_tb_,pkg.sv apb.sv apb_model.sv apb_test.sv))
$(call sim_test_rule,tb_axi,jsd_tb_axi_test,,$(addprefix $(DV_TB)/jsd_tb_,pkg.sv axi_mem.sv axi_check.sv axi_test.sv))
$(call sim_test_rule,tb_axi_faults,jsd_tb_axi_fault_test,,$(addprefix $(DV_TB)/jsd_tb_,pkg.sv axi_check.sv axi_fault_test.sv))
$(call sim_test_rule,tb_trace,jsd_tb_trace_test,,$(addprefix $(DV_TB)/jsd_tb_,pkg.sv trace.sv trace_test.sv))
$(call sim_test_rule,tb_axis,jsd_tb_axis_test,,$(addprefix $(DV_TB)/jsd_tb_,pkg.sv axis_source.sv axis_sink.sv axis_test.sv))

# $(1) rule, $(2) scenario, $(3) generator options, $(4) parameters, $(5) more
# sources (top_test only). The list's seed replaces the scenario's own.
top_test = $(call sim_test_rule,$(1),jsd_tb_top,$(4) TEST_FILE=\"$$(TEST_DIR)/test.tst\",$$(DV_TOP_SOURCES) $(5),, \
	$$(DV_GEN) $(2) --seed $$(SEED) $(3) -o $$(TEST_DIR)/test.tst)
stream_test = $(call sim_test_rule,$(1),jsd_tb_stream_top,$(4) TEST_FILE=\"$$(TEST_DIR)/test.tst\",$$(DV_STREAM_SOURCES),, \
	$$(DV_GEN) $(2) --build stream --seed $$(SEED) $(3) -o $$(TEST_DIR)/test.tst)

# TOP LEVEL OF THE MM BUILD
DV_TOP_CASES := $(filter-out bad_desc,$(basename $(notdir $(wildcard $(DV_CASES)/*.scn))))
$(foreach c,$(DV_TOP_CASES),$(call top_test,top_$(c),$(DV_CASES)/$(c).scn))

DV_BAD_RULES := nt_zero nt_high nr_low nr_high qam_zero qam_high qam_unused budget_low \
	budget_high clip_zero nsc_zero reuse_zero reserved0 reserved0_mid reserved0_high reserved2 \
	reserved7 h_align y_align o_align h_end y_end o_end
$(foreach r,$(DV_BAD_RULES),$(call top_test,top_bad_$(r),$(DV_CASES)/bad_desc.scn,--set rule=$(r)))

# The many-jobs case again, with a probe bound into the mover that prints the
# job rate and fails if a launched job never retires.
$(call top_test,top_many_jobs_1x1_rate,$(DV_CASES)/many_jobs_1x1.scn,,,dv/unit/dma/jsd_dma_job_probe.sv)

# One engine instead of twelve, on the back-to-back scenario, and on jobs
# alternating the look-ahead, so that plain and look-ahead contexts share one
# pipeline
$(call top_test,top_one_engine,$(DV_CASES)/back_to_back.scn,,ENGINES=1)
$(call top_test,top_lookahead_one_engine,$(DV_CASES)/lookahead_alternate.scn,,ENGINES=1)

# TOP LEVEL OF THE STREAM BUILD
# The mm scenarios that apply to the stream build, then its own
DV_STREAM_SHARED := smoke_2x2_hard smoke_2x2_llr nt1_qam4 nt1_qam16_nr4 nt2_qam16_b32_r4 \
	nt2_nr4_mixed_bnt nt2_unbounded sigma_per_sc back_to_back abort_mid reset_mid singular \
	corner_4096 bound_small_budget workload_4x4_16 workload_3x3_64 csr_basic ring_wrap \
	many_jobs_1x1 abort_full reset_full sweep_nt random_mix first_reset_short reset_ring_access \
	lookahead_4x4_16 lookahead_3x3_64 lookahead_alternate lookahead_mixed_nt8 lookahead_budget_nt \
	lookahead_corner_4096 lookahead_abort lookahead_random lookahead_reset
$(foreach c,$(DV_STREAM_SHARED),$(call stream_test,stream_$(c),$(DV_CASES)/$(c).scn))
DV_STREAM_OWN_RULES := malformed kill_slot_one_engine kill_held_random
$(foreach c,$(filter-out $(DV_STREAM_OWN_RULES),$(basename $(notdir $(wildcard $(DV_STREAM_CASES)/*.scn)))), \
	$(call stream_test,stream_$(c),$(DV_STREAM_CASES)/$(c).scn))
DV_MALFORM_KINDS := kind sc early late missing extra
$(foreach k,$(DV_MALFORM_KINDS),$(call stream_test,stream_malformed_$(k),$(DV_STREAM_CASES)/malformed.scn,--set kind=$(k)))

# KILLS WITH OUTPUT STAGED
# The rules of these scenarios that run with one engine, and random jobs
# aborted with the output held at both engine counts. The rules at twelve
# engines of kill_slot and kill_staged_beat come from the folders above.
$(call stream_test,stream_kill_slot_one_engine,$(DV_STREAM_CASES)/kill_slot_one_engine.scn,,ENGINES=1)
$(call stream_test,stream_kill_staged_beat_one_engine,$(DV_STREAM_CASES)/kill_staged_beat.scn,,ENGINES=1)
$(call top_test,top_kill_held_random_one_engine,$(DV_CASES)/kill_held_random.scn,,ENGINES=1)
$(call stream_test,stream_kill_held_random,$(DV_STREAM_CASES)/kill_held_random.scn)
$(call stream_test,stream_kill_held_random_one_engine,$(DV_STREAM_CASES)/kill_held_random.scn,,ENGINES=1)

# LLR ACCURACY THROUGH THE TOP LEVEL
# The testbench dumps every write beat, and the sweep script compares the
# written LLRs with its floating-point reference. The check runs even when the
# simulation fails, so that the figure is always printed.
# $(1) rule, $(2) sweep size
llr_sweep_test = $(call sim_test_rule,$(1),jsd_tb_top,TEST_FILE=\"$$(TEST_DIR)/test.tst\",$$(DV_TOP_SOURCES), \
	+dump=$$(abspath $$(TEST_DIR))/writes.txt; status=$$$$?; $$(PYTHON) -B dv/gen/llr_sweep.py check $$(TEST_DIR) && exit $$$$status, \
	$$(PYTHON) -B dv/gen/llr_sweep.py prepare $$(TEST_DIR) --seed $$(SEED) $(2) && rm -f $$(TEST_DIR)/writes.txt)

$(call llr_sweep_test,top_llr_accuracy,--channels 1 --vectors 4)
$(call llr_sweep_test,top_llr_accuracy_large,--channels 4 --vectors 4)

# 0 to 12 dB in 2 dB steps. The list runs one part, and the full run takes
# LLR_FULL_PARTS parts of its own seeds side by side and merges their figures.
LLR_SNRS := 0,2,4,6,8,10,12
LLR_FULL_CHANNELS ?= 5
LLR_FULL_PARTS ?= 8
LLR_FULL_SEED ?= 300
LLR_FULL_DIR ?= $(BUILD_DIR)/$(VARIANT)/llr_accuracy_full
$(call llr_sweep_test,top_llr_accuracy_2db,--channels 1 --vectors 4 --snrs $(LLR_SNRS))
$(call llr_sweep_test,top_llr_accuracy_part,--channels $(LLR_FULL_CHANNELS) --vectors 4 --snrs $(LLR_SNRS))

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

# START FROM ANY STATE
# Top-level tests of both builds with every register of the block started
# from a state drawn from the list's seed (random_) or from all ones (ones_),
# in place of unknowns. In Verilator the start applies to every variable.
DV_START_RULES := top_smoke_2x2_hard top_smoke_2x2_llr top_nt2_qam16_b32_r4 top_reset_mid \
	top_abort_mid stream_smoke_2x2_hard stream_smoke_2x2_llr stream_reset_mid \
	top_first_reset_short stream_first_reset_short

.PHONY: test-random-start $(addprefix random_,$(DV_START_RULES)) $(addprefix ones_,$(DV_START_RULES))
$(foreach r,$(DV_START_RULES),$(eval random_$(r) ones_$(r): START_MODULE := jsd_top) \
	$(eval random_$(r): START_VALUE := random)$(eval ones_$(r): START_VALUE := 1)$(eval random_$(r) ones_$(r): $(r)))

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

# COVERAGE BUILDS
# Coverage runs the top level with fewer engines than the shipped build, so
# that its build fits a CI run. The makes of the single tests get these from
# the environment.
COV_ENGINES ?= 2
COV_BUILD_JOBS ?= 2
COV_TOP_BUILD_JOBS ?= 4
COV_BUILD_DIR ?= $(abspath $(BUILD_DIR))/coverage/builds

# The coverage report must fail on data that it cannot read in full. This
# damages copies of one unit test's data, and of the merge, in several ways.
.PHONY: cov_selftest
cov_selftest:
	$(PYTHON) -B dv/cov/test_coverage.py --work $(TEST_DIR) --merge "$(COVERAGE_MERGE)"

# MUTANTS
# Every survivor fails this rule. The Makefile's mutants target runs the
# same script with --ci, which accepts the survivors that the table records.
# Mutant equivalence runs outside CI. The engines of its miters stop after a
# time limit of their own, which the model build before them does not count
# against.
.PHONY: dv_mutants mutants_equiv mutant_build mutants_selftest
dv_mutants:
	$(PYTHON) -B dv/mutants/run.py --jobs $(JOBS) --build-dir $(BUILD_DIR)

# Build check of a mutated copy: jsd_top of VARIANT read by slang and
# elaborated in the simulator of SIM. The runner calls it for every build
# whose file list holds the mutated file.
mutant_build:
	@$(SLANG) -q --top jsd_top -f rtl/lint/slang.f -f rtl/jsd_$(VARIANT).f -f $(MACRO_MODELS)
	@$(call sim_elab,jsd_top,,-f rtl/jsd_$(VARIANT).f -f $(MACRO_MODELS))

# The runner's build check on a syntax fault in a file of one build only,
# which must come out as a mutant that does not build
mutants_selftest:
	@$(PYTHON) -B dv/mutants/selftest.py --build-dir $(BUILD_DIR)

mutants_equiv:
	$(PYTHON) -B dv/mutants/equiv/run_equiv.py --jobs $(JOBS) --build-dir $(BUILD_DIR) $(if $(IDS),--ids $(IDS))

# FORMAL PROPERTIES
# The Makefile's formal target runs dv_formal. Each job runs from dv/formal,
# where its file list is relative, and sby exits non-zero on a failed,
# undecided or timed-out proof. A job prints its result, its depth (as set
# in its sby file, or full proof when unbounded) and its wall time. The rule
# formal_FILE_TASK runs task TASK of dv/formal/jsd_FILE.sby.
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS := pen:qam4 pen:bmc20_qam16 pen:bmc12_mixed llr:bmc12 rob:bmc16 rob:rows_induction disp:bmc18 \
	disp:bmc18_two hbuf:bmc15 csr:bmc28 csr:order_induction eng:flow_k12
# Jobs run only by name: proofs that do not fit the time of CI, and the
# reach check of the slot proof. The formal notes give their state
# (Jungfrau-SD formal proofs, section Results).
FORMAL_OPEN := pen:bmc20_mixed pen:bmc24_qam4 pen:qam16 pen:mixed llr:qam4 llr:qam16 llr:mixed csr:order csr:status csr:status_given_order \
	hbuf:reach
FORMAL_RULES := $(addprefix formal_,$(subst :,_,$(FORMAL_JOBS) $(FORMAL_OPEN)))

formal_file = $(firstword $(subst _, ,$*))
formal_task = $(patsubst $(formal_file)_%,%,$*)
formal_log = $(abspath $(FORMAL_DIR))/$*.log

# Depth of the task in its sby file, whose lines may also be given under a
# tag of the task. A task in prove mode is a full proof, and its depth is
# then the length of its induction.
formal_depth = $(shell awk -v task="$(formal_task)" '/^\[/ { section = $$0 } \
	(section == "[tasks]" && $$1 == task) { for (i = 1; i <= NF; i++) label[$$i ":"] = 1 } \
	(section == "[options]" && (($$1 in label) || NF == 2)) { key = NF == 2 ? $$1 : $$2; \
	value = NF == 2 ? $$2 : $$3; if (key == "depth") depth = value; if (key == "mode") mode = value } \
	(section == "[engines]" && (($$1 in label) || $$1 !~ /:$$/)) { engine = engine " " $$0 } \
	END { if (mode == "prove") print (depth == "" || engine !~ /smtbmc/ ? "full proof" : \
	"full proof, induction length " depth); else print "depth " depth }' dv/formal/jsd_$(formal_file).sby)

.PHONY: dv_formal $(FORMAL_RULES)
dv_formal: $(addprefix formal_,$(subst :,_,$(FORMAL_JOBS)))
	@echo "formal: every proof passed"

$(FORMAL_RULES): formal_%:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	cd dv/formal && sby -f -d $(abspath $(FORMAL_DIR))/$* jsd_$(formal_file).sby $(formal_task) > $(formal_log) 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $(formal_log) | tail -n 1); \
	figures="$(formal_depth), $$seconds s"; \
	if [ $$status -eq 0 ] && [ "$$result" = PASS ]; then \
	  echo "formal $(formal_file):$(formal_task): PASS, $$figures"; \
	else \
	  tail -n 20 $(formal_log); echo "formal $(formal_file):$(formal_task): $${result:-ERROR}, $$figures"; exit 1; \
	fi

# LOOK-AHEAD FIGURES OF THE MODEL
# Outside CI: 14,000 vectors, each searched unbounded with the look-ahead
# off and on, took 34 min with JOBS=4 on the shared machine.
LOOKAHEAD_DIR ?= $(BUILD_DIR)/lookahead
LOOKAHEAD_VECTORS ?= 1000
.PHONY: lookahead-figures
lookahead-figures:
	@mkdir -p $(LOOKAHEAD_DIR)
	$(PYTHON) -B dv/model/lookahead_figures.py --seed $(SEED) --vectors $(LOOKAHEAD_VECTORS) \
	  --jobs $(JOBS) --out $(LOOKAHEAD_DIR)/lookahead_figures.txt
