--timescale 1ns/1ps
+incdir+../../../rtl/include
+incdir+../../checkers
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/sup.f
../../checkers/eld_common_checkers.sv
../../checkers/eld_sup_checker.sv
../sup_lane/tb_sup_lane.sv
tb_sup_lane_pend.sv
