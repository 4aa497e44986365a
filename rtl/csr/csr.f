rtl/csr/mrn_csr_pkg.sv
rtl/csr/mrn_csr_secded_enc.sv
rtl/csr/mrn_csr_secded_dec.sv
rtl/csr/mrn_csr_scrub.sv
rtl/csr/mrn_csr_apb.sv
rtl/csr/mrn_csr_queue.sv
rtl/csr/mrn_csr_ctx.sv
rtl/csr/mrn_csr_cap.sv
rtl/csr/mrn_csr_global.sv
rtl/csr/mrn_csr.sv
