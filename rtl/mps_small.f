-f rtl/mps_rtl.f
-GNUM_PORTS=16
-GNUM_SEARCHERS=4
-GNUM_CELLS=512
