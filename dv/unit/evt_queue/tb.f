+incdir+../../../rtl/common
../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
tb_evt_queue_case.sv
tb_evt_queue.sv
