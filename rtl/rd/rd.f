ctm_rd_pkg.sv
ctm_rd_recq.sv
ctm_rd_chan.sv
ctm_rd_rob.sv
ctm_rd.sv
