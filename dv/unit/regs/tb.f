--timescale 1ns/1ps
-F ../../../rtl/regs.f
+incdir+../../../rtl/include
../../checkers/eld_regs_checker.sv
tb_regs.sv
