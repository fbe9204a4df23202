rtl/kpf_pkg.sv
rtl/kpf_ram_1r1w.sv
rtl/kpf_onehot_select.sv
rtl/kpf_inst_align_fifo.sv
rtl/kpf_inst_align_grp.sv
rtl/kpf_inst_align.sv
dv/unit/inst_align/kpf_inst_align_tb.sv
