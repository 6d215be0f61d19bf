`verilator_config

// Every waiver names its rule, file and message, with the reason above it.

