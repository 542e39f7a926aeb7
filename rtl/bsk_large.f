// ============================================================================
// bsk_large.f : large build, group of 16, four clusters, two ports
// ============================================================================
-f rtl/bsk_rtl.f
-GBUILD=1
