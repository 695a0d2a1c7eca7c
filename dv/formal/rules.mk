# Formal proofs and random-stimulus runs of their harnesses
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_SIM_CYCLES ?= 20000
FORMAL_PROOFS := axi-fifo axi-alloc xbar xbar-spill sched-enq pc-pool pc-wds cbcache

# The spill proof reads the switch's harness with another property set, and the simulation of that harness
# checks both sets
FORMAL_SIMS := $(filter-out xbar-spill,$(FORMAL_PROOFS))

# Take a harness's sources from the [files] section of its .sby file, without the macro black box
formal_sources = $(patsubst %,dv/formal/%,$(filter-out fv_regfile_stub.sv,$(filter %.sv,$(shell \
  sed -n '/^\[files\]/,/^\[/p' dv/formal/$(subst -,_,$(1)).sby))))
formal_top = fv_$(subst -,_,$(1))

TEST_TARGETS += $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_SIMS))

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_SIMS))
formal: $(addprefix formal-,$(FORMAL_PROOFS))
formal-sim: $(addprefix formal-sim-,$(FORMAL_SIMS))

# Run one proof under a time limit; a time-out, an undecided proof and a missing tool all fail
define formal_proof
formal-$(1):
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@echo "formal: proving $(1), limit $(FORMAL_TIMEOUT) s"
	@mkdir -p $(FORMAL_BUILD)
	@cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$(1) $(subst -,_,$(1)).sby \
	  > $(abspath $(FORMAL_BUILD))/$(1).log 2>&1; status=$$$$?; \
	  grep -E 'summary|DONE' $(abspath $(FORMAL_BUILD))/$(1).log | sed 's/^SBY *[0-9:]* *\[[^]]*\] /  /'; \
	  if [ $$$$status -eq 0 ]; then echo "formal: $(1) passed"; \
	  elif [ $$$$status -eq 124 ]; then echo "formal: $(1) FAILED, time-out after $(FORMAL_TIMEOUT) s"; \
	  else echo "formal: $(1) FAILED, sby status $$$$status"; fi; \
	  exit $$$$status
endef

define formal_sim
formal-sim-$(1):
	@echo "formal: building the $(1) harness for simulation"
	@mkdir -p $(FORMAL_BUILD)/sim-$(1)
	@$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique -Wno-fatal \
	  -Wno-lint -Wno-style +incdir+rtl/common --top-module $(call formal_top,$(1)) --prefix Vharness \
	  -Mdir $(FORMAL_BUILD)/sim-$(1) -o sim_$(subst -,_,$(1)) -CFLAGS -std=c++17 \
	  $(call formal_sources,$(1)) $(abspath dv/formal/sim_main.cpp) \
	  > $(FORMAL_BUILD)/sim-$(1)/build.log 2>&1 || { tail -30 $(FORMAL_BUILD)/sim-$(1)/build.log; exit 1; }
	@echo "formal: running the $(1) harness for $(FORMAL_SIM_CYCLES) random cycles"
	@$(FORMAL_BUILD)/sim-$(1)/sim_$(subst -,_,$(1)) --cycles=$(FORMAL_SIM_CYCLES) +verilator+rand+reset+2
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_proof,$(proof))))
$(foreach proof,$(FORMAL_SIMS),$(eval $(call formal_sim,$(proof))))
