`verilator_config

// The package documents how many positions of a line can have a competitor, and no unit reads the count
lint_off -rule UNUSEDPARAM -file "*/kpf_pcd_pkg.sv" -match "*'NUM_SLOTS'*"
