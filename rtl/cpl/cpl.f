rtl/cpl/mrn_cpl_log.sv
rtl/cpl/mrn_cpl_coal.sv
rtl/cpl/mrn_cpl_stat.sv
rtl/cpl/mrn_cpl.sv
