# Register port, RAS and defect units: reduced and full builds
CSR_BUILD   := $(BUILD)/csr
CSR_RTL     := rtl/pkg/lk_pkg.sv rtl/ecc/lk_ols_h_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/ras/lk_ras_pkg.sv \
               rtl/ras/lk_defect_pkg.sv rtl/ras/lk_march_pkg.sv rtl/ras/lk_ras_log.sv rtl/ras/lk_ras_scrub.sv rtl/ras/lk_ras.sv \
               rtl/ras/lk_defect.sv rtl/ras/lk_defect_check.sv rtl/ras/lk_defect_list.sv \
               rtl/ras/lk_defect_score.sv rtl/ras/lk_defect_select.sv rtl/ras/lk_defect_march.sv \
               rtl/ras/lk_defect_march_encode.sv rtl/ras/lk_defect_march_store.sv rtl/top/lk_csr.sv dv/csr/tb_csr_top.sv
CSR_SOURCES := $(CSR_RTL) dv/csr/tb_csr.cpp sw/lk_hbmc_regs.h
CSR_BUILDS  := 2 8

TEST_TARGETS += test-csr
.PHONY: test-csr test-csr-build

test-csr-build: $(foreach n,$(CSR_BUILDS),$(CSR_BUILD)/$(n)/Vtb_csr_top)

$(CSR_BUILD)/%/Vtb_csr_top: $(CSR_SOURCES)
	@mkdir -p $(@D)
	@echo "csr: building $*x$*"
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  --top-module tb_csr_top -GNUM_PORTS=$* -GNUM_PCS=$* \
	  +incdir+rtl/common -Mdir $(@D) -o Vtb_csr_top \
	  -CFLAGS "-O1 -std=c++17 -I$(CURDIR) -DTB_NUM_PCS=$* -DTB_NUM_PORTS=$*" \
	  $(CSR_RTL) dv/csr/tb_csr.cpp >$(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

test-csr: $(foreach n,$(CSR_BUILDS),$(CSR_BUILD)/$(n)/Vtb_csr_top)
	@status=0; for n in $(CSR_BUILDS); do \
	  echo "csr: running $${n}x$${n}"; \
	  $(CSR_BUILD)/$$n/Vtb_csr_top || status=1; \
	done; exit $$status
