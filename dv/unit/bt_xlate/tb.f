// ============================================================================
// tb.f : translator unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_xlate_if.sv
rtl/if/bsk_fault_if.sv
rtl/if/bsk_job_err_if.sv
-f rtl/xlate/xlate.f
dv/chk/bsk_bt_xlate_chk.sv
dv/chk/bsk_xlate_lookup_chk.sv
dv/unit/bt_xlate/tb_bt_xlate_bench.sv
dv/unit/bt_xlate/tb_bt_xlate.sv
