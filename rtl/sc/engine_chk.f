rtl/sc/mrn_sc_chk.sv
rtl/sc/mrn_sc_dp_chk.sv
rtl/sc/mrn_sc_node_chk.sv
rtl/list/mrn_list_chk.sv
rtl/sel/mrn_sel_chk.sv
rtl/sc/mrn_engine_bind.sv
