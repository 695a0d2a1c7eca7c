-f rtl/lk_hbmc_src.f
-GNUM_PORTS=8
-GNUM_PCS=8
