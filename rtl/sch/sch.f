ctm_sch_pkg.sv
ctm_sch_ecc_ram.sv
ctm_sch_err.sv
ctm_sch_list.sv
ctm_sch_inflight.sv
ctm_sch_bank.sv
ctm_sch_shaper.sv
ctm_sch_release.sv
ctm_sch_cap.sv
ctm_sch_issue.sv
ctm_sch_cor.sv
ctm_sch_arb.sv
ctm_sch_dispatch.sv
ctm_sch_requeue.sv
ctm_sch_rsp.sv
ctm_sch_backlog.sv
ctm_sch_pipe.sv
ctm_sch.sv
