// ============================================================================
// tb.f : fetch scheduler unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_query_if.sv
rtl/if/bsk_key_beat_if.sv
rtl/if/bsk_beat_result_if.sv
rtl/if/bsk_slot_if.sv
rtl/if/bsk_retire_if.sv
rtl/if/bsk_tile_ctrl_if.sv
rtl/if/bsk_vrun_if.sv
rtl/if/bsk_xlate_if.sv
rtl/if/bsk_fault_if.sv
rtl/if/bsk_job_err_if.sv
rtl/if/bsk_append_table_if.sv
rtl/common/bsk_ram_1r1w.sv
-f rtl/fetch/fetch.f
-f rtl/xlate/xlate.f
dv/chk/bsk_fetch_sched_chk.sv
dv/chk/bsk_bt_xlate_chk.sv
dv/chk/bsk_xlate_lookup_chk.sv
dv/unit/fetch_sched/tb_fetch_pkg.sv
dv/unit/fetch_sched/tb_fetch_cluster.sv
dv/unit/fetch_sched/tb_fetch_env.sv
dv/unit/fetch_sched/tb_fetch_sched.sv
