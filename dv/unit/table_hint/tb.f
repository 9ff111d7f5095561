--timescale 1ns/1ps
+incdir+../../../rtl/include
+incdir+../include
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/table.f
../../checkers/eld_table_checker.sv
tb_table_hint.sv
