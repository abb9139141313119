+define+JSD_STREAM
rtl/pkg/jsd_pkg.sv
rtl/common/jsd_fifo.sv
rtl/common/jsd_skid.sv
rtl/common/jsd_rr_arb.sv
rtl/common/jsd_ram_1p_macro.sv
rtl/common/jsd_ram_1p.sv
rtl/common/jsd_ram_2p_macro.sv
rtl/common/jsd_ram_2p.sv
rtl/core/jsd_csr_ring.sv
rtl/core/jsd_csr.sv
rtl/core/jsd_sif_pkg.sv
rtl/core/jsd_sif_alloc.sv
rtl/core/jsd_sif_in.sv
rtl/core/jsd_sif_out.sv
rtl/core/jsd_sif.sv
rtl/core/jsd_hbuf_stage.sv
rtl/core/jsd_hbuf.sv
rtl/core/jsd_qrd_pkg.sv
rtl/core/jsd_qrd_recip_table.sv
rtl/core/jsd_qrd_recip.sv
rtl/core/jsd_qrd_delay.sv
rtl/core/jsd_qrd_layer.sv
rtl/core/jsd_qrd_buf.sv
rtl/core/jsd_qrd_step.sv
rtl/core/jsd_qrd_load.sv
rtl/core/jsd_qrd.sv
rtl/core/jsd_qhy_mac.sv
rtl/core/jsd_qhy_clip.sv
rtl/core/jsd_qhy.sv
rtl/core/jsd_disp_adm.sv
rtl/core/jsd_disp_intake.sv
rtl/core/jsd_disp.sv
rtl/core/jsd_pen.sv
rtl/core/jsd_llr.sv
rtl/core/jsd_eng_load.sv
rtl/core/jsd_eng_calc.sv
rtl/core/jsd_eng_slice.sv
rtl/core/jsd_eng_res.sv
rtl/core/jsd_eng_out.sv
rtl/core/jsd_eng_turn.sv
rtl/core/jsd_eng.sv
rtl/core/jsd_rob_pkg.sv
rtl/core/jsd_rob_prep.sv
rtl/core/jsd_rob_scale.sv
rtl/core/jsd_rob_out.sv
rtl/core/jsd_rob.sv
rtl/core/jsd_top.sv
