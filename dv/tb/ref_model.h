// Transaction-level reference model
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <vector>

#include "addr_map.h"
#include "axi_txn.h"
#include "common.h"
#include "stack.h"

namespace tb {

// One write burst, or a poisoned stack write, as it orders against others
struct WriteMeta {
  uint64_t uid = 0;
  int port = -1;
  int id = -1;
  uint64_t seq = 0;
  int64_t start = 0;
  int64_t end = kOpen;
  bool poison = false;
};

// Bytes of one beat of one write inside one line
struct WriteEntry {
  uint64_t uid = 0;
  std::shared_ptr<WriteMeta> meta;
  int beat = 0;
  uint64_t mask = 0;
  Line data;
};

class RefModel {
 public:
  RefModel(const AddrMap& map, std::vector<StackModel*> stacks);

  void set_map(const AddrMap& map) { map_ = map; }
  const AddrMap& map() const { return map_; }

  // AXI events
  void write_addr(Txn& t, int64_t cycle);
  void write_resp(Txn& t, int resp, int64_t cycle);
  void read_addr(Txn& t, int64_t cycle);
  void read_beat(Txn& t, int beat, const Line& data, int resp, int64_t cycle);
  void read_done(Txn& t, int64_t cycle);

  // Stack events: a poisoned write, and a read that the codec miscorrects, leave the line's bytes unknown
  void stack_write(int pc, uint32_t key, int64_t cycle, bool poisoned);
  void stack_miscorrect(int pc, uint32_t key, int64_t cycle);

  // Reset drops every outstanding transaction; rebase reloads each line from the stack and keeps only writes
  // that started after the reset
  void reset(int64_t cycle);
  void rebase(int64_t cycle);
  // Take every line of a region from the stack, after raw writes that bypassed AXI; nothing may be outstanding
  void reload_region(int pc, int region);
  // Accept any data for a line from now until its next full-line write
  void forget_line(uint64_t line, int64_t cycle) { unknown_line(line, cycle); }

  void collect(int64_t cycle);

  // Value expected when nothing is outstanding
  bool settled_line(uint64_t line, Line& data, uint64_t& unknown) const;

  int64_t beats_checked() const { return beats_checked_; }
  int64_t bytes_checked() const { return bytes_checked_; }
  int64_t slverr_beats() const { return slverr_beats_; }
  int64_t decerr_beats() const { return decerr_beats_; }
  int64_t miscorrections() const { return miscorrections_; }
  size_t lines_tracked() const { return lines_.size(); }

 private:
  struct Candidate {
    const WriteEntry* entry;  // null for the base value
    uint8_t value;
    bool any;
  };
  struct Floor {
    int byte;
    std::vector<uint64_t> matches;  // entry uids, 0 for the base
  };
  struct Folded {
    int64_t cycle;
    Line data;
    uint64_t mask;
  };
  struct LineState {
    Line base;
    uint64_t base_any = 0;
    // Values folded into the base lately; a reset can lose writes that had their B but not their WR
    std::deque<Folded> history;
    std::vector<std::shared_ptr<WriteEntry>> entries;
    std::map<int, std::vector<Floor>> floors;  // key port * 256 + id
  };

  static bool after(const WriteEntry& later, const WriteEntry& earlier);
  void unknown_line(uint64_t line, int64_t cycle);
  LineState& line_state(uint64_t line);
  Line fill_of(uint64_t line) const;
  uint64_t fill_any(uint64_t line) const;
  void candidates(const LineState& s, int byte, int64_t t_ar, int64_t t_r, std::vector<Candidate>& out) const;
  void apply_floor(const LineState& s, int floor_key, int byte, std::vector<Candidate>& cands) const;
  bool slverr_justified(const Beat& b, int64_t t_ar, int64_t t_r) const;
  bool slverr_required(const Beat& b, const LineState* s, int64_t t_ar, int64_t t_r) const;
  void collect_line(LineState& s, int64_t t_min);
  int64_t oldest_read() const;

  AddrMap map_;
  std::vector<StackModel*> stacks_;
  std::unordered_map<uint64_t, LineState> lines_;
  std::multiset<int64_t> outstanding_reads_;
  std::set<uint64_t> busy_lines_;
  std::unordered_map<uint64_t, std::shared_ptr<WriteMeta>> open_writes_;
  uint64_t next_uid_ = 1;
  int64_t last_collect_ = 0;
  int64_t reset_cycle_ = kNever;

  int64_t beats_checked_ = 0;
  int64_t bytes_checked_ = 0;
  int64_t slverr_beats_ = 0;
  int64_t decerr_beats_ = 0;
  int64_t miscorrections_ = 0;
};

}  // namespace tb
