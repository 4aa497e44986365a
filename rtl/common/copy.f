rtl/common/mrn_tmr_copy.sv
