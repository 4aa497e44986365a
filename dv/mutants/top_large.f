// =============================================================================
// top_large.f
// Top-level testbench of the large build for mutant runs
// =============================================================================

-f rtl/mrn_large.f
-f rtl/mrn_chk.f
-f dv/tb/tb.f
