// ============================================================================
// tb.f : threshold harness testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_lb_if.sv
rtl/if/bsk_tile_ctrl_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/lane/bsk_threshold.sv
formal/soundness/bsk_threshold_fv.sv
dv/unit/threshold_fv/tb_threshold_fv.sv
