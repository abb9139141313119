[tasks]
qam4
qam16
mixed

[options]
timeout 3600
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions jsd_pkg.sv jsd_pen.sv --top jsd_pen
qam4:  read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=1
qam16: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=2 -G CODE_MAX=2
mixed: read_slang jsd_pkg.sv jsd_pen_check.sv jsd_pen_formal.sv --top jsd_pen_formal -G CODE_MIN=1 -G CODE_MAX=2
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
