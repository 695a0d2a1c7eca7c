// Top-level test environment
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "addr_map.h"
#include "axi_master.h"
#include "common.h"
#include "ref_model.h"
#include "stack.h"

class Vlk_hbmc;
class VerilatedContext;

namespace tb {

#ifndef TB_PORTS
#define TB_PORTS 2
#endif
#ifndef TB_PCS
#define TB_PCS 2
#endif

constexpr int kPorts = TB_PORTS;
// Base and beat terms of the completion bound of a single-beat write, which also bound a writeback that no
// request waits for
constexpr int64_t kWritebackBound = 8192 + 256;
// Longest time from a maintenance read to the write of the same entry that the harness pairs with it
constexpr int64_t kMaintenanceWindow = 8192;
constexpr int kPcs = TB_PCS;

// Thrown to end a test early: watchdog, too many failures, assertion
struct StopTest {
  std::string reason;
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int64_t watchdog, int argc, char** argv);
  ~Env();

  // Setup before start()
  void set_fill(Fill fill);
  void set_defects(const DefectMap& map);
  MapCfg map_cfg;
  bool wait_for_init = true;

  void start();
  // Write MAP_CFG and wait until it is applied
  void apply_map(const MapCfg& cfg, int64_t limit = 20000);
  void step();
  void run(int64_t cycles);
  // Step until cond holds; a timeout fails the test
  bool wait(const std::function<bool()>& cond, int64_t limit, const char* what);
  bool drain(int64_t limit = 200000);
  void apply_reset(int cycles);
  bool logic_in_reset() const { return logic_reset_; }
  bool init_done() const;
  int64_t release_cycle() const { return release_cycle_; }

  // APB4, blocking: the rest of the environment keeps running
  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  void apb_write(uint32_t addr, uint32_t data, bool* slverr = nullptr, uint8_t strb = 0xf);
  void timing_write(const TimingParams& p);

  // Outputs sampled in the last cycle, also while in reset
  const AxiOut& port_out(int p) const { return outs_[p]; }
  bool irq() const { return irq_; }
  // Called at the end of every cycle
  std::function<void()> monitor;

  int64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }
  Rng& rng() { return rng_; }
  AxiMaster& port(int p) { return *masters_[p]; }
  // Beats of every port outstanding on a PC, for the completion bound
  int64_t beats_outstanding(int pc) const;
  StackModel& pc(int n) { return *stacks_[n]; }
  RefModel& ref() { return *ref_; }
  const AddrMap& map() const { return map_; }
  int temp = 0;

  // Idle writeback of the check-column cache: the bound from the last request, and a wait until no PC holds
  // a dirty check column
  int64_t ccol_idle() const { return ccol_idle_; }
  int64_t ccol_writeback_bound() const;
  bool wait_ccol_clean(const char* what);

  // Column-slot use per PC over a window
  void start_windows();
  std::vector<double> slot_use() const;

  int finish(const std::string& test);

  // Print PHY commands and AXI handshakes in [from, to)
  void trace(int64_t from, int64_t to) {
    trace_from_ = from;
    trace_to_ = to;
  }

 private:
  struct ApbOp {
    bool active = false;
    bool access = false;
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xf;
    bool done = false;
    uint32_t rdata = 0;
    bool slverr = false;
  };

  // Where in a cycle rst_ni falls: with the falling clock edge, in the low half, with the rising edge, or in
  // the high half
  enum ResetPhase { kNoFall = -1, kWithFallingEdge, kLowHalf, kWithRisingEdge, kHighHalf };

  void drive_inputs();
  void sample_outputs();
  void apb_run(ApbOp& op);
  void power_up();
  void enter_reset();
  void eval_half();

  // Coverage monitors
  static uint64_t line_id(int pc, uint32_t key) { return uint64_t(pc) << 32 | key; }
  static int line_index(uint32_t key);
  void cover_addr(const Txn& t);
  void cover_w_beat(const Txn& t, int beat);
  void cover_data_read(int pc, uint32_t key, int slot_class, int outcome);
  void count_maintenance_write(int pc, uint32_t key);
  void count_maintenance_read(int pc, uint32_t key, int outcome);
  void write_fcov(const std::string& test);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlk_hbmc> top_;
  uint64_t seed_;
  int64_t watchdog_;
  Rng rng_;
  AddrMap map_;
  std::vector<std::unique_ptr<StackModel>> stacks_;
  std::unique_ptr<RefModel> ref_;
  std::vector<std::unique_ptr<AxiMaster>> masters_;
  std::vector<AxiIn> axi_in_;
  std::vector<AxiOut> outs_;
  bool irq_ = false;
  std::vector<PhyDrive> phy_drive_;
  std::vector<bool> phy_rvalid_last_;
  ApbOp apb_;

  int64_t cycle_ = 0;
  bool rst_n_ = false;
  bool rst_pin_ = true;
  bool powered_ = false;
  bool assertions_on_ = false;
  ResetPhase fall_phase_ = kNoFall;
  Rng reset_rng_;
  bool logic_reset_ = true;
  int64_t release_cycle_ = kNever;
  int64_t rebase_cycle_ = kNever;
  int64_t last_write_cycle_ = kNever;
  int64_t window_start_ = 0;
  int resets_ = 0;
  int64_t trace_from_ = 0;
  int64_t trace_to_ = 0;

  int64_t ccol_idle_ = 256;
  std::string fcov_path_;
  std::unordered_map<uint64_t, int> host_reads_;
  std::unordered_set<uint64_t> partial_writes_;
  std::unordered_map<uint64_t, int> host_writes_;
  // Maintenance reads still waiting for a write, and whether a retry of each may follow
  struct MaintenanceRead {
    int64_t cycle = 0;
    bool repeatable = false;
  };
  std::unordered_map<uint64_t, MaintenanceRead> maint_reads_;
  int64_t next_prune_ = 0;
  std::array<int64_t, 8> maint_requests_{};
  UpdateRequests update_requests_;
  int64_t timing_applies_ = 0;
  std::unordered_map<int, int> migrator_line_;
};

}  // namespace tb
