--timescale 1ns/1ps
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/up.f
-F ../../../rtl/frame_core.f
../../checkers/eld_common_checkers.sv
../../checkers/eld_up_checker.sv
tb_up_input.sv
