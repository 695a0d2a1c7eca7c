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
	@$(VERILATOR) --lint-only -Wall --top-module lk_hbmc -f $(FULL_F)
	@echo "lint: verilator -Wall, reduced build"
	@$(VERILATOR) --lint-only -Wall --top-module lk_hbmc -f $(REDUCED_F)
	@echo "lint: slang, full build"
	@slang -q --top lk_hbmc -f $(FULL_F)
	@echo "lint: slang, reduced build"
	@slang -q --top lk_hbmc -f $(REDUCED_F)
	@echo "lint: clean"

test:
	@mkdir -p $(BUILD)
	@pass=0; fail=0; \
	for t in $(TEST_TARGETS); do \
	  echo "== $$t"; \
	  if $(MAKE) --no-print-directory BUILD=$(BUILD) $$t; then pass=$$((pass+1)); else fail=$$((fail+1)); echo "FAILED: $$t"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

elab:
	@mkdir -p $(BUILD)/elab
	@syn/elab_check.sh $(FULL_F) $(BUILD)/elab/full
	@syn/elab_check.sh $(REDUCED_F) $(BUILD)/elab/reduced

model:
	@model/run $(BUILD)/model

clean:
	rm -rf $(BUILD)
