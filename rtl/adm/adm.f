ctm_adm_pkg.sv
ctm_adm_ram.sv
ctm_adm_lane.sv
ctm_adm_release.sv
ctm_adm_group.sv
ctm_adm_decide.sv
ctm_adm.sv
