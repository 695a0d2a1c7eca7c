# Pseudo-channel benches: refresh, power, PHY interface, timing, and the whole PC
PC_SMOKE_BUILD := $(BUILD)/pc_smoke
PC_SMOKE_VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique --x-initial unique \
  $(VERILATOR_OPT) $(BENCH_STABLE_OPT) +incdir+rtl/common +incdir+dv/pc_smoke $(BENCH_CXX_OPT)
PC_SMOKE_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7 $(if $(filter 1,$(LK_STOP_ON_FAIL)),+stop_on_fail)
PC_SMOKE_BENCHES := refresh power phy_if pc timing

PC_SMOKE_SRC_refresh := rtl/pkg/lk_pkg.sv rtl/pc/lk_refresh.sv dv/pc_smoke/tb_refresh.sv
PC_SMOKE_SRC_power := rtl/pkg/lk_pkg.sv rtl/pc/lk_power.sv dv/pc_smoke/tb_power.sv
PC_SMOKE_SRC_phy_if := rtl/pkg/lk_pkg.sv rtl/pc/lk_phy_if.sv dv/pc_smoke/tb_phy_if.sv
PC_SMOKE_SRC_timing := rtl/pkg/lk_pkg.sv rtl/pc/lk_sched_pkg.sv rtl/pc/lk_timing.sv dv/pc_smoke/tb_timing.sv
PC_SMOKE_SRC_pc := rtl/pkg/lk_pkg.sv rtl/pc/lk_sched_pkg.sv $(wildcard rtl/ecc/lk_ols*_pkg.sv) \
  rtl/ecc/lk_cbcache_pkg.sv rtl/common/lk_ram_1r1w.sv $(filter-out %_pkg.sv,$(wildcard rtl/ecc/lk_ols*.sv)) \
  rtl/ecc/lk_cbcache_array.sv rtl/ecc/lk_cbcache.sv rtl/pc/lk_timing.sv \
  $(filter-out %_pkg.sv,$(wildcard rtl/pc/lk_sched*.sv)) rtl/pc/lk_refresh.sv rtl/pc/lk_power.sv \
  rtl/pc/lk_phy_if.sv rtl/pc/lk_pc_host_in.sv rtl/pc/lk_pc_wds.sv rtl/pc/lk_pc_merge.sv \
  rtl/pc/lk_pc_col.sv rtl/pc/lk_pc_rd.sv rtl/pc/lk_pc_pool.sv rtl/pc/lk_pc_apply.sv \
  rtl/pc/lk_pc_ccol.sv rtl/pc/lk_pc_slot.sv rtl/pc/lk_pc_check.sv rtl/pc/lk_pc_row.sv rtl/pc/lk_pc.sv \
  dv/pc_smoke/tb_pc.sv

TEST_TARGETS += test-pc-smoke
PC_SMOKE_BINS := $(foreach b,$(PC_SMOKE_BENCHES),$(PC_SMOKE_BUILD)/$(b)/tb_$(b))

.PHONY: test-pc-smoke test-pc-smoke-build
test-pc-smoke-build: $(PC_SMOKE_BINS)

# Build one bench; a failed build stops the target, so a mutant that does not build is never a kill
define pc_smoke_bench
$(PC_SMOKE_BUILD)/$(1)/tb_$(1): $(PC_SMOKE_SRC_$(1)) dv/pc_smoke/tb_dram.svh dv/pc_smoke/tb_util.svh rtl/common/lk_assert.svh
	@mkdir -p $$(@D)
	@echo "pc_smoke: building tb_$(1) in $$(@D)"
	@$$(VERILATOR) $(PC_SMOKE_VFLAGS) --top-module tb_$(1) -Mdir $$(@D) -o tb_$(1) $(PC_SMOKE_SRC_$(1)) \
	  > $$(@D)/build.log 2>&1 || { tail -n 30 $$(@D)/build.log; echo "pc_smoke: tb_$(1) failed to build"; exit 1; }
endef
$(foreach b,$(PC_SMOKE_BENCHES),$(eval $(call pc_smoke_bench,$(b))))

test-pc-smoke: test-pc-smoke-build
	@pass=0; fail=0; \
	for b in $(PC_SMOKE_BENCHES); do \
	  dir=$(PC_SMOKE_BUILD)/$$b; \
	  echo "pc_smoke: running tb_$$b"; \
	  if $$dir/tb_$$b $(PC_SMOKE_RUN_ARGS) 2>&1 | tee $$dir/run.log && \
	      grep -qE '^[0-9]+ passed, 0 failed$$' $$dir/run.log; then \
	    pass=$$((pass+1)); \
	  else \
	    echo "pc_smoke: tb_$$b failed"; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
