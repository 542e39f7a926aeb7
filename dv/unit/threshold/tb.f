// ============================================================================
// tb.f : threshold unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_lb_if.sv
rtl/if/bsk_tile_ctrl_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/lane/bsk_threshold.sv
dv/chk/bsk_threshold_chk.sv
dv/unit/threshold/tb_threshold_env.sv
dv/unit/threshold/tb_threshold.sv
