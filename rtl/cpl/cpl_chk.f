rtl/cpl/mrn_cpl_chk.sv
rtl/cpl/mrn_cpl_coal_chk.sv
rtl/cpl/mrn_cpl_stat_chk.sv
