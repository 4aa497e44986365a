rtl/sc/mrn_eng_pkg.sv
rtl/if/mrn_dec_op_if.sv
rtl/if/mrn_dec_llr_if.sv
rtl/if/mrn_dec_bit_if.sv
rtl/sc/mrn_sc_bank.sv
rtl/sc/mrn_sc_ibuf.sv
rtl/sc/mrn_sc_node.sv
rtl/sc/mrn_sc_dp.sv
rtl/sc/mrn_sc_ctl.sv
rtl/sc/mrn_sc.sv
rtl/list/mrn_list.sv
rtl/sel/mrn_sel.sv
