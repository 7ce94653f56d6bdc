ctm_sch.sv
