--timescale 1ns/1ps
+incdir+../../../rtl/include
+incdir+../../checkers
-F ../../../rtl/common.f
-F ../../../rtl/hint.f
../../checkers/eld_hint_checker.sv
tb_hint_admit.sv
