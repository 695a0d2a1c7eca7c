-f rtl/lk_hbmc_src.f
-GNUM_PORTS=2
-GNUM_PCS=2
