// ============================================================================
// tb.f : lane array testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_query_if.sv
rtl/if/bsk_key_beat_if.sv
rtl/if/bsk_sb_port_if.sv
rtl/if/bsk_lb_if.sv
rtl/if/bsk_beat_result_if.sv
rtl/lane/bsk_lane_tree.sv
rtl/lane/bsk_lane_array.sv
dv/chk/bsk_lane_array_chk.sv
dv/chk/bsk_soundness_chk.sv
dv/unit/lane_array/tb_lane_array_env.sv
dv/unit/lane_array/tb_lane_array.sv
