# =============================================================================
# bufm_conserve.sby : free-node conservation of ctm_bufm, two channels of four nodes
# =============================================================================

# Expected seconds per task, for the launch order
# expect link 450
# expect local 470
# expect local_cover 400
# expect cover 400
# expect race 10

[tasks]
link stacked
local
race stacked
cover stacked
local_cover

[options]
link: mode bmc
link: depth 20
local: mode bmc
local: depth 20
race: mode bmc
race: depth 12
cover: mode cover
cover: depth 20
local_cover: mode cover
local_cover: depth 20

[engines]
link: abc bmc3
local: abc bmc3
race: smtbmc yices
cover: smtbmc yices
local_cover: smtbmc yices

[script]
stacked: read_slang -G LocalDepth=0 -D SYNTHESIS -I rtl/common rtl/formal/ctm_cfg_pkg_formal.sv rtl/pkg/ctm_pkg.sv rtl/bufm/ctm_bufm_pkg.sv rtl/common/ctm_secded_pkg.sv rtl/common/ctm_secded_enc.sv rtl/common/ctm_secded_dec.sv rtl/common/ctm_fifo.sv rtl/common/ctm_evt_queue.sv rtl/common/ctm_ram_macro_pkg.sv rtl/common/ctm_ram_tiles.sv rtl/common/ctm_ram_1r1w.sv rtl/common/ctm_init_sweep.sv rtl/bufm/ctm_bufm_bitmap.sv rtl/bufm/ctm_bufm_local.sv rtl/bufm/ctm_bufm_marks.sv rtl/bufm/ctm_bufm_repair.sv rtl/bufm/ctm_bufm_chan.sv rtl/bufm/ctm_bufm_pick.sv rtl/bufm/ctm_bufm_stack.sv rtl/bufm/ctm_bufm_events.sv rtl/bufm/ctm_bufm_audit.sv rtl/bufm/ctm_bufm.sv rtl/formal/ctm_bufm_formal.sv --top ctm_bufm_formal
~stacked: read_slang -D SYNTHESIS -I rtl/common rtl/formal/ctm_cfg_pkg_formal.sv rtl/pkg/ctm_pkg.sv rtl/bufm/ctm_bufm_pkg.sv rtl/common/ctm_secded_pkg.sv rtl/common/ctm_secded_enc.sv rtl/common/ctm_secded_dec.sv rtl/common/ctm_fifo.sv rtl/common/ctm_evt_queue.sv rtl/common/ctm_ram_macro_pkg.sv rtl/common/ctm_ram_tiles.sv rtl/common/ctm_ram_1r1w.sv rtl/common/ctm_init_sweep.sv rtl/bufm/ctm_bufm_bitmap.sv rtl/bufm/ctm_bufm_local.sv rtl/bufm/ctm_bufm_marks.sv rtl/bufm/ctm_bufm_repair.sv rtl/bufm/ctm_bufm_chan.sv rtl/bufm/ctm_bufm_pick.sv rtl/bufm/ctm_bufm_stack.sv rtl/bufm/ctm_bufm_events.sv rtl/bufm/ctm_bufm_audit.sv rtl/bufm/ctm_bufm.sv rtl/formal/ctm_bufm_formal.sv --top ctm_bufm_formal
prep -top ctm_bufm_formal
~stacked: cutpoint ctm_bufm_formal/w:*u_local.pop_double_o
cover: chformal -remove -assert
cover: chformal -remove -cover c:bufm_cover_local_loss c:bufm_cover_refill c:bufm_cover_loss %u %u
local_cover: chformal -remove -assert
local_cover: chformal -remove -cover c:bufm_cover_spill c:bufm_cover_stacked c:bufm_cover_refill %u %u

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
rtl/bufm/ctm_bufm_marks.sv ../../rtl/bufm/ctm_bufm_marks.sv
rtl/bufm/ctm_bufm_repair.sv ../../rtl/bufm/ctm_bufm_repair.sv
rtl/bufm/ctm_bufm_chan.sv ../../rtl/bufm/ctm_bufm_chan.sv
rtl/bufm/ctm_bufm_pick.sv ../../rtl/bufm/ctm_bufm_pick.sv
rtl/bufm/ctm_bufm_stack.sv ../../rtl/bufm/ctm_bufm_stack.sv
rtl/bufm/ctm_bufm_events.sv ../../rtl/bufm/ctm_bufm_events.sv
rtl/bufm/ctm_bufm_audit.sv ../../rtl/bufm/ctm_bufm_audit.sv
rtl/bufm/ctm_bufm.sv ../../rtl/bufm/ctm_bufm.sv
rtl/formal/ctm_cfg_pkg_formal.sv ../ctm_cfg_pkg_formal.sv
rtl/formal/ctm_bufm_formal.sv ctm_bufm_formal.sv
