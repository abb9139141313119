`verilator_config
// Every waiver has a comment on the line above it that gives its reason.

// The package holds constants for both builds and the register header, so
// every build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jsd_pkg.sv"
