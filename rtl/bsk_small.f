// ============================================================================
// bsk_small.f : small build, group of 8, one cluster and port
// ============================================================================
-f rtl/bsk_rtl.f
-GBUILD=0
