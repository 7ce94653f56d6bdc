+incdir+.
ctm_secded_pkg.sv
ctm_ram_macro_pkg.sv
ctm_ram_tiles.sv
ctm_ram_1r1w.sv
ctm_ram_1rw.sv
ctm_init_sweep.sv
ctm_secded_enc.sv
ctm_secded_dec.sv
ctm_fifo.sv
ctm_evt_queue.sv
ctm_rr_arb.sv
ctm_rst_sync.sv
ctm_ram_2r2w_lvt.sv
