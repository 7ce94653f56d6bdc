# =============================================================================
# rd_rob_burst.sby : shared read bursts, two channels and four reorder slots
# =============================================================================

# Expected seconds per task, for the launch order
# expect prove 300
# expect cover 100

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/formal/ctm_cfg_pkg_formal.sv rtl/pkg/ctm_pkg.sv rtl/rd/ctm_rd_pkg.sv rtl/common/ctm_secded_pkg.sv rtl/common/ctm_secded_enc.sv rtl/common/ctm_secded_dec.sv rtl/common/ctm_fifo.sv rtl/common/ctm_ram_macro_pkg.sv rtl/common/ctm_ram_tiles.sv rtl/common/ctm_ram_1r1w.sv rtl/common/ctm_rr_arb.sv rtl/rd/ctm_rd_chan.sv rtl/rd/ctm_rd_rob.sv rtl/formal/ctm_rd_rob_burst.sv --top ctm_rd_rob_burst
prep -top ctm_rd_rob_burst

[files]
rtl/common/ctm_assert.svh ../../rtl/common/ctm_assert.svh
rtl/formal/ctm_cfg_pkg_formal.sv ../ctm_cfg_pkg_formal.sv
rtl/pkg/ctm_pkg.sv ../gen/ctm_pkg_formal.sv
rtl/rd/ctm_rd_pkg.sv ../gen/ctm_rd_pkg_formal.sv
rtl/common/ctm_secded_pkg.sv ../../rtl/common/ctm_secded_pkg.sv
rtl/common/ctm_secded_enc.sv ../../rtl/common/ctm_secded_enc.sv
rtl/common/ctm_secded_dec.sv ../../rtl/common/ctm_secded_dec.sv
rtl/common/ctm_fifo.sv ../../rtl/common/ctm_fifo.sv
rtl/common/ctm_ram_macro_pkg.sv ../../rtl/common/ctm_ram_macro_pkg.sv
rtl/common/ctm_ram_tiles.sv ../../rtl/common/ctm_ram_tiles.sv
rtl/common/ctm_ram_1r1w.sv ../../rtl/common/ctm_ram_1r1w.sv
rtl/common/ctm_rr_arb.sv ../../rtl/common/ctm_rr_arb.sv
rtl/rd/ctm_rd_chan.sv ../../rtl/rd/ctm_rd_chan.sv
rtl/rd/ctm_rd_rob.sv ../../rtl/rd/ctm_rd_rob.sv
rtl/formal/ctm_rd_rob_burst.sv ctm_rd_rob_burst.sv
