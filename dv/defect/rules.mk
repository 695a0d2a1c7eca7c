# Defect unit against the C++ selector and the march model
DEFECT_DIR  := $(BUILD)/defect
DEFECT_RTL  := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/ras/lk_ras_pkg.sv rtl/ras/lk_defect_pkg.sv \
  rtl/common/lk_ram_1r1w.sv rtl/ecc/lk_ols_parity.sv rtl/ecc/lk_ols_popcount.sv rtl/ecc/lk_ols_switch.sv \
  rtl/ecc/lk_ols_enc.sv rtl/ecc/lk_ols_dec.sv rtl/ras/lk_defect_check.sv rtl/ras/lk_defect_score.sv \
  rtl/ras/lk_march_pkg.sv rtl/ras/lk_defect_select.sv rtl/ras/lk_defect_list.sv \
  rtl/ras/lk_defect_xfer.sv rtl/ras/lk_defect_online.sv \
  rtl/ras/lk_defect_march_encode.sv rtl/ras/lk_defect_march_store.sv rtl/ras/lk_defect_march.sv \
  rtl/ras/lk_defect_pool.sv rtl/ras/lk_defect_assign.sv rtl/ras/lk_defect_fill.sv \
  rtl/ras/lk_defect_boot.sv rtl/ras/lk_defect_store.sv rtl/ras/lk_defect_core.sv rtl/ras/lk_defect_profiles.sv \
  rtl/ras/lk_defect_regs.sv rtl/ras/lk_defect_regs_decode.sv rtl/ras/lk_defect.sv \
  dv/defect/tb_defect_top.sv
DEFECT_CXX  := dv/defect/tb_defect.cpp dv/model/ols_select.cpp dv/model/defect_map.cpp \
  dv/model/ols_codec.cpp
DEFECT_DEPS := $(DEFECT_RTL) $(DEFECT_CXX) $(wildcard dv/model/*.h) sw/lk_hbmc_regs.h \
  rtl/common/lk_assert.svh

# The spec's fold limit, and a limit of 2 that short lists overflow
DEFECT_LIMITS := 16 2

TEST_TARGETS += test-defect
.PHONY: test-defect test-defect-build lint-defect

test-defect-build: $(foreach n,$(DEFECT_LIMITS),$(DEFECT_DIR)/fold$(n)/Vtb_defect_top)

# Give the fold limit to the bench through a wrapper file, so that both builds compile every other file
# with the same flags and the second finds them in the compiler cache
$(DEFECT_DIR)/fold2/Vtb_defect_top: | $(DEFECT_DIR)/fold16/Vtb_defect_top

$(DEFECT_DIR)/fold%/Vtb_defect_top: $(DEFECT_DEPS)
	@mkdir -p $(@D)
	@echo "defect: building the defect unit testbench with fold limit $* in $(@D)"
	@printf '#define TB_FOLD_LIMIT %s\n#include "%s"\n' $* $(abspath dv/defect/tb_defect.cpp) > $(@D)/tb_defect_fold.cpp
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/common --top-module tb_defect_top -GNUM_PCS=2 \
	  -GFOLD_LIMIT=$* -Mdir $(@D) -o Vtb_defect_top \
	  $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR) -I$(CURDIR)/dv/model" \
	  $(DEFECT_RTL) $(abspath $(@D)/tb_defect_fold.cpp $(filter-out dv/defect/tb_defect.cpp,$(DEFECT_CXX))) \
	  >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Run the short fold limit and the three parts of the spec's limit side by side, because the whole-region
# boot alone simulates for several minutes, then add up their results
DEFECT_RUNS := fold2:all fold16:select fold16:boot fold16:duration

test-defect: test-defect-build
	@for run in $(DEFECT_RUNS); do \
	  build=$${run%%:*}; part=$${run##*:}; log=$(DEFECT_DIR)/$$build/run-$$part.log; \
	  echo "defect: running $$build, part $$part"; \
	  if [ $$part = all ]; then args=; else args="--part $$part"; fi; \
	  { $(DEFECT_DIR)/$$build/Vtb_defect_top $$args +verilator+rand+reset+2 > $$log 2>&1; \
	    echo $$? > $$log.status; } & \
	done; wait; \
	status=0; passed=0; failed=0; \
	for run in $(DEFECT_RUNS); do \
	  build=$${run%%:*}; part=$${run##*:}; log=$(DEFECT_DIR)/$$build/run-$$part.log; \
	  cat $$log; \
	  line=$$(grep -E '^defect: [0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
	  if [ -z "$$line" ] || [ "$$(cat $$log.status)" != 0 ]; then status=1; fi; \
	  passed=$$((passed + $$(echo "$$line" | sed -E 's/^defect: ([0-9]+) passed.*/\1/;t;s/.*/0/'))); \
	  failed=$$((failed + $$(echo "$$line" | sed -E 's/^defect: [0-9]+ passed, ([0-9]+) failed.*/\1/;t;s/.*/1/'))); \
	done; \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "defect: $$passed passed, $$failed failed"; exit $$status

# Lint the engine as its own top, beside the whole-design lint
SELECT_RTL  := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/ras/lk_defect_pkg.sv \
  rtl/ras/lk_defect_check.sv rtl/ras/lk_defect_score.sv rtl/ras/lk_defect_select.sv

lint-defect:
	@echo "lint: verilator -Wall, lk_defect_select"
	@$(VERILATOR) --lint-only -Wall +incdir+rtl/common --top-module lk_defect_select rtl/lint.vlt \
	  $(SELECT_RTL)
	@echo "lint: slang, lk_defect_select"
	@slang -q --top lk_defect_select +incdir+rtl/common $(SELECT_RTL)
	@echo "lint: clean"
