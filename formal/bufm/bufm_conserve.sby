# =============================================================================
# bufm_conserve.sby : free-node conservation of ctm_bufm, four channels of eight nodes
# =============================================================================

[tasks]
bmc
pdr
race
cover

[options]
bmc: mode bmc
bmc: depth 20
race: mode bmc
pdr: mode prove
race: depth 12
cover: mode cover
cover: depth 32

[engines]
bmc: smtbmc yices
race: smtbmc yices
pdr: abc pdr
cover: smtbmc bitwuzla

[script]
~race: read_slang -D SYNTHESIS -I rtl/common rtl/formal/ctm_cfg_pkg_formal.sv rtl/pkg/ctm_pkg.sv rtl/formal/ctm_bufm_pkg_formal.sv rtl/common/ctm_fifo.sv rtl/common/ctm_ram_1r1w.sv rtl/bufm/ctm_bufm_bitmap.sv rtl/bufm/ctm_bufm_chan.sv rtl/bufm/ctm_bufm_pick.sv rtl/bufm/ctm_bufm.sv rtl/formal/ctm_bufm_formal.sv --top ctm_bufm_formal
race: read_slang -D SYNTHESIS -I rtl/common rtl/formal/ctm_cfg_pkg_formal.sv rtl/pkg/ctm_pkg.sv rtl/formal/ctm_bufm_pkg_formal.sv rtl/common/ctm_fifo.sv rtl/common/ctm_ram_1r1w.sv rtl/bufm/ctm_bufm_bitmap.sv rtl/bufm/ctm_bufm_chan.sv rtl/bufm/ctm_bufm_pick.sv rtl/bufm/ctm_bufm.sv rtl/formal/ctm_bufm_formal.sv --top ctm_bufm_formal -G NoTakeRace=0
prep -top ctm_bufm_formal
pdr: memory_map

[files]
rtl/common/ctm_assert.svh ../../rtl/common/ctm_assert.svh
rtl/common/ctm_fifo.sv ../../rtl/common/ctm_fifo.sv
rtl/common/ctm_ram_1r1w.sv ../../rtl/common/ctm_ram_1r1w.sv
rtl/pkg/ctm_pkg.sv ../gen/ctm_pkg_formal.sv
rtl/bufm/ctm_bufm_bitmap.sv ../../rtl/bufm/ctm_bufm_bitmap.sv
rtl/bufm/ctm_bufm_chan.sv ../../rtl/bufm/ctm_bufm_chan.sv
rtl/bufm/ctm_bufm_pick.sv ../../rtl/bufm/ctm_bufm_pick.sv
rtl/bufm/ctm_bufm.sv ../../rtl/bufm/ctm_bufm.sv
rtl/formal/ctm_cfg_pkg_formal.sv ../ctm_cfg_pkg_formal.sv
rtl/formal/ctm_bufm_pkg_formal.sv ../ctm_bufm_pkg_formal.sv
rtl/formal/ctm_bufm_formal.sv ctm_bufm_formal.sv
