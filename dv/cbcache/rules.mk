# Check-column cache unit testbench
CBCACHE_DIR  := $(BUILD)/cbcache
CBCACHE_RTL  := rtl/pkg/lk_pkg.sv rtl/ecc/lk_cbcache_pkg.sv rtl/common/lk_ram_1r1w.sv \
  rtl/ecc/lk_cbcache_array.sv rtl/ecc/lk_cbcache.sv
CBCACHE_CXX  := dv/cbcache/tb_cbcache.cpp
CBCACHE_DEPS := $(CBCACHE_RTL) $(CBCACHE_CXX) dv/tb/common.h rtl/common/lk_assert.svh

TEST_TARGETS += test-cbcache
.PHONY: test-cbcache test-cbcache-build

test-cbcache-build: $(CBCACHE_DIR)/Vlk_cbcache

$(CBCACHE_DIR)/Vlk_cbcache: $(CBCACHE_DEPS)
	@mkdir -p $(@D)
	@echo "cbcache: building the check-column cache testbench in $(@D)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/common --top-module lk_cbcache \
	  -Mdir $(@D) -o Vlk_cbcache $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/tb" \
	  $(CBCACHE_RTL) $(abspath $(CBCACHE_CXX)) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Run the fixed seeds and keep the log beside the binary
test-cbcache: test-cbcache-build
	@set -o pipefail; $(CBCACHE_DIR)/Vlk_cbcache +verilator+rand+reset+2 2>&1 | tee $(CBCACHE_DIR)/run.log
