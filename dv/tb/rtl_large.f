// =============================================================================
// rtl_large.f
// RTL of the large build with the testbench's register copy
// =============================================================================

+define+MRN_BUILD_LARGE
-f rtl/mrn_src.f
dv/tb/mrn_tmr_copy.sv
