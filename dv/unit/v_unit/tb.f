// ============================================================================
// tb.f : V unit testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/if/bsk_job_if.sv
rtl/if/bsk_weight_if.sv
rtl/if/bsk_vrun_if.sv
rtl/if/bsk_acc_if.sv
rtl/common/bsk_ram_1r1w.sv
rtl/vu/bsk_vu_pkg.sv
rtl/vu/bsk_vu_wbuf.sv
rtl/vu/bsk_vu_intake.sv
rtl/vu/bsk_vu_stage.sv
rtl/vu/bsk_vu_rescale_lane.sv
rtl/vu/bsk_vu_acc.sv
rtl/vu/bsk_vu_mac.sv
rtl/vu/bsk_vu_issue.sv
rtl/vu/bsk_v_unit.sv
dv/chk/bsk_v_unit_chk.sv
dv/chk/bsk_vu_mac_chk.sv
dv/unit/v_unit/tb_v_unit_env.sv
dv/unit/v_unit/tb_v_unit.sv
