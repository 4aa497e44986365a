rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/pkg/mrn_tables_pkg.sv
rtl/if/mrn_job_if.sv
rtl/if/mrn_code_if.sv
rtl/if/mrn_tbl_if.sv
-f rtl/cons/cons.f
-f rtl/cons/cons_chk.f
+incdir+dv/model
dv/unit/cons/mrn_cons_tb_pkg.sv
dv/unit/cons/tb_cons.sv
