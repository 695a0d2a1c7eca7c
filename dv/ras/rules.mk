# Persistent-error detection unit testbench
RAS_DIR  := $(BUILD)/ras
RAS_RTL  := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/ras/lk_ras_pkg.sv rtl/ras/lk_defect_pkg.sv \
  rtl/ras/lk_ras_suspect_pkg.sv rtl/ras/lk_ras_suspect_extract.sv rtl/ras/lk_ras_suspect_pc.sv \
  rtl/ras/lk_ras_suspect.sv
RAS_CXX  := dv/ras/tb_ras_suspect.cpp dv/model/ols_codec.cpp
RAS_DEPS := $(RAS_RTL) $(RAS_CXX) dv/model/ols_codec.h dv/tb/common.h rtl/common/lk_assert.svh

TEST_TARGETS += test-ras-suspect
.PHONY: test-ras-suspect test-ras-suspect-build

test-ras-suspect-build: $(RAS_DIR)/Vlk_ras_suspect

$(RAS_DIR)/Vlk_ras_suspect: $(RAS_DEPS)
	@mkdir -p $(@D)
	@echo "ras-suspect: building the persistent-error testbench in $(@D)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/common --top-module lk_ras_suspect -GNUM_PCS=2 \
	  -Mdir $(@D) -o Vlk_ras_suspect -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model" \
	  $(RAS_RTL) $(abspath $(RAS_CXX)) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-ras-suspect: test-ras-suspect-build
	@set -o pipefail; $(RAS_DIR)/Vlk_ras_suspect +verilator+rand+reset+2 2>&1 | tee $(RAS_DIR)/run.log
