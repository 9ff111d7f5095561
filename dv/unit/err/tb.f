--timescale 1ns/1ps
-F ../../../rtl/err.f
+incdir+../../../rtl/include
../../checkers/eld_err_checker.sv
../../checkers/eld_err_clear_checker.sv
tb_err.sv
