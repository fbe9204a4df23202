rtl/kpf_pcd_pkg.sv
rtl/kpf_pcd_siso_lrp.sv
rtl/kpf_pcd_siso_chase.sv
rtl/kpf_pcd_siso_decide.sv
rtl/kpf_pcd_siso_soft.sv
rtl/kpf_pcd_siso.sv
dv/unit/pcd_siso_r7/kpf_pcd_siso_tb_r7.sv
