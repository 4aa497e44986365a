// =============================================================================
// top_tb.f
// Top-level testbench around the netlist of mrn_top
// =============================================================================

rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/pkg/mrn_tables_pkg.sv
-f dv/tb/tb.f
