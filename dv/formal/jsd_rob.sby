[tasks]
bmc16
rows_induction

[options]
timeout 3600
bmc16: mode bmc
bmc16: depth 16
rows_induction: mode prove
rows_induction: depth 4

[engines]
bmc16: abc bmc3
rows_induction: smtbmc bitwuzla

[script]
# The RAM wrappers declare a default clocking block for their assertions,
# which the frontend accepts only with --ignore-timing. SYNTHESIS is left
# undefined, as in simulation.
bmc16: read_slang --ignore-assertions --ignore-timing --no-synthesis-define jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_rob_pkg.sv jsd_rob_prep.sv jsd_rob_scale.sv jsd_rob_out.sv jsd_rob.sv --top jsd_rob -G ENGINES=2
bmc16: read_slang jsd_pkg.sv jsd_rob_check.sv jsd_rob_formal.sv --top jsd_rob_formal
bmc16: prep -top jsd_rob_formal
bmc16: flatten
# The row proof reads the three RAMs as black boxes whose read data is free,
# and joins the checker to the signals of the unit after flattening.
rows_induction: read_slang --ignore-assertions --ignore-timing --no-synthesis-define --blackboxed-module jsd_ram_2p jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_rob_pkg.sv jsd_rob_prep.sv jsd_rob_scale.sv jsd_rob_out.sv jsd_rob.sv --top jsd_rob -G ENGINES=2
rows_induction: read_slang -D JSD_ROB_ROWS -D JSD_ROB_RAM_FACT=assume jsd_pkg.sv jsd_rob_pkg.sv jsd_rob_rows.sv jsd_rob_formal.sv --top jsd_rob_formal
rows_induction: hierarchy -top jsd_rob_formal
rows_induction: proc
rows_induction: cutpoint -blackbox
rows_induction: flatten
rows_induction: memory_map
rows_induction: connect -set alloc_fire_rob u_rob.alloc_fire
rows_induction: connect -set tail u_rob.tail_r
rows_induction: connect -set head u_rob.head_r
rows_induction: connect -set count u_rob.count_r
rows_induction: connect -set prep_valid u_rob.prep_valid
rows_induction: connect -set prep_s1_valid u_rob.u_prep.s1_valid_r
rows_induction: connect -set prep_s2_valid u_rob.u_prep.s2_valid_r
rows_induction: connect -set prep_s3_valid u_rob.u_prep.s3_valid_r
rows_induction: connect -set prep_s1_tag u_rob.u_prep.s1_tag_r
rows_induction: connect -set prep_s2_tag u_rob.u_prep.s2_tag_r
rows_induction: connect -set prep_s3_tag u_rob.u_prep.s3_tag_r
rows_induction: connect -set prep_tag u_rob.prep_tag
rows_induction: connect -set prep_scale u_rob.prep_scale
rows_induction: connect -set prep_out u_rob.prep_out
rows_induction: connect -set scale_rd_en u_rob.scale_meta_rd_en
rows_induction: connect -set scale_rd_tag u_rob.scale_meta_rd_tag
rows_induction: connect -set scale_meta u_rob.scale_meta
rows_induction: connect -set wr_valid u_rob.wr_valid
rows_induction: connect -set wr_addr u_rob.wr_addr
rows_induction: connect -set s2_valid u_rob.u_scale.s2_valid_r
rows_induction: connect -set s3_valid u_rob.u_scale.s3_valid_r
rows_induction: connect -set s4_valid u_rob.u_scale.s4_valid_r
rows_induction: connect -set s5_valid u_rob.u_scale.s5_valid_r
rows_induction: connect -set s6_valid u_rob.u_scale.s6_valid_r
rows_induction: connect -set s2_res u_rob.u_scale.s2_res_r
rows_induction: connect -set s3_res u_rob.u_scale.s3_res_r
rows_induction: connect -set s3_meta u_rob.u_scale.s3_meta_r
rows_induction: connect -set s4_tag u_rob.u_scale.s4_tag_r
rows_induction: connect -set s5_tag u_rob.u_scale.s5_tag_r
rows_induction: connect -set s6_tag u_rob.u_scale.s6_tag_r
rows_induction: connect -set s4_hard u_rob.u_scale.s4_hard_r
rows_induction: connect -set s4_beat u_rob.u_scale.s4_beat_r
rows_induction: connect -set s5_beat u_rob.u_scale.s5_beat_r
rows_induction: connect -set s6_beat u_rob.u_scale.s6_beat_r
rows_induction: connect -set s5_hard u_rob.u_scale.s5_hard_r
rows_induction: connect -set s6_hard u_rob.u_scale.s6_hard_r
rows_induction: connect -set done_valid u_rob.done_valid
rows_induction: connect -set done_tag u_rob.done_tag
rows_induction: connect -set out_rd_en u_rob.out_meta_rd_en
rows_induction: connect -set out_rd_tag u_rob.out_meta_rd_tag
rows_induction: connect -set out_meta u_rob.out_meta
rows_induction: connect -set free_valid u_rob.free_valid
rows_induction: connect -set free_tag u_rob.free_tag
rows_induction: connect -set read_ptr u_rob.u_out.read_ptr_r
rows_induction: connect -set reading u_rob.u_out.reading_r
rows_induction: connect -set slot_info_0 u_rob.u_out.slot_info_r[0]
rows_induction: connect -set slot_info_1 u_rob.u_out.slot_info_r[1]
rows_induction: connect -set slot_info_2 u_rob.u_out.slot_info_r[2]
rows_induction: connect -set slot_info_3 u_rob.u_out.slot_info_r[3]
rows_induction: connect -set slot_head u_rob.u_out.slot_head_r
rows_induction: connect -set slot_ready u_rob.u_out.slot_ready_r
rows_induction: connect -set read_slot u_rob.u_out.read_slot_r
rows_induction: connect -set return_valid u_rob.u_out.return_valid_r
rows_induction: connect -set return_slot u_rob.u_out.return_slot_r
rows_induction: connect -set return_first u_rob.u_out.return_first_r
rows_induction: connect -set slot_meta_0 u_rob.u_out.slot_meta_r[0]
rows_induction: connect -set slot_meta_1 u_rob.u_out.slot_meta_r[1]
rows_induction: connect -set slot_meta_2 u_rob.u_out.slot_meta_r[2]
rows_induction: connect -set slot_meta_3 u_rob.u_out.slot_meta_r[3]
rows_induction: connect -set head_meta u_rob.u_out.head_meta_r
rows_induction: connect -set slot_tail u_rob.u_out.slot_tail_r
rows_induction: connect -set slot_count u_rob.u_out.slot_count_r
rows_induction: connect -set out_valid u_rob.u_out.out_valid_r
rows_induction: connect -set out_frees u_rob.u_out.out_frees_r
rows_induction: connect -set out_tag u_rob.u_out.out_tag_r
rows_induction: connect -set entry_valid u_rob.entry_valid_r
rows_induction: connect -set entry_done u_rob.entry_done_r
rows_induction: connect -set entry_dead u_rob.entry_dead_r
rows_induction: connect -set entry_eoj u_rob.entry_eoj_r
rows_induction: connect -set entry_meta u_rob.entry_meta_r
rows_induction: prep -top jsd_rob_formal
opt -full
# Out-of-range selects give x, which the proof takes as any value.
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/jsd_pkg.sv
../../rtl/macros/jsd_regfile_model.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/common/jsd_ram_2p_macro.sv
../../rtl/common/jsd_ram_2p.sv
../../rtl/core/jsd_rob_pkg.sv
../../rtl/core/jsd_rob_prep.sv
../../rtl/core/jsd_rob_scale.sv
../../rtl/core/jsd_rob_out.sv
../../rtl/core/jsd_rob.sv
jsd_rob_check.sv
jsd_rob_rows.sv
jsd_rob_formal.sv
