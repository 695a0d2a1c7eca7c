# Register port, RAS and defect units: reduced and full builds
CSR_BUILD   := $(BUILD)/csr
# Every module of rtl/ras is taken, so a unit split into new files builds here without a list change
CSR_RTL     := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/ras/lk_ras_pkg.sv \
               rtl/ras/lk_defect_pkg.sv rtl/ras/lk_ras_suspect_pkg.sv rtl/ras/lk_march_pkg.sv \
               $(filter-out %_pkg.sv,$(wildcard rtl/ras/*.sv)) \
               $(filter-out %_pkg.sv,$(wildcard rtl/ecc/lk_ols*.sv)) \
               rtl/top/lk_csr.sv dv/csr/tb_csr_top.sv
CSR_SOURCES := $(CSR_RTL) dv/csr/tb_csr.cpp sw/lk_hbmc_regs.h
CSR_BUILDS  := 2 8

TEST_TARGETS += test-csr
.PHONY: test-csr test-csr-build

test-csr-build: $(foreach n,$(CSR_BUILDS),$(CSR_BUILD)/$(n)/Vtb_csr_top)

# Line coverage keeps the switch network's stage vector from being split, which Verilator reports as a
# circular path (UNOPTFLAT), so the bench does not stop on that warning
$(CSR_BUILD)/%/Vtb_csr_top: $(CSR_SOURCES)
	@mkdir -p $(@D)
	@echo "csr: building $*x$*"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique -Wno-UNOPTFLAT \
	  --top-module tb_csr_top -GNUM_PORTS=$* -GNUM_PCS=$* \
	  +incdir+rtl/common -Mdir $(@D) -o Vtb_csr_top \
	  $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR) -DTB_NUM_PCS=$* -DTB_NUM_PORTS=$*" \
	  $(CSR_RTL) dv/csr/tb_csr.cpp >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# Build and run one configuration, so that a mutant stops at the first configuration that kills it
CSR_STAGES := $(addprefix test-csr-,$(CSR_BUILDS))
MUTANT_STAGES_test-csr := $(CSR_STAGES)
.PHONY: $(CSR_STAGES) $(addsuffix -build,$(CSR_STAGES))

$(addsuffix -build,$(CSR_STAGES)): test-csr-%-build: $(CSR_BUILD)/%/Vtb_csr_top

$(CSR_STAGES): test-csr-%: $(CSR_BUILD)/%/Vtb_csr_top
	@echo "csr: running $*x$*"
	@$(CSR_BUILD)/$*/Vtb_csr_top

test-csr: $(foreach n,$(CSR_BUILDS),$(CSR_BUILD)/$(n)/Vtb_csr_top)
	@status=0; for n in $(CSR_BUILDS); do \
	  echo "csr: running $${n}x$${n}"; \
	  $(CSR_BUILD)/$$n/Vtb_csr_top || status=1; \
	done; exit $$status
