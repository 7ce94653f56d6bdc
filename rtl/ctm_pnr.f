+incdir+common
pkg/ctm_cfg_pkg_pnr.sv
pkg/ctm_pkg.sv
-F common/common.f
-F units.f
top/ctm_top_d.sv
