+incdir+../../../rtl/common
../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/adm/ctm_adm_pkg.sv
../../../rtl/bufm/ctm_bufm_pkg.sv
-F ../../../rtl/qm/qm.f
../../../rtl/ras/ctm_ras_scrub.sv
tb_qm_enq_lvt.sv
tb_qm_enq_top.sv
tb_qm_enq.sv
