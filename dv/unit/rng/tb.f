--timescale 1ns/1ps
+incdir+../../../rtl/include
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/rng.f
../../checkers/eld_rng_checker.sv
tb_rng.sv
