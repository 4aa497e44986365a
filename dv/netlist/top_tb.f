// =============================================================================
// top_tb.f
// Top-level testbench around the netlist of mrn_top
// =============================================================================

// The cover modules of the testbench bind to RTL signals that the netlist
// lacks, so they are left out.
+incdir+dv/model
rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/pkg/mrn_tables_pkg.sv
dv/tb/mrn_tb_apb_if.sv
dv/tb/mrn_tb_axi_if.sv
dv/tb/mrn_tb_upset_pkg.sv
dv/tb/mrn_tb_pkg.sv
dv/tb/mrn_tb_env_pkg.sv
dv/tests/mrn_tests_pkg.sv
dv/tests/mrn_tests_recfg_pkg.sv
dv/tests/mrn_tests_list_pkg.sv
dv/tests/mrn_tests_irq_pkg.sv
dv/tests/mrn_tests_cov_pkg.sv
dv/tests/mrn_tests_inflight_pkg.sv
dv/tests/mrn_tests_settle_pkg.sv
dv/tests/mrn_tests_recover_pkg.sv
dv/tests/mrn_tests_scrub_pkg.sv
dv/tests/mrn_tests_upset_pkg.sv
dv/tests/mrn_tests_bus_pkg.sv
dv/tests/mrn_tests_edge_pkg.sv
dv/tb/tb_top.sv
