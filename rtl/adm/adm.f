ctm_adm.sv
