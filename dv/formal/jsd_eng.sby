[tasks]
bmc46
cut_bmc46 cut
cut_prove cut

[options]
timeout 14400
bmc46: mode bmc
bmc46: depth 46
cut_bmc46: mode bmc
cut_bmc46: depth 46
cut_prove: mode prove

[engines]
bmc46: abc bmc3
cut_bmc46: abc bmc3
cut_prove: abc pdr

[script]
# The RAM wrappers declare a default clocking block for their assertions,
# which the frontend accepts only with --ignore-timing. SYNTHESIS is left
# undefined, as in simulation.
~cut: read_slang --ignore-assertions --ignore-timing --no-synthesis-define jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_pen.sv jsd_llr.sv jsd_eng_calc.sv jsd_eng_slice.sv jsd_eng_res.sv jsd_eng_load.sv jsd_eng_out.sv jsd_eng_turn.sv jsd_eng.sv --top jsd_eng
# The cut tasks read the datapath units, the enumerator, the soft output
# and both RAMs as black boxes whose outputs are free in every cycle. The
# engine keeps its context states, visit counts, issue rotation, stage
# valids, result queue and result buffer. Every behaviour of the engine is
# one of the cut engine, so a property proved on it holds on the engine.
cut: read_slang --ignore-assertions --ignore-timing --no-synthesis-define --blackboxed-module jsd_eng_calc --blackboxed-module jsd_eng_slice --blackboxed-module jsd_pen --blackboxed-module jsd_llr --blackboxed-module jsd_ram_2p jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_pen.sv jsd_llr.sv jsd_eng_calc.sv jsd_eng_slice.sv jsd_eng_res.sv jsd_eng_load.sv jsd_eng_out.sv jsd_eng_turn.sv jsd_eng.sv --top jsd_eng
read_slang jsd_pkg.sv jsd_eng_check.sv jsd_eng_formal.sv --top jsd_eng_formal -G BUDGET_MAX=2
prep -top jsd_eng_formal
cut: cutpoint -blackbox
flatten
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
../../rtl/core/jsd_eng_out.sv
../../rtl/core/jsd_eng_turn.sv
../../rtl/core/jsd_eng.sv
jsd_eng_check.sv
jsd_eng_formal.sv
