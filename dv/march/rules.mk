# March engine testbench
MARCH_DIR  := $(BUILD)/march
MARCH_RTL  := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/ras/lk_ras_pkg.sv rtl/ras/lk_defect_pkg.sv \
  rtl/ras/lk_march_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/ras/lk_defect_march_encode.sv \
  rtl/ras/lk_defect_march_store.sv rtl/ras/lk_defect_march.sv rtl/ras/lk_defect_fill.sv \
  dv/march/tb_march_top.sv
MARCH_CXX  := dv/march/tb_march.cpp dv/model/defect_map.cpp dv/model/ols_select.cpp dv/model/ols_codec.cpp
MARCH_DEPS := $(MARCH_RTL) $(MARCH_CXX) $(wildcard dv/model/*.h) rtl/common/lk_assert.svh
MARCH_SEED ?= 1

TEST_TARGETS += test-march
.PHONY: test-march test-march-build

test-march-build: $(MARCH_DIR)/Vtb_march_top

$(MARCH_DIR)/Vtb_march_top: $(MARCH_DEPS)
	@mkdir -p $(@D)
	@echo "march: building the march engine testbench in $(@D)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/common --top-module tb_march_top \
	  -Mdir $(@D) -o Vtb_march_top $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" \
	  $(MARCH_RTL) $(abspath $(MARCH_CXX)) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Run with a fixed seed and keep the log beside the binary
test-march: test-march-build
	@set -o pipefail; $(MARCH_DIR)/Vtb_march_top --seed $(MARCH_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(MARCH_SEED) 2>&1 | tee $(MARCH_DIR)/run.log
