rtl/cpl/mrn_cpl_log.sv
rtl/cpl/mrn_cpl.sv
