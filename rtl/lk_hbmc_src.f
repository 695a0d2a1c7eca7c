+incdir+rtl/common
rtl/pkg/lk_pkg.sv
rtl/common/lk_ram_1r1w.sv
rtl/common/lk_sync_reset.sv
rtl/common/lk_icg.sv
rtl/ecc/lk_ols_codec.sv
rtl/ecc/lk_cbcache.sv
rtl/front/lk_addr_map.sv
rtl/front/lk_axi_port.sv
rtl/front/lk_xbar.sv
rtl/pc/lk_timing.sv
rtl/pc/lk_sched.sv
rtl/pc/lk_refresh.sv
rtl/pc/lk_power.sv
rtl/pc/lk_phy_if.sv
rtl/pc/lk_pc.sv
rtl/ras/lk_defect.sv
rtl/ras/lk_ras.sv
rtl/top/lk_csr.sv
rtl/top/lk_hbmc.sv
