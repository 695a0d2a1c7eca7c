# Scheduler unit testbench
SCHED_DIR  := $(BUILD)/sched
SCHED_RTL  := rtl/pkg/lk_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/pc/lk_sched_pkg.sv \
  $(filter-out rtl/pc/lk_sched_pkg.sv,$(wildcard rtl/pc/lk_sched*.sv)) rtl/pc/lk_timing.sv \
  dv/sched/tb_sched_top.sv
SCHED_CXX  := dv/sched/tb_sched.cpp dv/tb/timing_check.cpp dv/tb/fcov.cpp
SCHED_DEPS := $(SCHED_RTL) $(SCHED_CXX) $(wildcard dv/sched/*.h) dv/tb/timing_check.h dv/tb/fcov.h dv/tb/common.h \
  rtl/common/lk_assert.svh
SCHED_SEED ?= 1

TEST_TARGETS += test-sched
.PHONY: test-sched test-sched-build

test-sched-build: $(SCHED_DIR)/Vtb_sched_top

$(SCHED_DIR)/Vtb_sched_top: $(SCHED_DEPS)
	@mkdir -p $(@D)
	@echo "sched: building the scheduler testbench in $(@D)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_OPT) $(BENCH_STABLE_OPT) +incdir+rtl/common --top-module tb_sched_top \
	  -Mdir $(@D) -o Vtb_sched_top $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/sched -I$(CURDIR)/dv/tb" \
	  $(SCHED_RTL) $(abspath $(SCHED_CXX)) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Run with a fixed seed and keep the log beside the binary
test-sched: test-sched-build
	@set -o pipefail; $(SCHED_DIR)/Vtb_sched_top --seed $(SCHED_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(SCHED_SEED) 2>&1 | tee $(SCHED_DIR)/run.log
