../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/qm/ctm_qm_pkg.sv
../../../rtl/qm/ctm_qm_enq_pkg.sv
../../../rtl/bufm/ctm_bufm_pkg.sv
-F ../../../rtl/csr/csr.f
-F ../../../rtl/ras/ras.f
tb_csr.sv
