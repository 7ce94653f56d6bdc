ctm_wr.sv
