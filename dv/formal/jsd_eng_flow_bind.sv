// Engine progress invariants in simulation, at the dispatcher's allowance.
// The engine unit tests give the bound proved for small vectors instead, by
// defining JSD_ENG_FLOW_SLACK to 32.
`ifndef JSD_ENG_FLOW_SLACK
`define JSD_ENG_FLOW_SLACK 41
`endif

bind jsd_eng jsd_eng_flow #(
  .ENGINE_ID (ENGINE_ID),
  .SLACK     (`JSD_ENG_FLOW_SLACK)
) u_eng_flow (
  .*,
  .load_hit_r      (load_hit),
  .load_ctx_r      (load_ctx),
  .load_first_r    (load_first),
  .load_last_r     (load_last),
  .queue_r         (u_out.queue_r),
  .queue_count_r   (u_out.queue_count_r),
  .cap_valid_r     (u_out.cap_valid_r),
  .cap_killed_r    (u_out.cap_killed_r),
  .cap_tag_r       (u_out.cap_tag_r),
  .res_empty       (u_out.res_empty),
  .res_beat_r      (u_out.u_res.beat_r),
  .res_last_beat_r (u_out.u_res.last_beat_r),
  .res_tag_r       (u_out.u_res.tag_r)
);
