`verilator_config

// The assertion macros name the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The stage that drives the internal reset also shifts into the next stage
lint_off -rule SYNCASYNCNET -file "*/kpf_reset_sync.sv" -match "*.sync_q'*"
