// ---------------------------------------------------------------------------
// sk_tb.f : top-level testbench file list
// ---------------------------------------------------------------------------
+incdir+dv/tb
dv/tb/sk_sys_if.sv
dv/tb/sk_axi_if.sv
dv/tb/sk_axil_if.sv
dv/tb/sk_tb_pkg.sv
dv/tb/sk_axi_chk.sv
dv/tb/sk_axil_chk.sv
dv/tb/sk_tb_top.sv
dv/tb/sk_regs_dpi.c
