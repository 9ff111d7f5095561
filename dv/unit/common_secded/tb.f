--timescale 1ns/1ps
-F ../../../rtl/common.f
tb_common_secded.sv
