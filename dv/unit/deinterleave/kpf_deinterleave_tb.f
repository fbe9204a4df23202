rtl/kpf_pkg.sv
rtl/kpf_deinterleave_gearbox.sv
rtl/kpf_deinterleave.sv
dv/unit/deinterleave/kpf_deinterleave_tb.sv
