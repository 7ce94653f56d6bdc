ctm_bufm.sv
