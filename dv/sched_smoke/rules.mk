# Scheduler smoke test
SCHED_SMOKE_DIR := $(BUILD)/sched_smoke
SCHED_SMOKE_JOBS ?= 4
SCHED_SMOKE_SRC := rtl/pkg/lk_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/pc/lk_sched_pkg.sv rtl/pc/lk_timing.sv \
  rtl/pc/lk_sched_entry.sv rtl/pc/lk_sched_age.sv rtl/pc/lk_sched_enq.sv rtl/pc/lk_sched_hazard.sv \
  rtl/pc/lk_sched_bank.sv rtl/pc/lk_sched_dir.sv rtl/pc/lk_sched_select.sv rtl/pc/lk_sched_pick.sv \
  rtl/pc/lk_sched.sv dv/sched_smoke/sched_smoke_tb.sv

TEST_TARGETS += test-sched-smoke

.PHONY: test-sched-smoke test-sched-smoke-build

test-sched-smoke-build: $(SCHED_SMOKE_DIR)/Vsched_smoke_tb
test-sched-smoke: $(SCHED_SMOKE_DIR)/Vsched_smoke_tb
	@$(SCHED_SMOKE_DIR)/Vsched_smoke_tb

$(SCHED_SMOKE_DIR)/Vsched_smoke_tb: $(SCHED_SMOKE_SRC) dv/sched_smoke/sched_smoke.cpp rtl/common/lk_assert.svh
	@mkdir -p $(SCHED_SMOKE_DIR)
	@echo "sched_smoke: building"
	@$(VERILATOR) --cc --exe --build -j $(SCHED_SMOKE_JOBS) --output-split 20000 $(BENCH_CXX_OPT) \
	  --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_OPT) +incdir+rtl/common --top-module sched_smoke_tb \
	  -Mdir $(SCHED_SMOKE_DIR) -o Vsched_smoke_tb $(SCHED_SMOKE_SRC) \
	  $(CURDIR)/dv/sched_smoke/sched_smoke.cpp >$(SCHED_SMOKE_DIR)/build.log 2>&1 \
	  || { tail -40 $(SCHED_SMOKE_DIR)/build.log; exit 1; }
