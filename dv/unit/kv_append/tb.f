// ============================================================================
// tb.f : KV append unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_xlate_if.sv
rtl/if/bsk_append_table_if.sv
rtl/if/bsk_fault_if.sv
rtl/common/bsk_ram_1r1w.sv
-f rtl/append/append.f
dv/chk/bsk_kv_append_chk.sv
dv/unit/kv_append/tb_kv_append.sv
