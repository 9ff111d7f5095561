--timescale 1ns/1ps
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
../../checkers/eld_common_checkers.sv
tb_common_fifo.sv
