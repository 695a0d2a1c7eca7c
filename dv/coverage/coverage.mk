# Code coverage of the unit benches and the reduced testbench
COVERAGE_OUT := $(BUILD)/coverage

# Build every unit bench and the reduced testbench with coverage. The full 8 x 8 testbench stays without.
COVERAGE_BENCHES := $(CBCACHE_DIR)/Vlk_cbcache test-codec-build test-front-xbar-build test-front-addr-map-build \
  test-front-axi-port-build $(MARCH_DIR)/Vtb_march_top $(PC_SMOKE_BINS) $(RAS_DIR)/Vlk_ras_suspect $(MIGR_DIR)/Vlk_ras \
  $(SCHED_DIR)/Vtb_sched_top $(SCHED_SMOKE_DIR)/Vsched_smoke_tb
$(COVERAGE_BENCHES): VERILATOR += $(COVERAGE_VFLAGS)
$(CSR_BUILD)/%/Vtb_csr_top: VERILATOR += $(COVERAGE_VFLAGS)
$(DEFECT_DIR)/fold%/Vtb_defect_top: VERILATOR += $(COVERAGE_VFLAGS)
$(TB_REDUCED): TB_VFLAGS += $(COVERAGE_VFLAGS)

# The PC benches are SV testbenches whose generated main writes the file named on its command line. $$b is
# the bench name in the run loop of the PC benches' rules.
ifeq ($(COVERAGE),1)
PC_SMOKE_RUN_ARGS += +verilator+coverage+file+$(COVERAGE_DIR)/pc-smoke-$$b.dat
$(shell mkdir -p $(COVERAGE_DIR))
endif

# The PC benches write no start marker, so each one whose run log exists must have left its file
COVERAGE_EXPECT := $(foreach b,$(PC_SMOKE_BENCHES),--expect $(PC_SMOKE_BUILD)/$(b)/run.log=pc-smoke-$(b).dat)

# Merge what the tests left, apply the exclusions and print the table per unit
coverage:
	@python3 dv/coverage/report.py --runs $(COVERAGE_DIR) --exclusions dv/coverage/exclusions.csv \
	  --units dv/coverage/units.csv --out $(COVERAGE_OUT) $(COVERAGE_EXPECT)
