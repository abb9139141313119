[tasks]
bmc18
bmc18_two

[options]
timeout 3600
bmc18: mode bmc
bmc18: depth 18
bmc18_two: mode bmc
bmc18_two: depth 18

[engines]
bmc18: abc bmc3
bmc18_two: abc bmc3

[script]
# The RAM wrappers declare a default clocking block for their assertions,
# which the frontend accepts only with --ignore-timing. SYNTHESIS is left
# undefined, as in simulation.
read_slang --ignore-assertions --ignore-timing --no-synthesis-define jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_fifo.sv jsd_rr_arb.sv jsd_disp_adm.sv jsd_disp_intake.sv jsd_disp.sv --top jsd_disp -G ENGINES=2
bmc18:     read_slang jsd_pkg.sv jsd_disp_check.sv jsd_disp_formal.sv --top jsd_disp_formal
bmc18_two: read_slang jsd_pkg.sv jsd_disp_check.sv jsd_disp_formal.sv --top jsd_disp_formal -G CONTEXTS_USED=2
prep -top jsd_disp_formal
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
../../rtl/common/jsd_fifo.sv
../../rtl/common/jsd_rr_arb.sv
../../rtl/core/jsd_disp_adm.sv
../../rtl/core/jsd_disp_intake.sv
../../rtl/core/jsd_disp.sv
jsd_disp_check.sv
jsd_disp_formal.sv
