`verilator_config

// Each waiver names its rule, file and match, with the reason above it.
