--timescale 1ns/1ps
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/up.f
../../checkers/eld_up_checker.sv
tb_up_pack.sv
