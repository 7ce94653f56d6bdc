ctm_csr.sv
