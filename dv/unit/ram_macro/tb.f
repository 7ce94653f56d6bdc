+define+CTM_RAM_MACROS
+incdir+../../../rtl/common
../../../rtl/common/ctm_ram_macro_pkg.sv
../../../rtl/common/ctm_ram_tiles.sv
../../../rtl/common/ctm_ram_1r1w.sv
../../../rtl/common/ctm_ram_1rw.sv
-y ../../../syn/models
+libext+.v
tb_ram_macro_1r1w.sv
tb_ram_macro_1rw.sv
tb_ram_macro.sv
