--timescale 1ns/1ps
+incdir+../../../rtl/include
-F ../../../rtl/ingest.f
../../checkers/eld_ingest_checker.sv
tb_ingest_order.sv
tb_ingest_rotation.sv
tb_ingest.sv
