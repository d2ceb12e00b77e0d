rtl/csr/jm_csr.sv
