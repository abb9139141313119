[tasks]
flow_k12 induction

[options]
timeout 1800
induction: mode prove
induction: depth 12

[engines]
smtbmc bitwuzla

[script]
# The RAM wrappers declare a default clocking block for their assertions,
# which the frontend accepts only with --ignore-timing. SYNTHESIS is left
# undefined, as in simulation. The datapath units, the enumerator, the soft
# output and both RAMs are read as black boxes whose outputs are free in
# every cycle.
read_slang --ignore-assertions --ignore-timing --no-synthesis-define --blackboxed-module jsd_eng_calc --blackboxed-module jsd_eng_slice --blackboxed-module jsd_pen --blackboxed-module jsd_llr --blackboxed-module jsd_ram_2p jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_pen.sv jsd_llr.sv jsd_eng_calc.sv jsd_eng_slice.sv jsd_eng_res.sv jsd_eng_load.sv jsd_eng_turn.sv jsd_eng_out.sv jsd_eng.sv --top jsd_eng
# The invariants read the engine's context, queue and capture state.
expose jsd_eng/state_r jsd_eng/visits_r jsd_eng/issue_ctx_r jsd_eng/hdr_r jsd_eng/code_r jsd_eng/s1_root jsd_eng/s1_visit jsd_eng/s1_end jsd_eng/load_hit jsd_eng/load_ctx jsd_eng/load_first jsd_eng/load_last jsd_eng/cap_take jsd_eng/cap_pick
read_slang jsd_pkg.sv jsd_eng_flow.sv jsd_eng_formal.sv --top jsd_eng_formal -G BUDGET_MAX=16
hierarchy -top jsd_eng_formal
proc
cutpoint -blackbox
flatten
# The result queue and the result buffer are read inside their modules, so
# they are joined to the harness after flattening and before any pass
# removes the undriven harness wires.
connect -set queue u_eng.u_out.queue_r
connect -set queue_count u_eng.u_out.queue_count_r
connect -set cap_valid u_eng.u_out.cap_valid_r
connect -set cap_killed u_eng.u_out.cap_killed_r
connect -set cap_tag u_eng.u_out.cap_tag_r
connect -set res_empty u_eng.u_out.res_empty
connect -set res_beat u_eng.u_out.u_res.beat_r
connect -set res_last_beat u_eng.u_out.u_res.last_beat_r
connect -set res_tag u_eng.u_out.u_res.tag_r
prep -top jsd_eng_formal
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
../../rtl/core/jsd_pen.sv
../../rtl/core/jsd_llr.sv
../../rtl/core/jsd_eng_calc.sv
../../rtl/core/jsd_eng_slice.sv
../../rtl/core/jsd_eng_res.sv
../../rtl/core/jsd_eng_load.sv
../../rtl/core/jsd_eng_turn.sv
../../rtl/core/jsd_eng_out.sv
../../rtl/core/jsd_eng.sv
jsd_eng_flow.sv
jsd_eng_formal.sv
