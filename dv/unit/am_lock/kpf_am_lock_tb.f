rtl/kpf_pkg.sv
rtl/kpf_am_lock.sv
dv/unit/am_lock/kpf_am_lock_tb.sv
