`verilator_config

// The transmitter shares the receiver's package and leaves its receive constants unused
lint_off -rule UNUSEDPARAM -file "*/kpf_pkg.sv"
