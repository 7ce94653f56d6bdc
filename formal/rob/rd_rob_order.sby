# =============================================================================
# rd_rob_order.sby : reorder buffer ordering, four slots and two channels
# =============================================================================

# Expected seconds per task, for the launch order
# expect prove 90
# expect cover 10

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/common/ctm_secded_pkg.sv rtl/common/ctm_secded_enc.sv rtl/common/ctm_secded_dec.sv rtl/common/ctm_fifo.sv rtl/common/ctm_ram_macro_pkg.sv rtl/common/ctm_ram_tiles.sv rtl/common/ctm_ram_1r1w.sv rtl/common/ctm_rr_arb.sv rtl/rd/ctm_rd_rob.sv rtl/formal/ctm_rd_rob_order.sv --top ctm_rd_rob_order
prep -top ctm_rd_rob_order

[files]
rtl/common/ctm_assert.svh ../../rtl/common/ctm_assert.svh
rtl/common/ctm_secded_pkg.sv ../../rtl/common/ctm_secded_pkg.sv
rtl/common/ctm_secded_enc.sv ../../rtl/common/ctm_secded_enc.sv
rtl/common/ctm_secded_dec.sv ../../rtl/common/ctm_secded_dec.sv
rtl/common/ctm_fifo.sv ../../rtl/common/ctm_fifo.sv
rtl/common/ctm_ram_macro_pkg.sv ../../rtl/common/ctm_ram_macro_pkg.sv
rtl/common/ctm_ram_tiles.sv ../../rtl/common/ctm_ram_tiles.sv
rtl/common/ctm_ram_1r1w.sv ../../rtl/common/ctm_ram_1r1w.sv
rtl/common/ctm_rr_arb.sv ../../rtl/common/ctm_rr_arb.sv
rtl/rd/ctm_rd_rob.sv ../../rtl/rd/ctm_rd_rob.sv
rtl/formal/ctm_rd_rob_order.sv ctm_rd_rob_order.sv
