+define+TB_BUFM_RATE_D
+incdir+../../../rtl/common
../../../rtl/pkg/ctm_cfg_pkg_d.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/bufm/bufm.f
../bufm/tb_bufm.sv
