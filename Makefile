# Lockhart-HBMC build and test
SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
FULL_F      := rtl/lk_hbmc_full.f
REDUCED_F   := rtl/lk_hbmc_reduced.f
LINT_JOBS   ?= 2
export TMPDIR ?= /tmp

# Turn off the DFG peephole rule that removes a select from the right side of a concatenation. Verilator
# applies it about 18 million times in each scheduler, which is more than half of the scheduler's
# conversion time.
VERILATOR_OPT := -fno-dfg-peephole-remove-sel-from-rhs-of-concat

.PHONY: all lint test elab model synth pnr mutants clean
all: lint test elab

TEST_TARGETS :=
include $(wildcard dv/*/rules.mk)

# The four lint runs are independent and run LINT_JOBS at a time. The full build is converted with one
# model per pseudo-channel, and the reduced build is linted flat, so paths through the PC ports are
# checked there.
LINT_STEPS := lint-verilator-full lint-verilator-reduced lint-slang-full lint-slang-reduced
.PHONY: $(LINT_STEPS)

lint:
	@$(MAKE) --no-print-directory --output-sync=target -j$(LINT_JOBS) $(LINT_STEPS)
	@echo "lint: clean"

lint-verilator-full:
	@echo "lint: verilator -Wall, full build"
	@rm -rf $(BUILD)/lint/full && mkdir -p $(BUILD)/lint/full
	@$(VERILATOR) --cc --hierarchical --quiet -Wall $(VERILATOR_OPT) --top-module lk_hbmc \
	  rtl/lint.vlt rtl/lint_hier.vlt -f $(FULL_F) --Mdir $(BUILD)/lint/full
	@echo "lint: verilator full build clean"

lint-verilator-reduced:
	@echo "lint: verilator -Wall, reduced build"
	@$(VERILATOR) --lint-only --quiet -Wall $(VERILATOR_OPT) --top-module lk_hbmc rtl/lint.vlt -f $(REDUCED_F)
	@echo "lint: verilator reduced build clean"

lint-slang-full:
	@echo "lint: slang, full build"
	@slang -q --top lk_hbmc -f $(FULL_F)
	@echo "lint: slang full build clean"

lint-slang-reduced:
	@echo "lint: slang, reduced build"
	@slang -q --top lk_hbmc -f $(REDUCED_F)
	@echo "lint: slang reduced build clean"

# Unit tests run four at a time, then the top-level testbenches are built, each compile on TB_BUILD_JOBS
# cores. The top-level tests then run together inside tb-run, and each test target afterwards only reports
# its stored result.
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

# The full build takes lk_pc as a black box, because read_slang flattens as it reads and eight copies of
# the PC need more memory than the machine has. lk_pc has no parameters, so its two copies in the reduced
# build are the same logic, and paths through the PC ports are caught there.
elab:
	@mkdir -p $(BUILD)/elab
	@syn/elab_check.sh $(FULL_F) $(BUILD)/elab/full lk_pc
	@syn/elab_check.sh $(REDUCED_F) $(BUILD)/elab/reduced

model:
	@model/run $(BUILD)/model

clean:
	rm -rf $(BUILD)

mutants:
	@python3 dv/mutants/run.py --work $(abspath $(BUILD))/mutants

# Synthesize lk_pc once for all eight PCs, and map with ABC's area script, because the speed script
# did not finish on lk_sched alone in 40 minutes.
synth:
	@SYN_WORK=$(abspath $(BUILD))/syn ABC_AREA=1 SYN_BLOCKS=lk_pc syn/synth.sh $(FULL_F)

synth-%:
	@SYN_WORK=$(abspath $(BUILD))/syn syn/synth.sh $*
