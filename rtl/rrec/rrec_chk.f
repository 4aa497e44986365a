rtl/rrec/mrn_rrec_chk.sv
rtl/rrec/mrn_rrec_bind.sv
