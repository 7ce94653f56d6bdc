ctm_qm.sv
