// ============================================================================
// tb_gls_reset.f : reset check on the netlist
// ============================================================================
dv/gls/tb_gls_reset.sv
