../../../rtl/pkg/ctm_cfg_pkg_s.sv
../../../rtl/pkg/ctm_pkg.sv
-F ../../../rtl/common/common.f
../../../rtl/qm/ctm_qm_pkg.sv
../../../rtl/qm/ctm_qm_deq_pkg.sv
../../../rtl/qm/ctm_qm_charge_table.sv
../../../rtl/qm/ctm_qm_deq_ram.sv
../../../rtl/qm/ctm_qm_deq_count.sv
../../../rtl/qm/ctm_qm_deq_expand.sv
../../../rtl/qm/ctm_qm_deq_bl.sv
../../../rtl/qm/ctm_qm_fix_queue.sv
../../../rtl/qm/ctm_qm_deq_lookup.sv
../../../rtl/qm/ctm_qm_deq_link.sv
../../../rtl/qm/ctm_qm_deq_load.sv
../../../rtl/qm/ctm_qm_deq_exec.sv
../../../rtl/qm/ctm_qm_deq_err.sv
../../../rtl/qm/ctm_qm_deq.sv
tb_qm_deq.sv
