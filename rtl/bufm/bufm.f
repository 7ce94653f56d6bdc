ctm_bufm_pkg.sv
ctm_bufm_bitmap.sv
ctm_bufm_local.sv
ctm_bufm_marks.sv
ctm_bufm_repair.sv
ctm_bufm_chan.sv
ctm_bufm_pick.sv
ctm_bufm_stack.sv
ctm_bufm_events.sv
ctm_bufm_audit.sv
ctm_bufm.sv
