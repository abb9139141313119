`verilator_config
// Every waiver ends with a comment that gives its reason.
