--timescale 1ns/1ps
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/up.f
tb_up_pack.sv
