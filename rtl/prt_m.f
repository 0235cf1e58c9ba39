// =============================================================================
// prt_m.f : file list of build M
// =============================================================================

-GBUILD=1
-F prt_w.f
