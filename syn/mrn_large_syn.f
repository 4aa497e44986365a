// =============================================================================
// mrn_large_syn.f
// Synthesis sources of the large build
// =============================================================================

+define+MRN_BUILD_LARGE
-f syn/mrn_syn_src.f
