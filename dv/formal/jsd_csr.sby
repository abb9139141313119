[tasks]
bmc28
order
status
order_induction induction
status_given_order induction

[options]
timeout 3600
bmc28: mode bmc
bmc28: depth 28
order: mode prove
status: mode prove
induction: mode prove
induction: depth 3

[engines]
bmc28: abc bmc3
order: abc pdr
status: abc pdr
order_induction: smtbmc yices
status_given_order: abc pdr

[script]
# The RAM wrappers declare a default clocking block for their assertions,
# which the frontend accepts only with --ignore-timing. SYNTHESIS is left
# undefined, as in simulation.
read_slang --ignore-assertions --ignore-timing --no-synthesis-define -D JSD_MM --blackboxed-module fakeram7_64x256 jsd_pkg.sv jsd_sram_model.sv fakeram7_64x256.sv jsd_ram_1p_macro.sv jsd_ram_1p.sv jsd_csr_ring.sv jsd_csr.sv --top jsd_csr
# The induction tasks state invariants over the ring state of the unit,
# which they bring out as ports.
induction: expose jsd_csr/prod_r jsd_csr/cons_r jsd_csr/u_ring.check_idx_r jsd_csr/u_ring.launch_idx_r jsd_csr/u_ring.state_r jsd_csr/u_ring.launch_valid_r jsd_csr/u_ring.launch_r jsd_csr/addr_r jsd_csr/write_r jsd_csr/whole_r jsd_csr/prod_new_r
~induction: read_slang jsd_pkg.sv jsd_csr_check.sv jsd_csr_formal.sv --top jsd_csr_formal
status_given_order: read_slang -D JSD_CSR_INDUCTION -D JSD_CSR_ORDER_PROVED jsd_pkg.sv jsd_csr_check.sv jsd_csr_formal.sv --top jsd_csr_formal
order_induction: read_slang -D JSD_CSR_INDUCTION jsd_pkg.sv jsd_csr_check.sv jsd_csr_formal.sv --top jsd_csr_formal
prep -top jsd_csr_formal
# Ring order does not depend on the descriptors, so the ring macro is read
# as a black box whose read data is free.
cutpoint -blackbox
# The induction tasks also leave free the descriptor checks, the counters
# and the per-job causes, which no ring property reads.
induction: cutpoint jsd_csr/w:u_ring.desc_r jsd_csr/w:u_ring.quot_r jsd_csr/w:u_ring.rem_r jsd_csr/w:u_ring.h_bytes_r jsd_csr/w:u_ring.y_bytes_r jsd_csr/w:u_ring.out_bytes_r jsd_csr/w:u_ring.out_rec_bytes_r jsd_csr/w:u_ring.y_rec_words_r jsd_csr/w:u_ring.mat_words_r jsd_csr/w:u_ring.bad_r
induction: cutpoint jsd_csr/w:count_r jsd_csr/w:vectors_r jsd_csr/w:count_hi_r jsd_csr/w:irq_status_r jsd_csr/w:irq_enable_r jsd_csr/w:irq_r jsd_csr/w:perf_en_r jsd_csr/w:cause_r jsd_csr/w:desc_bad_r jsd_csr/w:irq_req_r jsd_csr/w:singular_r
order_induction: cutpoint jsd_csr/w:job_flags_r jsd_csr/w:last_stat_r
order: delete jsd_csr_formal/u_check.a_csr_status_done
order_induction: delete jsd_csr_formal/u_check.a_csr_status_done
status: delete jsd_csr_formal/u_check.a_csr_doorbell jsd_csr_formal/u_check.a_csr_indices jsd_csr_formal/u_check.a_csr_launch_rung
status_given_order: delete jsd_csr_formal/u_check.a_csr_doorbell jsd_csr_formal/u_check.a_csr_indices jsd_csr_formal/u_check.a_csr_launch_rung
flatten
opt -full
# Out-of-range selects give x, which the proof takes as any value.
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/jsd_pkg.sv
../../rtl/macros/jsd_sram_model.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/common/jsd_ram_1p_macro.sv
../../rtl/common/jsd_ram_1p.sv
../../rtl/core/jsd_csr_ring.sv
../../rtl/core/jsd_csr.sv
jsd_csr_check.sv
jsd_csr_formal.sv
