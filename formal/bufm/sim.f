+incdir+../../rtl/common
../ctm_cfg_pkg_formal.sv
../gen/ctm_pkg_formal.sv
../gen/ctm_bufm_pkg_formal.sv
../../rtl/common/ctm_secded_pkg.sv
../../rtl/common/ctm_secded_enc.sv
../../rtl/common/ctm_secded_dec.sv
../../rtl/common/ctm_fifo.sv
../../rtl/common/ctm_evt_queue.sv
../../rtl/common/ctm_ram_macro_pkg.sv
../../rtl/common/ctm_ram_tiles.sv
../../rtl/common/ctm_ram_1r1w.sv
../../rtl/common/ctm_init_sweep.sv
../../rtl/bufm/ctm_bufm_bitmap.sv
../../rtl/bufm/ctm_bufm_local.sv
../../rtl/bufm/ctm_bufm_marks.sv
../../rtl/bufm/ctm_bufm_repair.sv
../../rtl/bufm/ctm_bufm_chan.sv
../../rtl/bufm/ctm_bufm_pick.sv
../../rtl/bufm/ctm_bufm_stack.sv
../../rtl/bufm/ctm_bufm_events.sv
../../rtl/bufm/ctm_bufm_audit.sv
../../rtl/bufm/ctm_bufm.sv
ctm_bufm_formal.sv
tb_bufm_formal.sv
