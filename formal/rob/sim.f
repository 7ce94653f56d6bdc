+incdir+../../rtl/common
../../rtl/common/ctm_secded_pkg.sv
../../rtl/common/ctm_secded_enc.sv
../../rtl/common/ctm_secded_dec.sv
../../rtl/common/ctm_fifo.sv
../../rtl/common/ctm_ram_macro_pkg.sv
../../rtl/common/ctm_ram_tiles.sv
../../rtl/common/ctm_ram_1r1w.sv
../../rtl/common/ctm_rr_arb.sv
../../rtl/rd/ctm_rd_rob.sv
ctm_rd_rob_order.sv
tb_rd_rob_order.sv
