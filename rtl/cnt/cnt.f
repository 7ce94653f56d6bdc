ctm_cnt_pkg.sv
ctm_cnt_lane.sv
ctm_cnt.sv
