// =============================================================================
// mrn_small_syn.f
// Synthesis sources of the small build
// =============================================================================

+define+MRN_BUILD_SMALL
-f syn/mrn_syn_src.f
