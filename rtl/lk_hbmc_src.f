+incdir+rtl/common
rtl/pkg/lk_pkg.sv
rtl/ecc/lk_ols_h_pkg.sv
rtl/ecc/lk_cbcache_pkg.sv
rtl/front/lk_axi_pkg.sv
rtl/pc/lk_sched_pkg.sv
rtl/ras/lk_ras_pkg.sv
rtl/ras/lk_defect_pkg.sv
rtl/ras/lk_ras_suspect_pkg.sv
rtl/ras/lk_march_pkg.sv
rtl/common/lk_icg.sv
rtl/common/lk_ram_1r1w.sv
rtl/common/lk_sync_reset.sv
rtl/ecc/lk_cbcache.sv
rtl/ecc/lk_cbcache_array.sv
rtl/ecc/lk_ols_codec.sv
rtl/ecc/lk_ols_dec.sv
rtl/ecc/lk_ols_enc.sv
rtl/ecc/lk_ols_parity.sv
rtl/ecc/lk_ols_popcount.sv
rtl/ecc/lk_ols_route_table.sv
rtl/ecc/lk_ols_switch.sv
rtl/front/lk_addr_map.sv
rtl/front/lk_axi_alloc.sv
rtl/front/lk_axi_fifo.sv
rtl/front/lk_axi_order.sv
rtl/front/lk_axi_port.sv
rtl/front/lk_axi_rd_split.sv
rtl/front/lk_axi_rob.sv
rtl/front/lk_axi_wr_data.sv
rtl/front/lk_axi_wr_resp.sv
rtl/front/lk_rr_arb.sv
rtl/front/lk_xbar.sv
rtl/front/lk_xbar_islip.sv
rtl/front/lk_xbar_spill.sv
rtl/front/lk_xbar_voq.sv
rtl/pc/lk_pc.sv
rtl/pc/lk_pc_apply.sv
rtl/pc/lk_pc_ccol.sv
rtl/pc/lk_pc_check.sv
rtl/pc/lk_pc_col.sv
rtl/pc/lk_pc_host_in.sv
rtl/pc/lk_pc_merge.sv
rtl/pc/lk_pc_pool.sv
rtl/pc/lk_pc_rd.sv
rtl/pc/lk_pc_row.sv
rtl/pc/lk_pc_slot.sv
rtl/pc/lk_pc_wds.sv
rtl/pc/lk_phy_if.sv
rtl/pc/lk_power.sv
rtl/pc/lk_refresh.sv
rtl/pc/lk_sched.sv
rtl/pc/lk_sched_age.sv
rtl/pc/lk_sched_bank.sv
rtl/pc/lk_sched_dir.sv
rtl/pc/lk_sched_enq.sv
rtl/pc/lk_sched_entry.sv
rtl/pc/lk_sched_hazard.sv
rtl/pc/lk_sched_pick.sv
rtl/pc/lk_sched_select.sv
rtl/pc/lk_timing.sv
rtl/ras/lk_defect.sv
rtl/ras/lk_defect_assign.sv
rtl/ras/lk_defect_boot.sv
rtl/ras/lk_defect_core.sv
rtl/ras/lk_defect_profiles.sv
rtl/ras/lk_defect_regs.sv
rtl/ras/lk_defect_regs_decode.sv
rtl/ras/lk_defect_store.sv
rtl/ras/lk_defect_fill.sv
rtl/ras/lk_defect_pool.sv
rtl/ras/lk_defect_check.sv
rtl/ras/lk_defect_list.sv
rtl/ras/lk_defect_online.sv
rtl/ras/lk_defect_score.sv
rtl/ras/lk_defect_select.sv
rtl/ras/lk_defect_march.sv
rtl/ras/lk_defect_march_encode.sv
rtl/ras/lk_defect_march_store.sv
rtl/ras/lk_defect_xfer.sv
rtl/ras/lk_ras.sv
rtl/ras/lk_ras_suspect.sv
rtl/ras/lk_ras_suspect_extract.sv
rtl/ras/lk_ras_suspect_pc.sv
rtl/ras/lk_ras_log.sv
rtl/ras/lk_ras_scrub.sv
rtl/ras/lk_ras_migrate.sv
rtl/top/lk_csr.sv
rtl/top/lk_hbmc.sv
