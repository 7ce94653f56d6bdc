+incdir+../../../rtl/common
../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/bufm/bufm.f
tb_bufm_repair.sv
