// ============================================================================
// fetch.f : plane fetch scheduler sources
// ============================================================================
rtl/fetch/bsk_fetch_pkg.sv
rtl/fetch/bsk_req_skid.sv
rtl/fetch/bsk_rd_arbiter.sv
rtl/fetch/bsk_burst_split.sv
rtl/fetch/bsk_burst_xlate.sv
rtl/fetch/bsk_ar_issue.sv
rtl/fetch/bsk_rob.sv
rtl/fetch/bsk_read_port.sv
rtl/fetch/bsk_key_window.sv
rtl/fetch/bsk_beat_router.sv
rtl/fetch/bsk_slot_gate.sv
rtl/fetch/bsk_slot_release.sv
rtl/fetch/bsk_tile_retire.sv
rtl/fetch/bsk_tile_ring.sv
rtl/fetch/bsk_run_pool.sv
rtl/fetch/bsk_run_engine.sv
rtl/fetch/bsk_fetch_status.sv
rtl/fetch/bsk_client_req.sv
rtl/fetch/bsk_fetch_sched.sv
