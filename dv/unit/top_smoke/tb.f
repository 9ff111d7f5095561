--timescale 1ns/1ps
-F ../../../rtl/eld_top.f
-F ../../../rtl/macro_models.f
-F ../../checkers.f
tb_top_smoke.sv
