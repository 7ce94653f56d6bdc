ctm_rd.sv
