// ============================================================================
// bsk_rtl.f : Bisoke-ATTN sources shared by both builds
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_rd_if.sv
rtl/if/bsk_query_if.sv
rtl/if/bsk_key_beat_if.sv
rtl/if/bsk_sb_port_if.sv
rtl/if/bsk_beat_result_if.sv
rtl/if/bsk_lb_if.sv
rtl/if/bsk_slot_if.sv
rtl/if/bsk_retire_if.sv
rtl/if/bsk_tile_ctrl_if.sv
rtl/if/bsk_surv_if.sv
rtl/if/bsk_weight_if.sv
rtl/if/bsk_vrun_if.sv
rtl/if/bsk_acc_if.sv
rtl/if/bsk_xlate_if.sv
rtl/if/bsk_fault_if.sv
rtl/if/bsk_job_err_if.sv
rtl/if/bsk_rec_if.sv
rtl/if/bsk_wb_done_if.sv
rtl/if/bsk_append_table_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/common/bsk_ram_1rw.sv
-f rtl/cmd/cmd.f
-f rtl/fetch/fetch.f
-f rtl/xlate/xlate.f
-f rtl/lane/lane.f
-f rtl/sb/sb.f
-f rtl/smx/smx.f
-f rtl/vu/vu.f
-f rtl/wb/wb.f
-f rtl/append/append.f
rtl/top/bsk_fault_merge.sv
rtl/top/bsk_job_err_merge.sv
rtl/top/bsk_cluster.sv
rtl/top/bsk_attn_top.sv
