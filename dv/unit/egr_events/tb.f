+define+TB_EGR_EVENTS
../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/egr/egr.f
../egr/tb_egr.sv
