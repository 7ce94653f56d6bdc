ctm_egr.sv
