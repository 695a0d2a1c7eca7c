# OLS codec unit tests
CODEC_BUILD := $(BUILD)/codec
CODEC_RTL = rtl/pkg/lk_pkg.sv $(wildcard rtl/ecc/lk_ols*_pkg.sv) \
	$(filter-out %_pkg.sv,$(wildcard rtl/ecc/lk_ols*.sv))

.PHONY: test-codec test-codec-build test-hgalois
TEST_TARGETS += test-codec test-hgalois

test-codec-build:
	@mkdir -p $(CODEC_BUILD)
	@echo "codec: building the Verilator testbench in $(CODEC_BUILD)"
	@$(VERILATOR) --cc --exe --build -j 4 --assert -Wno-fatal --top-module lk_ols_codec \
	  +incdir+rtl/common --Mdir $(CODEC_BUILD) -o tb_codec $(CODEC_RTL) \
	  dv/codec/tb_codec.cpp dv/model/ols_codec.cpp \
	  $(BENCH_CXX_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" > $(CODEC_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(CODEC_BUILD)/build.log; exit 1; }

test-codec: test-codec-build
	@$(CODEC_BUILD)/tb_codec

test-hgalois:
	@python3 dv/codec/check_h_galois.py
