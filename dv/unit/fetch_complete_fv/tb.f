// ============================================================================
// tb.f : fetch completeness harness testbench sources
// ============================================================================
rtl/pkg/bsk_pkg.sv
rtl/fetch/bsk_fetch_pkg.sv
rtl/common/bsk_ram_1r1w.sv
rtl/fetch/bsk_ar_issue.sv
rtl/fetch/bsk_rob.sv
rtl/fetch/bsk_beat_router.sv
dv/chk/bsk_fetch_complete_chk.sv
formal/fetch_complete/bsk_fetch_complete_fv.sv
dv/unit/fetch_complete_fv/tb_fetch_complete_fv.sv
