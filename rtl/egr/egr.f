ctm_egr_poison.sv
ctm_egr.sv
