+incdir+../../../rtl/common
../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/qm/ctm_qm_pkg.sv
../../../rtl/qm/ctm_qm_enq_pkg.sv
../../../rtl/qm/ctm_qm_link_bank.sv
../../../rtl/qm/ctm_qm_link.sv
../../../rtl/qm/ctm_qm_tail_epoch.sv
../../../rtl/qm/ctm_qm_tail.sv
../../../rtl/qm/ctm_qm_enq_fifo.sv
../../../rtl/qm/ctm_qm_enq_calc.sv
../../../rtl/qm/ctm_qm_enq_step.sv
../../../rtl/qm/ctm_qm_enq.sv
tb_qm_enq_lvt.sv
tb_qm_enq.sv
