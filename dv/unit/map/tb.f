+incdir+../../../rtl/include
+incdir+../../checkers
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/map.f
../../checkers/eld_map_checker.sv
../../checkers/eld_map_layout_checker.sv
tb_map.sv
