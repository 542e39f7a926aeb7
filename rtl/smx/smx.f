// ============================================================================
// smx.f : online softmax sources
// ============================================================================
rtl/smx/bsk_exp2_table.sv
rtl/smx/bsk_softmax.sv
