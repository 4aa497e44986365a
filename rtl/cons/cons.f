rtl/cons/mrn_cons_param.sv
rtl/cons/mrn_cons_rel.sv
rtl/cons/mrn_cons_ilv.sv
rtl/cons/mrn_cons_node.sv
rtl/cons/mrn_cons.sv
