[tasks]
qam4
qam16
mixed
bmc12

[options]
timeout 3600
qam4: mode prove
qam16: mode prove
mixed: mode prove
bmc12: mode bmc
bmc12: depth 12

[engines]
qam4: abc pdr
qam16: abc pdr
mixed: abc pdr
bmc12: abc bmc3

[script]
read_slang --ignore-assertions jsd_pkg.sv jsd_llr.sv --top jsd_llr
qam4:  read_slang jsd_pkg.sv jsd_llr_check.sv jsd_llr_formal.sv --top jsd_llr_formal -G CODE_LOW=1 -G CODE_HIGH=1 -G METRIC_LIMIT=32
qam16: read_slang jsd_pkg.sv jsd_llr_check.sv jsd_llr_formal.sv --top jsd_llr_formal -G CODE_LOW=2 -G CODE_HIGH=2 -G METRIC_LIMIT=32
mixed: read_slang jsd_pkg.sv jsd_llr_check.sv jsd_llr_formal.sv --top jsd_llr_formal -G CODE_LOW=1 -G CODE_HIGH=2 -G METRIC_LIMIT=32
bmc12:   read_slang jsd_pkg.sv jsd_llr_check.sv jsd_llr_formal.sv --top jsd_llr_formal -G CODE_LOW=1 -G CODE_HIGH=2
prep -top jsd_llr_formal
flatten
opt -full
# Out-of-range selects give x, which the proof takes as any value.
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/jsd_pkg.sv
../../rtl/core/jsd_llr.sv
jsd_llr_check.sv
jsd_llr_formal.sv
