# Gate-level checks of synthesized units
GATE_BUILD := $(BUILD)/gate
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_MACRO := syn/fakeregfile_64x64.v
GATE_VERILATOR_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_seq_cells.v
GATE_TEST ?= random:1
GATE_RUN_LIMIT ?= 7200
GATE_ICARUS ?= iverilog
GATE_VVP ?= vvp
GATE_VFLAGS = $(TB_VFLAGS) -Wno-SPECIFYIGN -Wno-TIMESCALEMOD

# The testbench sources, listed here because dv/tb/rules.mk is read after this file
GATE_TB_DEPS := $(wildcard dv/tb/*.h dv/tb/*.cpp dv/model/*.h dv/model/*.cpp rtl/*.f rtl/*/*.sv rtl/*/*.svh) \
  sw/lk_hbmc_regs.h dv/coverage/coverage.h
GATE_RTL_TB := $(BUILD)/tb_reduced/tb

# Name a run as syn/synth.sh does with ABC_AREA=1, and find its netlist
gate_run = $(subst $() ,,$(1)$(foreach param,$(2),_$(subst =,,$(subst _,,$(param)))))_area
gate_netlist = $(BUILD)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# Each port of the reduced build is synthesized with its own PORT_ID, which its requests carry
GATE_PORTS := 0 1
gate_port_run = $(call gate_run,lk_axi_port,PORT_ID=$(1) NUM_PCS=2)
GATE_XBAR_PARAMS := NUM_PORTS=2 NUM_PCS=2
GATE_XBAR_RUN := $(call gate_run,lk_xbar,$(GATE_XBAR_PARAMS))

GATE_FRONT := $(GATE_BUILD)/front
GATE_PORT_NETLISTS := $(foreach port,$(GATE_PORTS),$(GATE_FRONT)/lk_axi_port_netlist_port$(port).v)
GATE_XBAR_NETLIST := $(GATE_BUILD)/xbar/lk_xbar_netlist.v

.PHONY: gate-synth-front gate-synth-xbar gate-reset-front gate-reset-xbar
.PHONY: gate-front gate-front-build gate-front-compare gate-xbar gate-xbar-build gate-xbar-compare

# Stop the recipe when a tool or a file is missing
gate_need_tool = command -v $(1) > /dev/null || { echo "FAIL: gate: $(1) is not on PATH"; exit 1; }
gate_need_file = test -s $(1) || { echo "FAIL: gate: $(1) is missing"; exit 1; }

# Synthesize what the checks read, with the mapping of make synth
gate-synth-front:
	@for port in $(GATE_PORTS); do \
	  SYN_WORK=$(abspath $(BUILD))/syn ABC_AREA=1 SYN_STOP=synth syn/synth.sh lk_axi_port PORT_ID=$$port NUM_PCS=2 \
	    || exit 1; \
	done

gate-synth-xbar:
	@SYN_WORK=$(abspath $(BUILD))/syn ABC_AREA=1 SYN_STOP=synth syn/synth.sh lk_xbar $(GATE_XBAR_PARAMS)

# A netlist that synthesis has not written stops the check
$(BUILD)/syn/%/1_2_yosys.v:
	@echo "FAIL: gate: $@ is missing, run make BUILD=$(BUILD) gate-synth-front or gate-synth-xbar first"
	@exit 1

# Rename a netlist's top and check that every cell has a model: $(1) is the prepared copy, $(2) the
# netlist, $(3) its top and $(4) the new name
define gate_prepare_rule
$(1): $(2) dv/gate/prepare_netlist.py
	@mkdir -p $$(@D)
	@for model in $$(GATE_CELLS) $$(GATE_MACRO); do $$(call gate_need_file,$$$$model); done
	@dv/gate/prepare_netlist.py $(2) $(3) $(4) $$@ $$(GATE_CELLS) $$(GATE_MACRO)
endef

$(foreach port,$(GATE_PORTS),$(eval $(call gate_prepare_rule,$(GATE_FRONT)/lk_axi_port_netlist_port$(port).v,$(call \
  gate_netlist,$(call gate_port_run,$(port))),lk_axi_port,lk_axi_port_netlist_port$(port))))
$(eval $(call gate_prepare_rule,$(GATE_XBAR_NETLIST),$(call gate_netlist,$(GATE_XBAR_RUN)),lk_xbar,lk_xbar_netlist))

# Build the reduced testbench with one unit from its netlists and the rest from RTL, and run one test on it:
# $(1) names the variant, $(2) the unit's RTL file, $(3) its stand-in and $(4) the prepared netlists
define gate_tb_rules
$(GATE_BUILD)/$(1)/tb/tb: $(3) $(4) dv/gate/asap7_seq_cells.v $(GATE_TB_DEPS)
	@$$(call gate_need_tool,$$(VERILATOR))
	@for netlist in $(4); do \
	  dv/gate/prepare_netlist.py $$$$netlist $$$$(basename $$$$netlist .v) $$$$(basename $$$$netlist .v) - \
	    $$(GATE_VERILATOR_CELLS) $$(GATE_MACRO) || exit 1; \
	done
	@grep -vxF '$(2)' rtl/lk_hbmc_src.f > $(GATE_BUILD)/$(1)/sources.f
	@sed 's|^-f rtl/lk_hbmc_src.f$$$$|-f $(GATE_BUILD)/$(1)/sources.f|' $$(REDUCED_F) > $(GATE_BUILD)/$(1)/reduced.f
	@grep -qxF -- '-f $(GATE_BUILD)/$(1)/sources.f' $(GATE_BUILD)/$(1)/reduced.f || \
	  { echo "FAIL: gate: $$(REDUCED_F) does not read rtl/lk_hbmc_src.f"; exit 1; }
	@echo "gate: building the reduced testbench with $(3) in $$(@D)"
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@env -u MAKEFLAGS $$(VERILATOR) $$(GATE_VFLAGS) -f $(GATE_BUILD)/$(1)/reduced.f $(3) $(4) $$(GATE_MACRO) \
	  $$(GATE_VERILATOR_CELLS) --Mdir $$(@D) -o tb -CFLAGS "$$(TB_CFLAGS) -DTB_PORTS=2 -DTB_PCS=2" $$(abspath $$(TB_CXX_SRC)) \
	  > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; echo "FAIL: gate: conversion of the testbench"; exit 1; }
	@echo "gate: model converted, compiling"
	@$$(MAKE) --no-print-directory -C $$(@D) -f Vlk_hbmc_hier.mk -j$$(TB_BUILD_JOBS) $$(TB_OPT) hier_build \
	  >> $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; echo "FAIL: gate: compile of the testbench"; exit 1; }
	@test -x $$@ || { echo "FAIL: gate: no testbench binary at $$@"; exit 1; }
	@echo "gate: testbench built"

gate-$(1)-build: $(GATE_BUILD)/$(1)/tb/tb

gate-$(1): $(GATE_BUILD)/$(1)/tb/tb
	@mkdir -p $(GATE_BUILD)/$(1)/results
	@echo "gate: $$(call tb_name,$$(GATE_TEST)) seed $$(call tb_seed,$$(GATE_TEST)) with $(3) started"
	@result=$(GATE_BUILD)/$(1)/results/$$(call tb_name,$$(GATE_TEST))-s$$(call tb_seed,$$(GATE_TEST)); \
	  start=$$$$(date +%s); \
	  env -u LK_COVERAGE_DIR timeout $$(GATE_RUN_LIMIT) $$< --test $$(call tb_name,$$(GATE_TEST)) \
	    --seed $$(call tb_seed,$$(GATE_TEST)) +verilator+rand+reset+2 +verilator+seed+$$(call tb_seed,$$(GATE_TEST)) \
	    > $$$$result.log 2>&1; \
	  status=$$$$?; echo $$$$status > $$$$result.status; \
	  echo "gate: ended with status $$$$status after $$$$(( $$$$(date +%s) - start )) s, log in $$$$result.log"; \
	  tail -3 $$$$result.log; \
	  test $$$$status = 0 || \
	    { echo "FAIL: gate: $$(GATE_TEST) ended with status $$$$status (failure, crash or time-out)"; exit 1; }

# Run the same test and seed on the RTL testbench and compare the logs. Only the line that names the
# coverage file may differ, so the netlist must give the RTL's cycle counts and statistics.
gate-$(1)-compare: gate-$(1) $(GATE_RTL_TB)
	@echo "gate: $$(call tb_name,$$(GATE_TEST)) seed $$(call tb_seed,$$(GATE_TEST)) on the RTL testbench started"
	@result=$(GATE_BUILD)/$(1)/results/$$(call tb_name,$$(GATE_TEST))-s$$(call tb_seed,$$(GATE_TEST)); \
	  env -u LK_COVERAGE_DIR timeout $$(TB_RUN_LIMIT) $(GATE_RTL_TB) --test $$(call tb_name,$$(GATE_TEST)) \
	    --seed $$(call tb_seed,$$(GATE_TEST)) +verilator+rand+reset+2 +verilator+seed+$$(call tb_seed,$$(GATE_TEST)) \
	    > $$$$result.rtl.log 2>&1; \
	  status=$$$$?; test $$$$status = 0 || \
	    { echo "FAIL: gate: the RTL run ended with status $$$$status, log in $$$$result.rtl.log"; exit 1; }; \
	  if diff <(grep -v '^fcov: .* written to ' $$$$result.rtl.log) <(grep -v '^fcov: .* written to ' $$$$result.log) \
	    > $$$$result.diff; then \
	    echo "gate: the netlist and RTL runs print the same $$$$(wc -l < $$$$result.log) lines"; \
	  else \
	    head -20 $$$$result.diff; echo "FAIL: gate: the netlist run differs from the RTL run, see $$$$result.diff"; \
	    exit 1; \
	  fi
endef

$(eval $(call gate_tb_rules,front,rtl/front/lk_axi_port.sv,dv/gate/lk_axi_port_netlist.sv,$(GATE_PORT_NETLISTS)))
$(eval $(call gate_tb_rules,xbar,rtl/front/lk_xbar.sv,dv/gate/lk_xbar_netlist.sv,$(GATE_XBAR_NETLIST)))

# Start a netlist from X in Icarus, reset it through the synchronizer, and check the counted outputs: $(1)
# is the prepared netlist, $(2) its top, $(3) the unit and $(4) the folder
gate_reset = \
	$(call gate_need_tool,$(GATE_ICARUS)); $(call gate_need_tool,$(GATE_VVP)); \
	dv/gate/reset_bench.py $(1) $(2) $(3) $(4)/tb_$(2).v || exit 1; \
	echo "gate: compiling $(2) with Icarus"; \
	$(GATE_ICARUS) -g2012 -o $(4)/$(2).vvp -s tb_gate_reset $(4)/tb_$(2).v rtl/common/lk_sync_reset.sv $(1) \
	  $(GATE_MACRO) $(GATE_CELLS) > $(4)/$(2).iverilog.log 2>&1 || \
	  { tail -20 $(4)/$(2).iverilog.log; echo "FAIL: gate: Icarus does not compile $(2)"; exit 1; }; \
	echo "gate: simulating $(2) from X"; \
	$(GATE_VVP) -n $(4)/$(2).vvp > $(4)/$(2).reset.log 2>&1; status=$$?; \
	cat $(4)/$(2).reset.log; \
	test $$status = 0 && grep -qx PASS $(4)/$(2).reset.log || { echo "FAIL: gate: reset check of $(2)"; exit 1; }

gate-reset-front: $(GATE_PORT_NETLISTS)
	@for port in $(GATE_PORTS); do \
	  $(call gate_reset,$(GATE_FRONT)/lk_axi_port_netlist_port$$port.v,lk_axi_port_netlist_port$$port,lk_axi_port,$(GATE_FRONT)); \
	done

gate-reset-xbar: $(GATE_XBAR_NETLIST)
	@$(call gate_reset,$<,lk_xbar_netlist,lk_xbar,$(GATE_BUILD)/xbar)

# Run the switch's RTL and netlist side by side on random inputs and compare their outputs. The inputs
# break the handshake rules, so the RTL assertions are off.
GATE_XBAR_RTL := rtl/pkg/lk_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/front/lk_rr_arb.sv rtl/front/lk_xbar_voq.sv \
  rtl/front/lk_xbar_spill.sv rtl/front/lk_xbar_islip.sv rtl/front/lk_xbar.sv

.PHONY: gate-cosim-xbar
gate-cosim-xbar: $(GATE_XBAR_NETLIST)
	@$(call gate_need_tool,$(VERILATOR))
	@dv/gate/prepare_netlist.py $< lk_xbar_netlist lk_xbar_netlist - $(GATE_VERILATOR_CELLS) $(GATE_MACRO)
	@echo "gate: building the switch co-simulation in $(GATE_BUILD)/xbar/cosim"
	@rm -rf $(GATE_BUILD)/xbar/cosim && mkdir -p $(GATE_BUILD)/xbar/cosim
	@$(VERILATOR) --binary --timing -j $(TB_BUILD_JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  -Wno-TIMESCALEMOD -Irtl/common --top-module cosim_xbar $(GATE_XBAR_RTL) $< $(GATE_MACRO) $(GATE_VERILATOR_CELLS) \
	  dv/gate/cosim_xbar.sv --Mdir $(GATE_BUILD)/xbar/cosim -o cosim_xbar > $(GATE_BUILD)/xbar/cosim/build.log 2>&1 || \
	  { tail -30 $(GATE_BUILD)/xbar/cosim/build.log; echo "FAIL: gate: co-simulation build"; exit 1; }
	@$(GATE_BUILD)/xbar/cosim/cosim_xbar +verilator+rand+reset+2 +verilator+seed+1 +verilator+noassert \
	  > $(GATE_BUILD)/xbar/cosim/run.log 2>&1; status=$$?; \
	  cat $(GATE_BUILD)/xbar/cosim/run.log; \
	  test $$status = 0 && grep -qx PASS $(GATE_BUILD)/xbar/cosim/run.log || \
	    { echo "FAIL: gate: the switch netlist differs from its RTL"; exit 1; }
