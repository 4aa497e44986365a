rtl/rrec/mrn_rrec_shape.sv
rtl/rrec/mrn_rrec_chdeint.sv
rtl/rrec/mrn_rrec_pack.sv
rtl/rrec/mrn_rrec_acc.sv
rtl/rrec/mrn_rrec_sbdeint.sv
rtl/rrec/mrn_rrec_lock.sv
rtl/rrec/mrn_rrec.sv
