// ============================================================================
// vu.f : V unit sources
// ============================================================================
rtl/vu/bsk_vu_pkg.sv
rtl/vu/bsk_vu_wbuf.sv
rtl/vu/bsk_vu_intake.sv
rtl/vu/bsk_vu_stage.sv
rtl/vu/bsk_vu_rescale_lane.sv
rtl/vu/bsk_vu_acc.sv
rtl/vu/bsk_vu_mac.sv
rtl/vu/bsk_vu_issue.sv
rtl/vu/bsk_v_unit.sv
