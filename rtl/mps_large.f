-f rtl/mps_rtl.f
-GNUM_PORTS=64
-GNUM_SEARCHERS=8
-GNUM_CELLS=1024
