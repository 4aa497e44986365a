rtl/csr/mrn_csr_chk.sv
