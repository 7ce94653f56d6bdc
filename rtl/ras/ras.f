ctm_ras_flush.sv
ctm_ras_quar.sv
ctm_ras_audit.sv
ctm_ras_scrub.sv
ctm_ras.sv
