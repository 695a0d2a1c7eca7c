// Address map against a C++ model and an independent inverse
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_addr_map.h"
#include "addr_model.h"
#include "bits.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

class Bench {
 public:
  Bench() : dut_(new Vtb_addr_map) { dut_->closed_i = 0; }
  long checks = 0;
  long errors = 0;

  void set_cfg(const Cfg& cfg) {
    dut_->cfg_i = cfg_word(cfg);
    cfg_ = cfg;
  }

  // While the boot flow holds the map closed, every access is a DECERR and the rest of the map stands
  void set_closed(bool closed) {
    dut_->closed_i = closed;
    closed_ = closed;
  }

  // Compare every build width for one address
  void check(uint64_t addr) {
    dut_->addr_i = addr;
    dut_->eval();
    for (unsigned width = 0; width < 4; width++) {
      Mapped got;
      got.pc = unsigned(get_bits(uint64_t(dut_->pc_o), 3 * width, 3));
      uint64_t pc_addr = get_bits(dut_->pc_addr_o.data(), 24 * width, 24);
      got.col = unsigned(pc_addr & 15);
      got.bank = unsigned((pc_addr >> 4) & 3);
      got.group = unsigned((pc_addr >> 6) & 15);
      got.row = unsigned(pc_addr >> 10);
      got.region = unsigned(get_bits(uint64_t(dut_->region_o), 10 * width, 10));
      got.decerr = get_bits(uint64_t(dut_->decerr_o), width, 1);
      Mapped want = model(addr, width, cfg_);
      if (closed_) want.decerr = true;
      checks++;
      if (!(got == want)) {
        fail(addr, width, "differs from the model");
        continue;
      }
      uint64_t line = addr >> 6;
      bool in_range = (line >> (24 + width)) == 0;
      if (in_range && inverse(got, width, cfg_) != line) fail(addr, width, "is not inverted by the reverse map");
      if (got.pc >= (1u << width)) fail(addr, width, "names a PC outside the build");
    }
  }

 private:
  std::unique_ptr<Vtb_addr_map> dut_;
  Cfg cfg_;
  bool closed_ = false;

  void fail(uint64_t addr, unsigned width, const char* what) {
    if (errors < 10)
      std::printf("  ERROR: address 0x%09llx, %u PCs, granule %u, order %u, xor %u, K %u: %s\n",
                  (unsigned long long)addr, 1u << width, cfg_.granule, cfg_.column_low, cfg_.xor_en,
                  cfg_.carve_k, what);
    errors++;
    stop_here();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  keep_running_on_assertions();
  Bench bench;
  Rng rng(3);
  int passed = 0;
  int failed = 0;
  auto report = [&](const std::string& name, long errors_before) {
    bool ok = bench.errors == errors_before;
    std::printf("%s: %s\n", ok ? "PASS" : "FAIL", name.c_str());
    (ok ? passed : failed)++;
    if (!ok) stop_here();
  };
  const unsigned carve_values[] = {0, 1, 113, 512, 1023, 1024};

  for (unsigned granule = 0; granule <= 6; granule++) {
    for (unsigned order = 0; order < 2; order++) {
      for (unsigned xor_en = 0; xor_en < 2; xor_en++) {
        long errors_before = bench.errors;
        Cfg cfg;
        cfg.granule = granule;
        cfg.column_low = order;
        cfg.xor_en = xor_en;

        // Every low line address under two upper parts
        cfg.carve_k = carve_values[rng.below(6)];
        bench.set_cfg(cfg);
        for (int window = 0; window < 2; window++) {
          uint64_t base = (rng.next() & ((uint64_t(1) << 33) - 1)) & ~((uint64_t(1) << 26) - 1);
          if (window == 0) base = 0;
          for (uint64_t line = 0; line < (uint64_t(1) << 18); line++) bench.check(base | (line << 6));
        }

        // Random addresses and region edges under every carve-out size
        for (unsigned carve_k : carve_values) {
          cfg.carve_k = carve_k;
          bench.set_cfg(cfg);
          for (int i = 0; i < 20000; i++) bench.check(rng.next() & ((uint64_t(1) << 33) - 1));
          for (int bit = 0; bit < 33; bit++) {
            bench.check(uint64_t(1) << bit);
            bench.check(((uint64_t(1) << 33) - 1) ^ (uint64_t(1) << bit));
          }
          bench.check(0);
          bench.check((uint64_t(1) << 33) - 1);
          for (unsigned width = 0; width < 4; width++) {
            int edge_region = 1024 - int(carve_k);
            for (int region = edge_region - 1; region <= edge_region; region++) {
              if (region < 0 || region > 1023) continue;
              for (int i = 0; i < 64; i++) {
                uint64_t row = (uint64_t(region) << 4) | rng.below(16);
                uint64_t local = (row << 10) | rng.below(1024);
                uint64_t low = local & ((uint64_t(1) << granule) - 1);
                uint64_t line = low | (uint64_t(rng.below(1u << width)) << granule) |
                                ((local >> granule) << (granule + width));
                bench.check(line << 6 | rng.below(64));
              }
            }
          }
        }
        report("granule " + std::to_string(granule) + (order ? ", column low" : ", group low") +
                   (xor_en ? ", xor" : ""),
               errors_before);
      }
    }
  }
  // Close the map, then open it again, under a few configurations
  {
    long errors_before = bench.errors;
    for (unsigned n = 0; n < 8; n++) {
      Cfg cfg;
      cfg.granule = rng.below(7);
      cfg.column_low = rng.below(2);
      cfg.xor_en = rng.below(2);
      cfg.carve_k = carve_values[rng.below(6)];
      bench.set_cfg(cfg);
      for (int closed = 1; closed >= 0; closed--) {
        bench.set_closed(closed != 0);
        Rng replay(100 + n);
        for (int i = 0; i < 20000; i++) bench.check(replay.next() & ((uint64_t(1) << 33) - 1));
        bench.check(0);
      }
    }
    report("map closed by the boot flow, then open", errors_before);
  }

  std::printf("%ld addresses x widths checked\n", bench.checks);
  lk::write_coverage("front-addr-map");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
