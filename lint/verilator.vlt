`verilator_config

// Every waiver names its rule, file and message, with the reason above it.


// The row format sidebands of the row requests and retirements are driven ahead of their
// consumers in the cache, the miss tracker and the pool, which take them in their own change.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vd_top.v" -match "Signal is not used: 'rt_fmt'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vd_top.v" -match "Signal is not used: 'rt_elems'"
