// ============================================================================
// lane.f : query loader, lane array and threshold sources
// ============================================================================
rtl/lane/bsk_lane_tree.sv
rtl/lane/bsk_lane_array.sv
rtl/lane/bsk_threshold.sv
rtl/lane/bsk_query_loader.sv
rtl/lane/bsk_lane_core.sv
