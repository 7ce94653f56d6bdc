# =============================================================================
# bufm_conserve.sby : free-node conservation of ctm_bufm, two channels of four nodes
# =============================================================================

[tasks]
nodes
frees
counts
cover
race

[options]
nodes: mode bmc
nodes: depth 21
frees: mode bmc
frees: depth 21
counts: mode bmc
counts: depth 21
cover: mode cover
cover: depth 23
race: mode bmc
race: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/formal/ctm_cfg_pkg_formal.sv rtl/pkg/ctm_pkg.sv rtl/bufm/ctm_bufm_pkg.sv rtl/common/ctm_secded_pkg.sv rtl/common/ctm_secded_enc.sv rtl/common/ctm_secded_dec.sv rtl/common/ctm_fifo.sv rtl/common/ctm_evt_queue.sv rtl/common/ctm_ram_macro_pkg.sv rtl/common/ctm_ram_tiles.sv rtl/common/ctm_ram_1r1w.sv rtl/common/ctm_init_sweep.sv rtl/bufm/ctm_bufm_bitmap.sv rtl/bufm/ctm_bufm_local.sv rtl/bufm/ctm_bufm_chan.sv rtl/bufm/ctm_bufm_pick.sv rtl/bufm/ctm_bufm.sv rtl/formal/ctm_bufm_formal.sv --top ctm_bufm_formal
prep -top ctm_bufm_formal
nodes: chformal -remove c:* c:bufm_node_once c:bufm_take_unowned %u %d
frees: chformal -remove c:* c:bufm_good_free_* c:bufm_bad_free_* %u %d
counts: chformal -remove c:bufm_node_once c:bufm_take_unowned c:bufm_good_free_* c:bufm_bad_free_* %u %u %u
cover: chformal -remove -assert

[files]
rtl/common/ctm_assert.svh ../../rtl/common/ctm_assert.svh
rtl/common/ctm_fifo.sv ../../rtl/common/ctm_fifo.sv
rtl/common/ctm_evt_queue.sv ../../rtl/common/ctm_evt_queue.sv
rtl/common/ctm_secded_pkg.sv ../../rtl/common/ctm_secded_pkg.sv
rtl/common/ctm_secded_enc.sv ../../rtl/common/ctm_secded_enc.sv
rtl/common/ctm_secded_dec.sv ../../rtl/common/ctm_secded_dec.sv
rtl/common/ctm_ram_macro_pkg.sv ../../rtl/common/ctm_ram_macro_pkg.sv
rtl/common/ctm_ram_tiles.sv ../../rtl/common/ctm_ram_tiles.sv
rtl/common/ctm_ram_1r1w.sv ../../rtl/common/ctm_ram_1r1w.sv
rtl/common/ctm_init_sweep.sv ../../rtl/common/ctm_init_sweep.sv
rtl/pkg/ctm_pkg.sv ../gen/ctm_pkg_formal.sv
rtl/bufm/ctm_bufm_pkg.sv ../gen/ctm_bufm_pkg_formal.sv
rtl/bufm/ctm_bufm_bitmap.sv ../../rtl/bufm/ctm_bufm_bitmap.sv
rtl/bufm/ctm_bufm_local.sv ../../rtl/bufm/ctm_bufm_local.sv
rtl/bufm/ctm_bufm_chan.sv ../../rtl/bufm/ctm_bufm_chan.sv
rtl/bufm/ctm_bufm_pick.sv ../../rtl/bufm/ctm_bufm_pick.sv
rtl/bufm/ctm_bufm.sv ../../rtl/bufm/ctm_bufm.sv
rtl/formal/ctm_cfg_pkg_formal.sv ../ctm_cfg_pkg_formal.sv
rtl/formal/ctm_bufm_formal.sv ctm_bufm_formal.sv
