// ============================================================================
// tb.f : softmax unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_surv_if.sv
rtl/if/bsk_weight_if.sv
rtl/smx/bsk_exp2_table.sv
rtl/smx/bsk_softmax.sv
dv/chk/bsk_softmax_chk.sv
dv/unit/softmax/tb_softmax_env.sv
dv/unit/softmax/tb_softmax.sv
