# Mutant stages of the multi-bench tests

# Run the PC benches one at a time, smallest first. A row skips a bench whose sources lack its file.
PC_SMOKE_STAGES := $(addprefix test-pc-smoke-,$(PC_SMOKE_BENCHES))
MUTANT_STAGES_test-pc-smoke := $(PC_SMOKE_STAGES)
$(foreach b,$(PC_SMOKE_BENCHES),$(eval MUTANT_SOURCES_test-pc-smoke-$(b) := $(PC_SMOKE_SRC_$(b))))
.PHONY: $(PC_SMOKE_STAGES) $(addsuffix -build,$(PC_SMOKE_STAGES))

$(foreach b,$(PC_SMOKE_BENCHES),$(eval test-pc-smoke-$(b)-build: $(PC_SMOKE_BUILD)/$(b)/tb_$(b)))
$(foreach b,$(PC_SMOKE_BENCHES),$(eval test-pc-smoke-$(b): $(PC_SMOKE_BUILD)/$(b)/tb_$(b)))

$(PC_SMOKE_STAGES): test-pc-smoke-%:
	@echo "pc_smoke: running tb_$*"
	@set -o pipefail; b=$*; $< $(PC_SMOKE_RUN_ARGS) 2>&1 | tee $(PC_SMOKE_BUILD)/$*/run.log
	@grep -qE '^[0-9]+ passed, 0 failed$$' $(PC_SMOKE_BUILD)/$*/run.log

# Run the defect bench's boot part first, because it kills most rows, and the long whole-region part last
DEFECT_STAGES := test-defect-fold16-boot test-defect-fold16-select test-defect-fold2-all \
  test-defect-fold16-duration
MUTANT_STAGES_test-defect := $(DEFECT_STAGES)
.PHONY: $(DEFECT_STAGES) $(addsuffix -build,$(DEFECT_STAGES))

defect_stage_build = $(DEFECT_DIR)/$(word 3,$(subst -, ,$(1)))/Vtb_defect_top
defect_stage_part = $(word 4,$(subst -, ,$(1)))
$(foreach s,$(DEFECT_STAGES),$(eval $(s)-build: $(call defect_stage_build,$(s))))
$(foreach s,$(DEFECT_STAGES),$(eval $(s): $(call defect_stage_build,$(s))))

$(DEFECT_STAGES):
	@echo "defect: running $(word 3,$(subst -, ,$@)), part $(call defect_stage_part,$@)"
	@set -o pipefail; $< $(if $(filter all,$(call defect_stage_part,$@)),,--part $(call defect_stage_part,$@)) \
	  +verilator+rand+reset+2 2>&1 | tee $(DEFECT_DIR)/$@.log
	@grep -qE '^defect: [0-9]+ passed, 0 failed' $(DEFECT_DIR)/$@.log

# Run the scheduler bench one stream at a time, so that a row stops at the first stream that fails, and then
# whole, so that a surviving row has passed the test exactly as CI runs it. A stream that the bench no longer
# has is left to the whole run.
SCHED_STREAMS := hazard_hot hazard_small_cap mixed_wide write_heavy retry_heavy aux_hold_power maint_age \
  dr2_partial_one_bank dr3_partial_under_stream perf_random_reads perf_stream_reads ccol_lines ccol_lines_wide \
  ccol_writeback_wait freed_entry ccol_fill_full maint_read_urgent migrate_batch hold_sparse ccol_fill_under_hits \
  ccol_stand_in_mix
SCHED_STREAM_STAGES := $(addprefix test-sched-stream-,$(SCHED_STREAMS))
MUTANT_STAGES_test-sched := $(SCHED_STREAM_STAGES) test-sched
.PHONY: $(SCHED_STREAM_STAGES) $(addsuffix -build,$(SCHED_STREAM_STAGES))

$(addsuffix -build,$(SCHED_STREAM_STAGES)): $(SCHED_DIR)/Vtb_sched_top

$(SCHED_STREAM_STAGES): test-sched-stream-%: $(SCHED_DIR)/Vtb_sched_top
	@echo "sched: running stream $*"
	@$< --seed $(SCHED_SEED) --stream $* +verilator+rand+reset+2 +verilator+seed+$(SCHED_SEED) \
	  > $(SCHED_DIR)/stream-$*.log 2>&1; status=$$?; cat $(SCHED_DIR)/stream-$*.log; \
	  if grep -q '^no stream named' $(SCHED_DIR)/stream-$*.log; then echo "sched: no stream $*"; exit 0; fi; \
	  exit $$status
