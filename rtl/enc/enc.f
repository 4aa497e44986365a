rtl/enc/mrn_enc_tbl.sv
rtl/enc/mrn_enc_in.sv
rtl/enc/mrn_enc_xform.sv
rtl/enc/mrn_enc_out.sv
rtl/enc/mrn_enc.sv
