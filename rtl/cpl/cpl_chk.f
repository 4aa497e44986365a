rtl/cpl/mrn_cpl_chk.sv
