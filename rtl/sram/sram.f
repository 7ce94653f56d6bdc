ctm_sram_chan.sv
ctm_sram_err.sv
