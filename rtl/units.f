-F ing/ing.f
-F adm/adm.f
-F bufm/bufm.f
-F qm/qm.f
-F wr/wr.f
-F sch/sch.f
-F rd/rd.f
-F egr/egr.f
-F csr/csr.f
-F ras/ras.f
-F cnt/cnt.f
core/ctm_core_rd_mux.sv
core/ctm_core.sv
