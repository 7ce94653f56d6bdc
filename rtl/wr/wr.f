ctm_wr_pkg.sv
ctm_wr_front.sv
ctm_wr_chan.sv
ctm_wr_rob.sv
ctm_wr_poison.sv
ctm_wr.sv
