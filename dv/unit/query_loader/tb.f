// ============================================================================
// tb.f : query loader testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_query_if.sv
rtl/lane/bsk_query_loader.sv
dv/chk/bsk_query_loader_chk.sv
dv/unit/query_loader/tb_query_loader_env.sv
dv/unit/query_loader/tb_query_loader.sv
