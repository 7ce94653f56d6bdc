../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/ing/ing.f
-F ../../../rtl/wr/wr.f
../../../rtl/egr/ctm_egr_poison.sv
tb_ingwr_pkg.sv
tb_ingwr_mem.sv
tb_ingwr.sv
