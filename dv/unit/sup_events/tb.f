--timescale 1ns/1ps
+incdir+../../../rtl/include
-F ../../../rtl/common.f
../../../rtl/sup/eld_sup_events.v
tb_sup_events.sv
