// ============================================================================
// chk.f : bound checkers of every unit
// ============================================================================
dv/chk/bsk_append_order_chk.sv
dv/chk/bsk_bt_xlate_chk.sv
dv/chk/bsk_xlate_lookup_chk.sv
dv/chk/bsk_cmd_proc_chk.sv
dv/chk/bsk_fetch_complete_chk.sv
dv/chk/bsk_fetch_sched_chk.sv
dv/chk/bsk_fault_merge_chk.sv
dv/chk/bsk_kv_append_chk.sv
dv/chk/bsk_lane_array_chk.sv
dv/chk/bsk_query_loader_chk.sv
dv/chk/bsk_scoreboard_chk.sv
dv/chk/bsk_softmax_chk.sv
dv/chk/bsk_soundness_chk.sv
dv/chk/bsk_threshold_chk.sv
dv/chk/bsk_v_unit_chk.sv
dv/chk/bsk_vu_mac_chk.sv
dv/chk/bsk_writeback_chk.sv
