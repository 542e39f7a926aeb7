// ============================================================================
// append.f : KV append unit and write arbiter sources
// ============================================================================
rtl/append/bsk_append_intake.sv
rtl/append/bsk_append_writer.sv
rtl/append/bsk_append_resp.sv
rtl/append/bsk_kv_append.sv
rtl/append/bsk_wr_arb.sv
