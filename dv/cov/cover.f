// ============================================================================
// cover.f : cover points added to the coverage build
// ============================================================================
dv/cov/bsk_cover_top.sv
