ctm_sram_chan.sv
