# Lockhart-HBMC build and test
SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
FULL_F      := rtl/lk_hbmc_full.f
REDUCED_F   := rtl/lk_hbmc_reduced.f
LINT_JOBS   ?= 2
RESULTS     := $(BUILD)/results
export TMPDIR ?= /tmp

# Collect line and branch coverage from the unit benches and the reduced testbench. Every run writes its
# own file into COVERAGE_DIR and `make coverage` merges them. Mutant copies build with the run's
# setting, so that their compile commands match those of the tree's benches.
COVERAGE        ?= 1
COVERAGE_DIR    := $(abspath $(BUILD))/coverage/runs
COVERAGE_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line)
export LK_COVERAGE_DIR := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_DIR))

# Compile the benches through ccache where it is installed. The cache lives in the build folder, so CI
# works with an empty HOME. Mutant copies pass their common parent as CCACHE_BASEDIR, so that a copy
# reuses the objects of a bench that its fault leaves unchanged.
ifneq ($(shell command -v ccache),)
export OBJCACHE       := ccache
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_DEPEND := 1
endif

# Turn off the DFG peephole rule that removes a select from the right side of a concatenation. Verilator
# applies it about 18 million times in each scheduler, which is more than half of the scheduler's
# conversion time.
VERILATOR_OPT := -fno-dfg-peephole-remove-sel-from-rhs-of-concat

# Compile a bench's run-once setup code unoptimized and its per-cycle code at -O1. The setup files are one
# fifth to a half of a bench's generated C++, and -O1 on them costs compile time that no test gets back.
# Compile every generated file on its own instead of in Verilator's output groups, so that a mutant copy
# finds in the compiler cache every file that its fault leaves unchanged.
BENCH_CXX_OPT := --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Convert the PC and scheduler benches without the DFG optimizer. It numbers its temporaries across the
# whole model, so a one-line mutant changed nearly every generated file and missed the compiler cache.
BENCH_STABLE_OPT ?= -fno-dfg

# Run a command that needs several GB in one of HEAVY_JOBS lock slots. A waiting command polls the slots,
# because flock waits on one file only.
HEAVY_JOBS ?= 1
HEAVY = heavy() { local slot=0 status; while :; do slot=$$((slot % $(HEAVY_JOBS) + 1)); \
	  flock -n -E 75 $(abspath $(BUILD))/heavy.$$slot "$$@"; status=$$?; [ $$status -ne 75 ] && return $$status; \
	  [ $$slot -eq $(HEAVY_JOBS) ] && sleep 2; done; }; heavy

.PHONY: all lint test elab model synth pnr mutants clean ci coverage
all: lint test elab

