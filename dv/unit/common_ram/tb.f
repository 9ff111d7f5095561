--timescale 1ns/1ps
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
tb_common_ram.sv
