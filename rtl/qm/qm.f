ctm_qm_pkg.sv
ctm_qm_enq_pkg.sv
ctm_qm_link_bank.sv
ctm_qm_fix_queue.sv
ctm_qm_link.sv
ctm_qm_tail_epoch.sv
ctm_qm_tail.sv
ctm_qm_enq_fifo.sv
ctm_qm_enq_calc.sv
ctm_qm_enq_step.sv
ctm_qm_enq.sv
ctm_qm_cause_merge.sv
ctm_qm.sv
ctm_qm_deq_pkg.sv
ctm_qm_charge_table.sv
ctm_qm_deq_ram.sv
ctm_qm_deq_count.sv
ctm_qm_deq_expand.sv
ctm_qm_deq_bl.sv
ctm_qm_deq_lookup.sv
ctm_qm_deq_link.sv
ctm_qm_deq_load.sv
ctm_qm_deq_exec.sv
ctm_qm_deq_err.sv
ctm_qm_deq.sv
