[tasks]
qam4
bmc24_qam4
qam16
mixed
bmc20_qam16
bmc20_mixed
bmc12_mixed

[options]
timeout 3600
qam4: mode prove
qam16: mode prove
mixed: mode prove
bmc24_qam4: mode bmc
bmc24_qam4: depth 24
bmc20_qam16: mode bmc
bmc20_qam16: depth 20
bmc20_mixed: mode bmc
bmc20_mixed: depth 20
bmc12_mixed: mode bmc
bmc12_mixed: depth 12

[engines]
qam4: abc pdr
qam16: abc pdr
mixed: abc pdr
bmc24_qam4: abc bmc3
bmc20_qam16: abc bmc3
bmc20_mixed: abc bmc3
bmc12_mixed: abc bmc3

[script]
read_slang --ignore-assertions jsd_pkg.sv jsd_pen.sv --top jsd_pen
qam4:  read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=1
bmc24_qam4: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=1
qam16: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=2 -G CODE_MAX=2
mixed: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=2
bmc20_qam16: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=2 -G CODE_MAX=2
bmc20_mixed: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=2
bmc12_mixed: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=2
prep -top jsd_pen_formal
flatten
opt -full
# Out-of-range selects give x, which the proof takes as any value.
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/jsd_pkg.sv
../../rtl/core/jsd_pen.sv
jsd_pen_check.sv
jsd_pen_formal.sv
