rtl/enc/mrn_enc_chk.sv
rtl/enc/mrn_enc_bind.sv
