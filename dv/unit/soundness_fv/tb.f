// ============================================================================
// tb.f : pruning soundness harness testbench sources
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
formal/soundness/bsk_soundness_fv.sv
dv/unit/soundness_fv/tb_soundness_fv.sv
