// ============================================================================
// xlate.f : block-table translator sources
// ============================================================================
rtl/xlate/bsk_xlate_inv.sv
rtl/xlate/bsk_xlate_lookup.sv
rtl/xlate/bsk_bt_xlate.sv
