// Engine progress invariants in simulation, at the dispatcher's allowance.
bind jsd_eng jsd_eng_flow #(
  .ENGINE_ID (ENGINE_ID),
  .SLACK     (41)
) u_eng_flow (
  .*,
  .res_beat_r      (u_res.beat_r),
  .res_last_beat_r (u_res.last_beat_r),
  .res_tag_r       (u_res.tag_r)
);
