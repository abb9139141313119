[tasks]
bmc16

[options]
timeout 3600
bmc16: mode bmc
bmc16: depth 16

[engines]
bmc16: abc bmc3

[script]
# The RAM wrappers declare a default clocking block for their assertions,
# which the frontend accepts only with --ignore-timing. SYNTHESIS is left
# undefined, as in simulation.
read_slang --ignore-assertions --ignore-timing --no-synthesis-define jsd_pkg.sv jsd_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv jsd_ram_2p_macro.sv jsd_ram_2p.sv jsd_rob_pkg.sv jsd_rob_prep.sv jsd_rob_scale.sv jsd_rob_out.sv jsd_rob.sv --top jsd_rob -G ENGINES=2
read_slang jsd_pkg.sv jsd_rob_check.sv jsd_rob_formal.sv --top jsd_rob_formal
prep -top jsd_rob_formal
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
../../rtl/core/jsd_rob_pkg.sv
../../rtl/core/jsd_rob_prep.sv
../../rtl/core/jsd_rob_scale.sv
../../rtl/core/jsd_rob_out.sv
../../rtl/core/jsd_rob.sv
jsd_rob_check.sv
jsd_rob_formal.sv
