// Reorder buffer ordering and row properties in simulation.
bind jsd_rob jsd_rob_check #(.ENGINES(ENGINES)) u_rob_check (.*);

bind jsd_rob jsd_rob_rows u_rob_rows (
  .*,
  .prep_stage_valid ({u_prep.s3_valid_r, u_prep.s2_valid_r, u_prep.s1_valid_r}),
  .prep_stage_tag   ({u_prep.s3_tag_r, u_prep.s2_tag_r, u_prep.s1_tag_r}),
  .scale_valid  ({u_scale.s6_valid_r, u_scale.s5_valid_r, u_scale.s4_valid_r, u_scale.s3_valid_r,
                  u_scale.s2_valid_r}),
  .scale_tag    ({u_scale.s6_tag_r, u_scale.s5_tag_r, u_scale.s4_tag_r, u_scale.s3_res_r.tag,
                  u_scale.s2_res_r.tag}),
  .scale_beat   ({u_scale.s6_beat_r, u_scale.s5_beat_r, u_scale.s4_beat_r, u_scale.s3_res_r.beat,
                  u_scale.s2_res_r.beat}),
  .scale_hard   ({u_scale.s6_hard_r, u_scale.s5_hard_r, u_scale.s4_hard_r, u_scale.s3_meta_r.out_hard}),
  .scale_nt     (u_scale.s3_meta_r.nt),
  .read_ptr_r   (u_out.read_ptr_r),
  .reading_r    (u_out.reading_r),
  .slot_tag     ({u_out.slot_info_r[3].tag, u_out.slot_info_r[2].tag,
                  u_out.slot_info_r[1].tag, u_out.slot_info_r[0].tag}),
  .slot_head_r  (u_out.slot_head_r),
  .slot_ready_r (u_out.slot_ready_r),
  .read_slot_r  (u_out.read_slot_r),
  .return_valid_r (u_out.return_valid_r),
  .return_slot_r  (u_out.return_slot_r),
  .slot_tail_r  (u_out.slot_tail_r),
  .slot_count_r (u_out.slot_count_r),
  .out_valid_r  (u_out.out_valid_r),
  .out_frees_r  (u_out.out_frees_r),
  .out_tag_r    (u_out.out_tag_r)
);
