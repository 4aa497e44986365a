rtl/csr/mrn_csr_secded_enc.sv
rtl/csr/mrn_csr_secded_dec.sv
rtl/csr/mrn_csr_scrub.sv
rtl/csr/mrn_csr.sv
