ctm_ing.sv
