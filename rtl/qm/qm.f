ctm_qm_pkg.sv
ctm_qm.sv
ctm_qm_deq_pkg.sv
ctm_qm_charge_table.sv
ctm_qm_deq_ram.sv
ctm_qm_deq_expand.sv
ctm_qm_deq_bl.sv
ctm_qm_deq_exec.sv
ctm_qm_deq.sv
