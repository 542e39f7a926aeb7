// ============================================================================
// tb_gls_top.f : top-level testbench on the netlist
// ============================================================================
+define+BSK_GLS
dv/tb/tb_pkg.sv
dv/tb/tb_axi_rd_mem.sv
dv/tb/tb_axi_wr_mem.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_axis_src.sv
dv/tb/tb_top.sv
