+incdir+include
-F common.f
-F regs.f
-F err.f
-F frame_core.f
-F up.f
-F table.f
-F dba.f
-F map.f
-F sup.f
-F ingest.f
-F rng.f
-F hint.f
top/eld_top.v
