+define+TB_RD_D
+incdir+../../../rtl/common
../../../rtl/pkg/ctm_cfg_pkg_d.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/rd/rd.f
../rd/tb_rd.sv
