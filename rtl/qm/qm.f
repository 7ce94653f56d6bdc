ctm_qm_pkg.sv
ctm_qm.sv
