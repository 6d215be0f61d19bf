`verilator_config

// Every waiver names its rule, file and message, with the reason above it.

// The cache set index has no consumer until the hot-row cache is instantiated
lint_off -rule UNUSEDSIGNAL -file "*rtl/vd_top.v" -match "*'rq_set'*"
