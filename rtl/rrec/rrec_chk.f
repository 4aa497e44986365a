rtl/rrec/mrn_rrec_chk.sv
rtl/rrec/mrn_rrec_bind.sv
rtl/rrec/mrn_rrec_lock_prop.sv
rtl/rrec/mrn_rrec_lock_bind.sv
rtl/rrec/mrn_rrec_chdeint_chk.sv
rtl/rrec/mrn_rrec_chdeint_bind.sv
