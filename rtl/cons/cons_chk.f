rtl/cons/mrn_cons_chk.sv
rtl/cons/mrn_cons_bind.sv
