rtl/csr/mrn_csr_chk.sv
rtl/csr/mrn_csr_apb_chk.sv
rtl/csr/mrn_csr_ctx_prop.sv
rtl/csr/mrn_csr_ctx_bind.sv
