# Top-level testbench
TB_CXX_SRC := $(addprefix dv/tb/,tb_main.cpp env.cpp tests.cpp tests_power.cpp tests_ecc.cpp tests_boot.cpp \
  tests_migrate.cpp tests_cache.cpp tests_perf.cpp tests_stall.cpp tests_bound.cpp tests_bound_random.cpp \
  tests_bound_faults.cpp tests_bound_switch.cpp timing_check.cpp stack.cpp ref_model.cpp axi_master.cpp fcov.cpp) \
  dv/model/ols_codec.cpp \
  dv/model/ols_select.cpp dv/model/defect_map.cpp
TB_MODEL_SRC := $(addprefix dv/tb/,selftest.cpp timing_check.cpp stack.cpp ref_model.cpp axi_master.cpp fcov.cpp) \
  dv/model/ols_codec.cpp
TB_DEPS := $(wildcard dv/tb/*.h dv/tb/*.cpp dv/tb/*.vlt dv/model/*.h dv/model/*.cpp rtl/*.f rtl/*/*.sv rtl/*/*.svh) \
  sw/lk_hbmc_regs.h dv/coverage/coverage.h
TB_CFLAGS := -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/sw
TB_BUILD_JOBS ?= 4
TB_VFLAGS := --cc --exe --hierarchical --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
  -Wno-style --top-module lk_hbmc $(VERILATOR_OPT)

# Compile the model's setup code unoptimized. Its largest files take about 20 times longer at -O1, and
# the code runs once per test.
TB_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_RUN_LIMIT := 1800

TB_REDUCED := $(BUILD)/tb_reduced/tb
TB_FULL := $(BUILD)/tb_full/tb
TB_SELFTEST := $(BUILD)/tb_selftest/tb_selftest

# Tests of each build, name:seed
TB_REDUCED_TESTS := random:1 random:2 early_traffic:3 bursts:1 id_order:1 w_before_aw:1 narrow_merge:1 \
  decerr:1 slverr_burst:1 zero_strobe:1 backpressure:1 exclusive:1 poison:1 dr2_partial_writes_one_bank:1 \
  dr3_partial_write_under_stream:1 dr4_write_partial_read:1 dr8_update_at_credit_end:1 dr8_temperature_rise:1 \
  dr9_clean_scrub_then_read:1 refresh_streak:1 \
  transient:1 transient_error_on_partial_write:1 map_change_with_early_w:1 retry_keeps_order:1 timing_change:1 \
  reset_mid_traffic:1 defects_1e5:1 defects_1e4:1 defects_1e3:1 latency:1 \
  register_walk:1 interrupts:1 reset_scrub_partial:1 power_states:1 scrub_uncorrectable:1 scrub_corrected:1 \
  timing_profile_change:1 sre_request_race:1 refresh_credit_power:1 temperature_self_refresh:1 \
  phy_update_power:1 wake_bound_power_down:1 reset_power_states:1 refresh_owed_rates:1 power_exit_bounds:1 \
  ecc_random:1 ecc_random_spans:1 ecc_fill_full_queue:1 ecc_writeback_reclaim:1 ecc_poisoned_column:1 ecc_reset_degraded:1 \
  ecc_codec_reads:1 poison_every_class:1 order_fill_transient:1 order_reclaim_writeback:1 order_poisoned_writeback:1 \
  order_reclaim_at_writeback:1 order_evict_at_writeback:1 order_fill_spacing:1 order_enqueue_at_completion:1 \
  boot_flow:1 boot_three_erasures:1 boot_list_overflow:1 boot_shared_profile:1 boot_pool_exhausted:1 \
  early_traffic:4 decerr:2 dr3_partial_write_under_stream:2 dr8_update_at_credit_end:2
# Migration and maintenance tests. The re-profiling measurement runs as three processes of about a million
# cycles each (about 700 s): the load without a migration and the walk of each class. The class targets
# judge a walk against that baseline once both have run, so CI starts them right after the reduced testbench
# is built. make tb-reprofile runs the measurement alone.
TB_REDUCED_TESTS += migrate_writes:1 migrate_burst_slverr:1 migrate_stuck_bit:1 migrate_reset:1 migrate_read_retry:1 \
  dr14_scrub_ahead_of_migration:1 dr14_retry_during_march:1 migrate_reprofile_baseline:1 \
  migrate_reprofile_walk_class1:1 migrate_reprofile_walk_class3:1 migrate_reprofile_class1:1 migrate_reprofile_class3:1
# Migration pacing, orders and resets
TB_REDUCED_TESTS += migrate_pace_write:1 migrate_second_order:1 migrate_reset_paced:1 migrate_idle_unpaced:1 \
  migrate_persistent_mid_walk:1
# Check-column coherence and idle writeback tests
TB_REDUCED_TESTS += slot_move_pools_off:1 zero_fill_after_traffic:1 idle_writeback:1 reset_in_self_refresh:1 \
  size_above_64:1
# Power-down entry after a precharge and short exit spacings
TB_REDUCED_TESTS += pde_after_precharge:1 short_power_exits:1
# Degraded regions through a reset, span windows over lines never written
TB_REDUCED_TESTS += ecc_reset_degraded_spans:1
# PHY-update stall of one PC under load on every PC
TB_REDUCED_TESTS += update_stall_other_pcs:1
TB_REDUCED_TESTS += update_stall_long_bursts:1
TB_FULL_TESTS := random:1 slverr_burst:1 reset_mid_traffic:1 latency:1 perf_stream:1 perf_random:1
TB_FULL_TESTS += perf_stream_bases:1
TB_FULL_TESTS += update_stall_other_pcs:1
# Completion bound under one busy bank, PHY updates, forced write turns and long bursts ahead
TB_REDUCED_TESTS += bound_one_bank_load:1 bound_wrap_update_stall:1 bound_forced_turns:1 bound_behind_long_bursts:1
TB_FULL_TESTS += bound_one_bank_load:1 bound_wrap_update_stall:1 bound_behind_long_bursts:1
# Random probe of the completion bound
TB_REDUCED_TESTS += bound_random:1
TB_FULL_TESTS += bound_random:1
# Completion bound under a forwarding stream, partial writes behind writes and row hits ahead of a fill
TB_REDUCED_TESTS += bound_forward_chain:1 bound_partial_write_chain:1 bound_degraded_fill_stream:1
# Switch patterns from the ports: scarce write credits under other ports' reads and writes, declined grants
TB_REDUCED_TESTS += bound_declined_grant:1
TB_FULL_TESTS += bound_write_credit_sweep:1 bound_declined_grant:1

tb_name = $(word 1,$(subst :, ,$(1)))
tb_seed = $(word 2,$(subst :, ,$(1)))
tb_target = tb-$(1)-$(subst _,-,$(call tb_name,$(2)))-s$(call tb_seed,$(2))
tb_result = $(BUILD)/tb_$(1)/results/$(call tb_name,$(2))-s$(call tb_seed,$(2))
TB_REDUCED_TARGETS := $(foreach t,$(TB_REDUCED_TESTS),$(call tb_target,reduced,$(t)))
TB_FULL_TARGETS := $(foreach t,$(TB_FULL_TESTS),$(call tb_target,full,$(t)))
TB_RESULTS := $(foreach t,$(TB_REDUCED_TESTS),$(call tb_result,reduced,$(t)).status) \
  $(foreach t,$(TB_FULL_TESTS),$(call tb_result,full,$(t)).status)

TEST_TARGETS += tb-build tb-selftest tb-run $(TB_REDUCED_TARGETS) $(TB_FULL_TARGETS)
.PHONY: tb-build tb-selftest tb-run tb-reduced tb-full $(TB_REDUCED_TARGETS) $(TB_FULL_TARGETS)
.PHONY: tb-build-reduced tb-build-full

# Build the testbenches one after the other, because each compile already uses TB_BUILD_JOBS cores
tb-build:
	@$(MAKE) --no-print-directory -k $(TB_SELFTEST) $(TB_REDUCED) $(TB_FULL)

# Run every test, as many at once as there are cores; each test target then reports its own result
tb-run:
	@echo "tb: running $(words $(TB_RESULTS)) tests, $(JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TB_RESULTS) || true
	@echo "tb: all tests ran"

tb-reduced: $(TB_REDUCED_TARGETS)
tb-build-reduced: $(TB_REDUCED)
tb-build-full: $(TB_FULL)
tb-full: $(TB_FULL_TARGETS)

# A failed build is not retried by every test until a source changes. Every lk_pc is one hierarchical
# block, converted and compiled once for all PCs. Verilator's generated makefile names the block's stub
# and makefile as two targets of one rule, so a parallel make converts the block twice at once. The
# conversion therefore runs without --build and without the caller's job server, which converts serially,
# and the compile follows as its own parallel make.
define tb_verilate
	@mkdir -p $(@D)
	@if [ -f $(@D)/failed ] && [ -z "$$(find $(TB_DEPS) -newer $(@D)/failed 2>/dev/null | head -1)" ]; then \
	  echo "FAIL: $(1) testbench build failed before, see $(@D)/build.log"; exit 1; fi
	@echo "tb: building the $(1) testbench in $(@D)"
	@rm -f $(@D)/failed
	@$(4) env -u MAKEFLAGS $(VERILATOR) $(TB_VFLAGS) dv/tb/tb.vlt -f $(2) --Mdir $(@D) -o tb -CFLAGS "$(TB_CFLAGS) $(3)" \
	  $(abspath $(TB_CXX_SRC)) > $(@D)/build.log 2>&1 || \
	  { touch $(@D)/failed; tail -40 $(@D)/build.log; echo "FAIL: $(1) testbench conversion"; exit 1; }
	@echo "tb: $(1) model converted, compiling"
	@$(MAKE) --no-print-directory -C $(@D) -f Vlk_hbmc_hier.mk -j$(TB_BUILD_JOBS) $(TB_OPT) hier_build \
	  >> $(@D)/build.log 2>&1 || \
	  { touch $(@D)/failed; tail -40 $(@D)/build.log; echo "FAIL: $(1) testbench compile"; exit 1; }
	@echo "tb: $(1) testbench built"
endef

$(TB_REDUCED): $(TB_DEPS)
	$(call tb_verilate,reduced,$(REDUCED_F),-DTB_PORTS=2 -DTB_PCS=2)

$(TB_FULL): $(TB_DEPS)
	$(call tb_verilate,full,$(FULL_F),-DTB_PORTS=8 -DTB_PCS=8,$(HEAVY))

$(TB_SELFTEST): $(TB_DEPS)
	@mkdir -p $(@D)
	@$(CXX) -O1 $(TB_CFLAGS) -o $@ $(TB_MODEL_SRC)

tb-selftest: $(TB_SELFTEST)
	@$(TB_SELFTEST)

# A result holds the log and the exit status of one run; a crash or a time-out is a failure
define tb_test_rule
$(call tb_result,$(1),$(2)).status: $(3)
	@mkdir -p $$(@D)
	@echo "tb: $(1) $(call tb_name,$(2)) seed $(call tb_seed,$(2)) started"
	@timeout $(TB_RUN_LIMIT) $(3) --test $(call tb_name,$(2)) --seed $(call tb_seed,$(2)) +verilator+rand+reset+2 \
	  +verilator+seed+$(call tb_seed,$(2)) > $(call tb_result,$(1),$(2)).log 2>&1; \
	  status=$$$$?; echo $$$$status > $$@; \
	  echo "tb: $(1) $(call tb_name,$(2)) seed $(call tb_seed,$(2)) ended with status $$$$status"

$(call tb_target,$(1),$(2)): $(call tb_result,$(1),$(2)).status
	@cat $(call tb_result,$(1),$(2)).log
	@status=$$$$(cat $$<); test "$$$$status" = 0 || \
	  { echo "FAIL: $(call tb_name,$(2)) ended with status $$$$status (failure, crash or time-out)"; exit 1; }
endef

$(foreach t,$(TB_REDUCED_TESTS),$(eval $(call tb_test_rule,reduced,$(t),$(TB_REDUCED))))
$(foreach t,$(TB_FULL_TESTS),$(eval $(call tb_test_rule,full,$(t),$(TB_FULL))))

# A re-profiling judge reads the figures that the baseline and its walk leave beside their logs. The CI steps
# wait the same way, so the baseline runs once for both classes.
TB_REPROFILE_BASELINE := $(call tb_result,reduced,migrate_reprofile_baseline:1).status
$(foreach c,1 3,$(eval $(call tb_result,reduced,migrate_reprofile_class$(c):1).status: $(TB_REPROFILE_BASELINE) \
  $(call tb_result,reduced,migrate_reprofile_walk_class$(c):1).status))
$(foreach c,1 3,$(eval run-tb-reduced-migrate-reprofile-class$(c)-s1: run-tb-reduced-migrate-reprofile-baseline-s1 \
  run-tb-reduced-migrate-reprofile-walk-class$(c)-s1))

# Measurements outside CI: one million reads against the codec, and slot use on degraded regions
TB_MILLION_LIMIT := 36000
.PHONY: tb-million tb-ecc-bandwidth tb-boot-rates
tb-million: $(TB_REDUCED)
	@mkdir -p $(BUILD)/tb_reduced/results
	@echo "tb: reduced ecc_million seed 1 started"
	@timeout $(TB_MILLION_LIMIT) $(TB_REDUCED) --test ecc_million --seed 1 +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(BUILD)/tb_reduced/results/ecc_million-s1.log; \
	  status=$${PIPESTATUS[0]}; test "$$status" = 0 || \
	  { echo "FAIL: ecc_million ended with status $$status (failure, crash or time-out)"; exit 1; }

# The million reads as eight parts of 125,000 with seeds 1 to 8, four processes at a time, then each part's
# figures per profile
TB_MILLION_PARTS := 1 2 3 4 5 6 7 8
TB_MILLION_PROCS ?= 4
.PHONY: tb-million-parts
tb-million-parts: $(TB_REDUCED)
	@mkdir -p $(BUILD)/tb_reduced/results
	@printf '%s\n' $(TB_MILLION_PARTS) | xargs -P $(TB_MILLION_PROCS) -I{} sh -c '\
	  result=$(BUILD)/tb_reduced/results/ecc_million_part-s{}; \
	  echo "tb: reduced ecc_million_part seed {} started"; \
	  timeout $(TB_MILLION_LIMIT) $(TB_REDUCED) --test ecc_million_part --seed {} +verilator+rand+reset+2 \
	    +verilator+seed+{} > $$result.log 2>&1; \
	  status=$$?; echo $$status > $$result.status; \
	  echo "tb: reduced ecc_million_part seed {} ended with status $$status"'
	@failed=0; for part in $(TB_MILLION_PARTS); do \
	  result=$(BUILD)/tb_reduced/results/ecc_million_part-s$$part; \
	  echo "part $$part:"; grep -E "^(codec reads|PASS|FAIL)" $$result.log; \
	  status=$$(cat $$result.status); test "$$status" = 0 || \
	    { echo "FAIL: ecc_million_part seed $$part ended with status $$status (failure, crash or time-out)"; failed=1; }; \
	done; exit $$failed

# Online migration tests side by side, with their figures
TB_MIGRATE_TESTS := migrate_writes migrate_burst_slverr migrate_stuck_bit migrate_reset migrate_read_retry \
  dr14_scrub_ahead_of_migration dr14_retry_during_march migrate_pace_write migrate_second_order migrate_reset_paced \
  migrate_idle_unpaced migrate_persistent_mid_walk
TB_MIGRATE_LIMIT := 7200
.PHONY: tb-migrate
tb-migrate: $(TB_REDUCED)
	@mkdir -p $(BUILD)/tb_reduced/results
	@for test in $(TB_MIGRATE_TESTS); do \
	  echo "tb: reduced $$test seed 1 started"; \
	  ( start=$$(date +%s); \
	    timeout $(TB_MIGRATE_LIMIT) $(TB_REDUCED) --test $$test --seed 1 +verilator+rand+reset+2 +verilator+seed+1 \
	    > $(BUILD)/tb_reduced/results/$$test-s1.log 2>&1; \
	    echo $$? > $(BUILD)/tb_reduced/results/$$test-s1.status; \
	    echo "wall time: $$(( $$(date +%s) - start )) s" >> $(BUILD)/tb_reduced/results/$$test-s1.log ) & \
	done; wait
	@failed=0; for test in $(TB_MIGRATE_TESTS); do \
	  result=$(BUILD)/tb_reduced/results/$$test-s1; \
	  echo "$$test:"; grep -E "^(migrat|MIGRATE|selector|INTAKE|UE_COUNT|dr14|wall time|PASS|FAIL)" $$result.log; \
	  status=$$(cat $$result.status); test "$$status" = 0 || \
	    { echo "FAIL: $$test ended with status $$status (failure, crash or time-out)"; failed=1; }; \
	done; exit $$failed

# Re-profiling measurement: the baseline and the walks run at once, each in its own process, and then the
# judges. The reduced build adds the walk under the heaviest load and the stalled walk with its own baseline.
TB_REPROFILE_RUNS := migrate_reprofile_baseline migrate_reprofile_walk_class1 migrate_reprofile_walk_class3
TB_REPROFILE_JUDGES := migrate_reprofile_class1 migrate_reprofile_class3
TB_REPROFILE_LONG_RUNS := migrate_reprofile_heavy migrate_reprofile_walk_stall migrate_reprofile_baseline_stall
TB_REPROFILE_LONG_JUDGES := migrate_reprofile_stall
TB_REPROFILE_PROCS ?= 6
.PHONY: tb-reprofile tb-reprofile-full
tb-reprofile: $(TB_REDUCED)
	@$(MAKE) --no-print-directory tb_reprofile_run TB_REPROFILE_BIN=$(TB_REDUCED) TB_REPROFILE_DIR=$(BUILD)/tb_reduced \
	  TB_REPROFILE_PROCESSES="$(TB_REPROFILE_RUNS) $(TB_REPROFILE_LONG_RUNS)" \
	  TB_REPROFILE_VERDICTS="$(TB_REPROFILE_JUDGES) $(TB_REPROFILE_LONG_JUDGES)"

tb-reprofile-full: $(TB_FULL)
	@$(MAKE) --no-print-directory tb_reprofile_run TB_REPROFILE_BIN=$(TB_FULL) TB_REPROFILE_DIR=$(BUILD)/tb_full \
	  TB_REPROFILE_PROCESSES="$(TB_REPROFILE_RUNS)" TB_REPROFILE_VERDICTS="$(TB_REPROFILE_JUDGES)"

# Each process prints its progress lines as it runs, with its name in front
.PHONY: tb_reprofile_run
tb_reprofile_run:
	@mkdir -p $(TB_REPROFILE_DIR)/results
	@printf '%s\n' $(TB_REPROFILE_PROCESSES) | xargs -P $(TB_REPROFILE_PROCS) -I{} bash -c '\
	  result=$(TB_REPROFILE_DIR)/results/{}-s1; start=$$(date +%s); \
	  echo "tb: {} seed 1 started"; \
	  timeout $(TB_MILLION_LIMIT) $(TB_REPROFILE_BIN) --test {} --seed 1 +verilator+rand+reset+2 +verilator+seed+1 \
	    > $$result.log 2>&1 & \
	  pid=$$!; tail -n +1 --pid=$$pid -F $$result.log 2>/dev/null | grep --line-buffered "^progress" | \
	    sed -u "s/^/{}: /" & \
	  wait $$pid; status=$$?; echo $$status > $$result.status; wait; \
	  echo "wall time: $$(( $$(date +%s) - start )) s" >> $$result.log; \
	  echo "tb: {} seed 1 ended with status $$status after $$(( $$(date +%s) - start )) s"'
	@for test in $(TB_REPROFILE_VERDICTS); do \
	  result=$(TB_REPROFILE_DIR)/results/$$test-s1; \
	  timeout $(TB_RUN_LIMIT) $(TB_REPROFILE_BIN) --test $$test --seed 1 +verilator+rand+reset+2 +verilator+seed+1 \
	    > $$result.log 2>&1; \
	  echo $$? > $$result.status; \
	done
	@failed=0; for test in $(TB_REPROFILE_PROCESSES) $(TB_REPROFILE_VERDICTS); do \
	  result=$(TB_REPROFILE_DIR)/results/$$test-s1; \
	  echo "$$test:"; grep -E "^(reprofile|wall time|PASS|FAIL)" $$result.log; \
	  status=$$(cat $$result.status); test "$$status" = 0 || \
	    { echo "FAIL: $$test ended with status $$status (failure, crash or time-out)"; failed=1; }; \
	done; exit $$failed

tb-ecc-bandwidth: $(TB_REDUCED)
	@mkdir -p $(BUILD)/tb_reduced/results
	@timeout $(TB_RUN_LIMIT) $(TB_REDUCED) --test ecc_bandwidth --seed 1 +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(BUILD)/tb_reduced/results/ecc_bandwidth-s1.log; \
	  status=$${PIPESTATUS[0]}; test "$$status" = 0 || \
	  { echo "FAIL: ecc_bandwidth ended with status $$status (failure, crash or time-out)"; exit 1; }

# Streaming slot use over 16 draws of the base lines, one process, outside CI because of its run time
TB_PERF_SWEEP_LIMIT := 3600
.PHONY: tb-perf-sweep
tb-perf-sweep: $(TB_FULL)
	@mkdir -p $(BUILD)/tb_full/results
	@echo "tb: full perf_stream_sweep seed 1 started"
	@start=$$(date +%s); \
	  timeout $(TB_PERF_SWEEP_LIMIT) $(TB_FULL) --test perf_stream_sweep --seed 1 +verilator+rand+reset+2 \
	  +verilator+seed+1 | tee $(BUILD)/tb_full/results/perf_stream_sweep-s1.log; \
	  status=$${PIPESTATUS[0]}; echo "wall time: $$(( $$(date +%s) - start )) s"; test "$$status" = 0 || \
	  { echo "FAIL: perf_stream_sweep ended with status $$status (failure, crash or time-out)"; exit 1; }

# Boot flow over a whole region at each of the three bit-error rates, one process per rate, then the counts
TB_BOOT_RATES := 1e5 1e4 1e3
TB_BOOT_LIMIT := 3600
tb-boot-rates: $(TB_REDUCED)
	@mkdir -p $(BUILD)/tb_reduced/results
	@for rate in $(TB_BOOT_RATES); do \
	  echo "tb: reduced boot_rate_$$rate seed 1 started"; \
	  ( timeout $(TB_BOOT_LIMIT) $(TB_REDUCED) --test boot_rate_$$rate --seed 1 +verilator+rand+reset+2 \
	    +verilator+seed+1 > $(BUILD)/tb_reduced/results/boot_rate_$$rate-s1.log 2>&1; \
	    echo $$? > $(BUILD)/tb_reduced/results/boot_rate_$$rate-s1.status ) & \
	done; wait
	@failed=0; for rate in $(TB_BOOT_RATES); do \
	  log=$(BUILD)/tb_reduced/results/boot_rate_$$rate-s1; \
	  grep -E "^(counts|boot: flow|PASS|FAIL)" $$log.log; \
	  status=$$(cat $$log.status); test "$$status" = 0 || \
	    { echo "FAIL: boot_rate_$$rate ended with status $$status (failure, crash or time-out)"; failed=1; }; \
	done; exit $$failed

# Functional coverage: merge the bins of every test result of this build folder. Every bin that no test
# hits must be listed with its reason.
.PHONY: fcov
fcov:
	@python3 dv/tb/fcov_merge.py $(BUILD) dv/coverage/fcov_unhit.csv
