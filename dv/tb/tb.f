+incdir+dv/model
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
dv/coverage/mrn_cov_burst.sv
dv/coverage/mrn_cov_top.sv
dv/coverage/mrn_cov_sel.sv
dv/coverage/mrn_cov_upset_sched.sv
dv/coverage/mrn_cov_upset_csr.sv
dv/coverage/mrn_cov_bind.sv
dv/coverage/mrn_cov_scrub.sv
dv/coverage/mrn_cov_scrub_bind.sv
dv/tb/tb_top.sv
