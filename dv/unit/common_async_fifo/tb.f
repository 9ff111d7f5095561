--timescale 1ns/1ps
-F ../../../rtl/common.f
../../checkers/eld_common_checkers.sv
../../checkers/eld_async_fifo_order_checker.sv
tb_common_async_fifo.sv
