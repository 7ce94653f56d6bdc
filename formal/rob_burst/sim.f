+incdir+../../rtl/common
../ctm_cfg_pkg_formal.sv
../gen/ctm_pkg_formal.sv
../gen/ctm_rd_pkg_formal.sv
../../rtl/common/ctm_secded_pkg.sv
../../rtl/common/ctm_secded_enc.sv
../../rtl/common/ctm_secded_dec.sv
../../rtl/common/ctm_fifo.sv
../../rtl/common/ctm_ram_macro_pkg.sv
../../rtl/common/ctm_ram_tiles.sv
../../rtl/common/ctm_ram_1r1w.sv
../../rtl/common/ctm_rr_arb.sv
../../rtl/rd/ctm_rd_chan.sv
../../rtl/rd/ctm_rd_rob.sv
ctm_rd_rob_burst.sv
tb_rd_rob_burst.sv
