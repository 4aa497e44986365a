// =============================================================================
// rtl_small.f
// RTL of the small build with the testbench's register copy
// =============================================================================

+define+MRN_BUILD_SMALL
-f rtl/mrn_src.f
dv/tb/mrn_tmr_copy.sv
