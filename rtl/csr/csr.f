rtl/csr/omr_csr_axil.v
rtl/csr/omr_csr.v
