# Front-end unit tests: address map, switch, AXI port
FRONT_BUILD := $(BUILD)/front
FRONT_VFLAGS := --cc --exe --build --assert -j 4 -Wno-fatal --x-assign unique --x-initial unique \
  -Irtl/common $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/front"
FRONT_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+11
FRONT_XBAR_SRC := rtl/pkg/lk_pkg.sv rtl/common/lk_ram_1r1w.sv rtl/front/lk_rr_arb.sv rtl/front/lk_xbar_voq.sv \
  rtl/front/lk_xbar_spill.sv rtl/front/lk_xbar_islip.sv rtl/front/lk_xbar.sv

TEST_TARGETS += test-front-xbar

.PHONY: test-front-xbar test-front-xbar-build
test-front-xbar: test-front-xbar-build
	@$(FRONT_BUILD)/xbar/test_xbar $(FRONT_RUN_ARGS)

# The longest wait of a descriptor from its take to its grant, under saturation, on its own
TEST_TARGETS += test-front-xbar-wait

.PHONY: test-front-xbar-wait
test-front-xbar-wait: test-front-xbar-build
	@$(FRONT_BUILD)/xbar/test_xbar $(FRONT_RUN_ARGS) --only wait

# Build under a lock, because the two runs of the bench can start side by side. The second build finds
# nothing changed and leaves the binary as it is.
test-front-xbar-build:
	@echo "front: building lk_xbar testbench"
	@mkdir -p $(FRONT_BUILD)/xbar
	@flock $(FRONT_BUILD)/xbar.lock sh -c '$(VERILATOR) $(FRONT_VFLAGS) --top-module lk_xbar \
	  -Mdir $(FRONT_BUILD)/xbar -o test_xbar $(FRONT_XBAR_SRC) dv/front/test_xbar.cpp \
	  > $(FRONT_BUILD)/xbar/build.log 2>&1' || { tail -30 $(FRONT_BUILD)/xbar/build.log; exit 1; }

TEST_TARGETS += test-front-addr-map

.PHONY: test-front-addr-map test-front-addr-map-build
test-front-addr-map: test-front-addr-map-build
	@$(FRONT_BUILD)/addr_map/test_addr_map $(FRONT_RUN_ARGS)

test-front-addr-map-build:
	@echo "front: building lk_addr_map testbench"
	@mkdir -p $(FRONT_BUILD)/addr_map
	@$(VERILATOR) $(FRONT_VFLAGS) --top-module tb_addr_map -Mdir $(FRONT_BUILD)/addr_map -o test_addr_map \
	  rtl/pkg/lk_pkg.sv rtl/front/lk_addr_map.sv dv/front/tb_addr_map.sv dv/front/test_addr_map.cpp \
	  > $(FRONT_BUILD)/addr_map/build.log 2>&1 || { tail -30 $(FRONT_BUILD)/addr_map/build.log; exit 1; }

FRONT_PORT_SRC := rtl/pkg/lk_pkg.sv rtl/front/lk_axi_pkg.sv rtl/common/lk_ram_1r1w.sv \
  rtl/front/lk_rr_arb.sv rtl/front/lk_addr_map.sv rtl/front/lk_axi_alloc.sv rtl/front/lk_axi_fifo.sv \
  rtl/front/lk_axi_order.sv rtl/front/lk_axi_rd_split.sv rtl/front/lk_axi_rob.sv \
  rtl/front/lk_axi_wr_data.sv rtl/front/lk_axi_wr_resp.sv rtl/front/lk_axi_port.sv

TEST_TARGETS += test-front-axi-port

.PHONY: test-front-axi-port test-front-axi-port-build
test-front-axi-port: test-front-axi-port-build
	@$(FRONT_BUILD)/axi_port/test_axi_port $(FRONT_RUN_ARGS)

test-front-axi-port-build:
	@echo "front: building lk_axi_port testbench"
	@mkdir -p $(FRONT_BUILD)/axi_port
	@$(VERILATOR) $(FRONT_VFLAGS) --top-module lk_axi_port -GPORT_ID=3 -GNUM_PCS=8 \
	  -Mdir $(FRONT_BUILD)/axi_port -o test_axi_port $(FRONT_PORT_SRC) dv/front/test_axi_port.cpp \
	  > $(FRONT_BUILD)/axi_port/build.log 2>&1 || { tail -30 $(FRONT_BUILD)/axi_port/build.log; exit 1; }
