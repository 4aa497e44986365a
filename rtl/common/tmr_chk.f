rtl/common/mrn_tmr_reg_chk.sv
