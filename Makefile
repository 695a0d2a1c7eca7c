# Lockhart-HBMC build and test
SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
FULL_F      := rtl/lk_hbmc_full.f
REDUCED_F   := rtl/lk_hbmc_reduced.f
VFLAGS      := -Wall -Wno-fatal --top-module lk_hbmc
export TMPDIR ?= /tmp

.PHONY: all lint test elab model synth pnr mutants clean
all: lint test elab

TEST_TARGETS :=
include $(wildcard dv/*/rules.mk)

lint:
	@echo "lint: verilator -Wall, full build"
	@$(VERILATOR) --lint-only -Wall --top-module lk_hbmc rtl/lint.vlt -f $(FULL_F)
	@echo "lint: verilator -Wall, reduced build"
	@$(VERILATOR) --lint-only -Wall --top-module lk_hbmc rtl/lint.vlt -f $(REDUCED_F)
	@echo "lint: slang, full build"
	@slang -q --top lk_hbmc -f $(FULL_F)
	@echo "lint: slang, reduced build"
	@slang -q --top lk_hbmc -f $(REDUCED_F)
	@echo "lint: clean"

# Unit tests run four at a time, then the top-level testbenches are built, because the full build alone
# needs several GB. The top-level tests then run together inside tb-run, and each test target afterwards
# only reports its stored result.
TEST_JOBS ?= 4
UNIT_TARGETS := $(filter-out tb-%,$(TEST_TARGETS))
TB_REPORTS := $(filter-out tb-build tb-selftest tb-run,$(filter tb-%,$(TEST_TARGETS)))

test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@echo "test: $(words $(TEST_TARGETS)) targets"
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(addprefix run-,$(UNIT_TARGETS)) || true
	@$(MAKE) --no-print-directory -k $(addprefix run-,$(filter tb-build,$(TEST_TARGETS))) || true
	@$(MAKE) --no-print-directory -k $(addprefix run-,$(filter tb-selftest tb-run,$(TEST_TARGETS))) || true
	@$(MAKE) --no-print-directory -k $(addprefix run-,$(TB_REPORTS)) || true
	@dv/summarize.sh $(BUILD)/results $(TEST_TARGETS)

run-%:
	@echo "test: start $*"
	@if $(MAKE) --no-print-directory $* > $(BUILD)/results/$*.log 2>&1; \
	  then touch $(BUILD)/results/$*.pass; echo "test: done $*"; \
	  else touch $(BUILD)/results/$*.fail; echo "test: FAILED $*"; fi

# The full build is checked module by module, because flattening eight copies of every unit takes more
# memory than the machine has. The reduced build is flattened, so loops across modules are caught there.
elab:
	@mkdir -p $(BUILD)/elab
	@syn/elab_check.sh $(FULL_F) $(BUILD)/elab/full hierarchy
	@syn/elab_check.sh $(REDUCED_F) $(BUILD)/elab/reduced

model:
	@model/run $(BUILD)/model

clean:
	rm -rf $(BUILD)

mutants:
	@python3 dv/mutants/run.py --work $(abspath $(BUILD))/mutants

synth:
	@SYN_WORK=$(abspath $(BUILD))/syn syn/synth.sh $(FULL_F)
