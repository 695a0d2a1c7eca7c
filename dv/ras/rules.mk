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
	  -Mdir $(@D) -o Vlk_ras_suspect $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model" \
	  $(RAS_RTL) $(abspath $(RAS_CXX)) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-ras-suspect: test-ras-suspect-build
	@set -o pipefail; $(RAS_DIR)/Vlk_ras_suspect +verilator+rand+reset+2 2>&1 | tee $(RAS_DIR)/run.log

# Online migration testbench, driving lk_ras as the PCs and the defect unit would
MIGR_DIR  := $(BUILD)/ras_migrate
MIGR_RTL  := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/ras/lk_ras_pkg.sv rtl/ras/lk_defect_pkg.sv \
  rtl/ras/lk_ras_suspect_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/ras/lk_ras_suspect_extract.sv \
  rtl/ras/lk_ras_suspect_pc.sv rtl/ras/lk_ras_suspect.sv rtl/ras/lk_ras_log.sv rtl/ras/lk_ras_scrub.sv \
  rtl/ras/lk_ras_migrate.sv rtl/ras/lk_ras.sv
MIGR_CXX  := dv/ras/tb_ras_migrate.cpp
MIGR_DEPS := $(MIGR_RTL) $(MIGR_CXX) rtl/common/lk_assert.svh

TEST_TARGETS += test-ras-migrate
.PHONY: test-ras-migrate test-ras-migrate-build

test-ras-migrate-build: $(MIGR_DIR)/Vlk_ras

$(MIGR_DIR)/Vlk_ras: $(MIGR_DEPS)
	@mkdir -p $(@D)
	@echo "ras-migrate: building the migration testbench in $(@D)"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/common --top-module lk_ras -GNUM_PCS=2 \
	  -Mdir $(@D) -o Vlk_ras --output-groups 0 -CFLAGS "-O1 -std=c++17" \
	  $(MIGR_RTL) $(abspath $(MIGR_CXX)) >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

test-ras-migrate: test-ras-migrate-build
	@set -o pipefail; $(MIGR_DIR)/Vlk_ras +verilator+rand+reset+2 2>&1 | tee $(MIGR_DIR)/run.log
