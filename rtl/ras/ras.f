ctm_ras.sv
