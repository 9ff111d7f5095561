+incdir+../../../rtl/include
-F ../../../rtl/common.f
-F ../../../rtl/macro_models.f
-F ../../../rtl/rng.f
tb_rng_drift.sv