TEST_TARGETS :=
include $(wildcard dv/*/rules.mk)
include dv/mutants/stages.mk
include dv/coverage/coverage.mk

# The four lint runs are independent and run LINT_JOBS at a time. The full build is converted with one
# model per pseudo-channel, and the reduced build is linted flat, so paths through the PC ports are
# checked there.
LINT_STEPS := lint-verilator-full lint-verilator-reduced lint-slang-full lint-slang-reduced
.PHONY: $(LINT_STEPS)

lint:
	@$(MAKE) --no-print-directory --output-sync=target -j$(LINT_JOBS) $(LINT_STEPS)
	@echo "lint: clean"

# Convert serially, because the hierarchical makefile converts a block twice at once under a parallel make
lint-verilator-full:
	@echo "lint: verilator -Wall, full build"
	@rm -rf $(BUILD)/lint/full && mkdir -p $(BUILD)/lint/full
	@env -u MAKEFLAGS $(VERILATOR) --cc --hierarchical --quiet -Wall $(VERILATOR_OPT) \
	  --top-module lk_hbmc rtl/lint.vlt rtl/lint_hier.vlt -f $(FULL_F) --Mdir $(BUILD)/lint/full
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

# The full build takes lk_pc as a black box, because read_slang flattens as it reads and eight copies of
# the PC need more memory than the machine has. lk_pc has no parameters, so its two copies in the reduced
# build are the same logic, and paths through the PC ports are caught there.
ELAB_STEPS := elab-full elab-reduced
.PHONY: $(ELAB_STEPS)

elab: $(ELAB_STEPS)

elab-full:
	@mkdir -p $(BUILD)/elab
	@$(HEAVY) syn/elab_check.sh $(FULL_F) $(BUILD)/elab/full lk_pc

elab-reduced:
	@mkdir -p $(BUILD)/elab
	@syn/elab_check.sh $(REDUCED_F) $(BUILD)/elab/reduced

# One target per mutant row. CI and `make mutants` run every row of the table, and MUTANT_UNITS names a
# file of units to run fewer.
MUTANT_UNITS ?= all
MUTANT_IDS = $(shell python3 dv/mutants/run.py --units $(MUTANT_UNITS) --list)
MUTANT_STEPS = $(addprefix mutant-,$(MUTANT_IDS))

# MUTANT_REVISION names a commit to copy instead of the working tree
mutant-%:
	@python3 dv/mutants/run.py --units $(MUTANT_UNITS) --work $(abspath $(BUILD))/mutants --only $* \
	  --build $(BUILD) --coverage $(COVERAGE) $(if $(MUTANT_REVISION),--revision $(MUTANT_REVISION))

# Start a row after its own test, whose bench build fills the compiler cache that the row's copy reads.
# A row started beside that build would compile every file itself. Rows proved equivalent need no bench.
ifeq ($(MUTANT_AFTER_TESTS),1)
$(foreach row,$(shell python3 dv/mutants/run.py --units $(MUTANT_UNITS) --list-tests),$(eval \
  run-mutant-$(word 1,$(subst :, ,$(row))): run-$(word 2,$(subst :, ,$(row)))))
endif

# Equivalence proofs of the rows in equivalent.csv, which a mutant run also uses in place of the test
EQUIV_IDS = $(shell tail -n +2 dv/mutants/equivalent.csv | cut -d, -f1)
.PHONY: equiv
equiv: $(addprefix equiv-,$(EQUIV_IDS))

equiv-%:
	@dv/mutants/prove_equiv.sh $* $(abspath $(BUILD))/equiv

print-stages-%:
	@echo $(or $(MUTANT_STAGES_$*),$*)

# The sources of a stage, when they are a subset of the test's; a row skips a stage without its file
print-stage-sources-%:
	@echo $(MUTANT_SOURCES_$*)

# Every check runs as run-<target>, which keeps the target's log, result and usage in RESULTS and never
# fails itself, so one failed check does not stop the targets that wait on it.
step_of = $(if $(filter lint-%,$(1)),lint,$(if $(filter elab-%,$(1)),elab,$(if $(filter mutant-%,$(1)),mutants,$(if \
  $(filter coverage,$(1)),coverage,$(if $(filter formal-%,$(1)),formal,test)))))
TIMER = $(if $(wildcard /usr/bin/time),/usr/bin/time -q -f '%e %U %S %M' -o $(RESULTS)/$*.usage)

run-%:
	@mkdir -p $(RESULTS)
	@echo "$(call step_of,$*): start $*"
	@start=$$(date +%s); \
	if $(TIMER) $(MAKE) --no-print-directory $* > $(RESULTS)/$*.log 2>&1; \
	  then result=pass; word=done; else result=fail; word=FAILED; fi; \
	touch $(RESULTS)/$*.$$result; \
	read wall user system memory < $(RESULTS)/$*.usage 2>/dev/null || wall=$$(( $$(date +%s) - start )); \
	cpu=$$(awk -v u="$${user:-0}" -v s="$${system:-0}" 'BEGIN { printf "%.0f", u + s }'); \
	echo "$$start $$(date +%s) $${wall%.*} $$cpu $$(( $${memory:-0} / 1024 ))" > $(RESULTS)/$*.time; \
	echo "$(call step_of,$*): $$word $* in $${wall%.*} s (CPU $$cpu s, largest process $$(( $${memory:-0} / 1024 )) MB)"

# A top-level test waits for its own testbench only, so the reduced tests run while the full build compiles.
# make test and make ci build both testbenches before the graph (TB_PREBUILT), because make defers a goal
# whose prerequisite is still running until it has passed every other goal once, which started the
# re-profiling runs, the longest targets, near the end of the graph.
TB_PREBUILT ?= 0
ifneq ($(TB_PREBUILT),1)
$(addprefix run-,$(TB_REDUCED_TARGETS)): run-tb-build-reduced
$(addprefix run-,$(TB_FULL_TARGETS)): run-tb-build-full
run-tb-build: run-tb-build-reduced run-tb-build-full
endif
run-tb-build: run-tb-selftest
run-tb-run: $(addprefix run-,$(TB_REDUCED_TARGETS) $(TB_FULL_TARGETS))

# Start the longest targets first, because make starts ready targets in the order given. Every bench
# compile shares the JOBS limit, because Verilator leaves out its own -j when it finds make's job server.
# The top-level testbenches compile first, each on TB_BUILD_JOBS cores. The re-profiling runs, the longest
# tests, then start at once, the baseline first. The unit tests with the most mutant rows come next, because
# their rows wait for them, and then the equivalence proofs, which wait for nothing.
FIRST_STEPS := tb-reduced-migrate-reprofile-baseline-s1 \
  tb-reduced-migrate-reprofile-walk-class1-s1 tb-reduced-migrate-reprofile-walk-class3-s1 \
  test-pc-smoke test-sched test-defect test-csr \
  $(addprefix mutant-,$(EQUIV_IDS)) test-codec test-sched-smoke test-march lint-verilator-full elab-full
TEST_STEPS = $(filter-out tb-%,$(TEST_TARGETS)) $(filter tb-%,$(TEST_TARGETS))
order = $(filter $(1),$(FIRST_STEPS)) $(filter-out $(FIRST_STEPS),$(1))

# Merge code coverage once every test has run, and the functional-coverage bins once every top-level test
# has, when the graph holds the tests
ifeq ($(COVERAGE_AFTER_TESTS),1)
run-coverage: $(addprefix run-,$(filter-out formal-%,$(TEST_TARGETS)))
run-fcov: $(addprefix run-,$(TB_REDUCED_TARGETS) $(TB_FULL_TARGETS))
endif

test:
	@rm -rf $(RESULTS) $(COVERAGE_DIR) && mkdir -p $(RESULTS)
	@echo "test: $(words $(TEST_TARGETS)) targets, $(JOBS) jobs"
	@$(MAKE) --no-print-directory -j2 run-tb-build-reduced run-tb-build-full
	@$(MAKE) --no-print-directory -j$(JOBS) TB_PREBUILT=1 $(addprefix run-,$(call order,$(TEST_STEPS)))
	@dv/summarize.sh $(RESULTS) $(TEST_TARGETS)

mutants:
	@mkdir -p $(RESULTS) && rm -f $(RESULTS)/mutant-*
	@echo "mutants: $(words $(MUTANT_STEPS)) rows, $(JOBS) jobs"
	@$(MAKE) --no-print-directory -j$(JOBS) MUTANT_AFTER_TESTS=1 $(addprefix run-,$(MUTANT_STEPS))
	@dv/summarize.sh $(RESULTS) $(MUTANT_STEPS)

# CI runs lint, elaboration, mutants, tests and the coverage merge as one graph under one job limit
CI_STEPS = $(LINT_STEPS) $(ELAB_STEPS) $(MUTANT_STEPS) $(TEST_TARGETS) coverage fcov

ci:
	@rm -rf $(RESULTS) $(COVERAGE_DIR) && mkdir -p $(RESULTS)
	@echo "ci: $(words $(CI_STEPS)) targets, $(JOBS) jobs, $(HEAVY_JOBS) memory-heavy jobs"
	@$(MAKE) --no-print-directory -j2 run-tb-build-reduced run-tb-build-full
	@$(MAKE) --no-print-directory -j$(JOBS) TB_PREBUILT=1 COVERAGE_AFTER_TESTS=1 MUTANT_AFTER_TESTS=1 \
	  $(addprefix run-,$(call order,$(TEST_STEPS) $(LINT_STEPS) $(ELAB_STEPS) $(MUTANT_STEPS) coverage fcov))
	@dv/summarize.sh $(RESULTS) $(CI_STEPS)

model:
	@model/run $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Synthesize each large block once, lk_pc for all eight PCs, and map with ABC's area script, because the speed script
# did not finish on lk_sched alone in 40 minutes.
synth:
	@SYN_WORK=$(abspath $(BUILD))/syn ABC_AREA=1 SYN_JOBS=$${SYN_JOBS:-3} \
	  SYN_BLOCKS="lk_pc lk_sched lk_ols_codec lk_timing lk_xbar lk_axi_port lk_ras lk_defect" syn/synth.sh $(FULL_F)

synth-%:
	@SYN_WORK=$(abspath $(BUILD))/syn syn/synth.sh $*

# Lay out each unit through detailed routing, two at a time on three cores each. A unit over about 40,000
# cells is laid out at a reduced size or as its sub-units, which are listed here in place of the unit.
PNR_UNITS ?= lk_csr lk_power lk_refresh lk_phy_if lk_addr_map lk_timing lk_ras_migrate lk_ras_suspect_pc \
  lk_ras_log lk_ras_scrub lk_axi_rd_split lk_axi_wr_resp lk_axi_rob lk_axi_wr_data lk_xbar lk_ras lk_sync_reset \
  lk_pc_row lk_pc_ccol lk_pc_slot lk_pc_col lk_pc_merge lk_pc_pool lk_pc_rd lk_pc_wds lk_pc_host_in \
  lk_sched_age lk_sched_bank lk_sched_dir lk_sched_enq lk_sched_entry lk_sched_hazard lk_sched_pick \
  lk_ols_enc lk_ols_route_table lk_defect_boot lk_defect_fill lk_defect_pool lk_defect_regs \
  lk_defect_march_encode lk_defect_assign lk_defect_online lk_defect_xfer lk_defect_march_store \
  lk_defect_check lk_defect_score
PNR_CORES ?= 3
PNR_PARAMS_lk_xbar := NUM_PORTS=2 NUM_PCS=2
PNR_PARAMS_lk_ras := NUM_PCS=2

# Logic that no run above lays out: the own logic of the blocks split into sub-units, and the units over
# about 40,000 cells that have neither sub-units nor a size parameter. make pnr fails while any is listed.
PNR_UNPARTITIONED ?= lk_hbmc lk_axi_port lk_pc lk_pc_check lk_cbcache lk_cbcache_array lk_ols_codec lk_ols_dec lk_sched \
  lk_sched_select lk_defect lk_defect_core lk_defect_profiles lk_defect_select lk_defect_store lk_defect_march \
  lk_defect_list

# Name a run as syn/synth.sh does, from the unit and its parameters
pnr_run = $(subst $() ,,$(1)$(foreach param,$(PNR_PARAMS_$(1)),_$(subst =,,$(subst _,,$(param)))))

pnr:
	@$(MAKE) --no-print-directory -k -j$${PNR_JOBS:-2} $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	  syn/pnr_report.py --table $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(call pnr_run,$(unit))) || status=1; \
	  for unit in $(PNR_UNPARTITIONED); do echo "pnr: FAIL $$unit has no layout run (README, Layout)"; status=1; done; \
	  exit $$status

pnr-%:
	@SYN_WORK=$(abspath $(BUILD))/pnr SYN_STOP=route NUM_CORES=$(PNR_CORES) syn/synth.sh $* $(PNR_PARAMS_$*)
