// ============================================================================
// xlate.f : block-table translator sources
// ============================================================================
rtl/xlate/bsk_bt_xlate.sv
