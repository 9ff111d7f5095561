--timescale 1ns/1ps
-F ../../../rtl/frame_core.f
+incdir+../../../rtl/include
tb_frame_core.sv
