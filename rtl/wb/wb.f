// ============================================================================
// wb.f : writeback sources
// ============================================================================
rtl/wb/bsk_wb_normalize.sv
rtl/wb/bsk_wb_slice.sv
rtl/wb/bsk_wb_resp.sv
rtl/wb/bsk_writeback.sv
