// Functional coverage bins
#include "fcov.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <iterator>

#include "common.h"

namespace tb {

namespace {

// Timing rules of the checker, by the text it reports, and their bin names
struct RuleBin {
  const char* rule;
  const char* bin;
};

const RuleBin kRuleBins[] = {
    {"tRCD (ACT to column, same bank)", "tRCD"},
    {"tRAS (ACT to PRE, same bank)", "tRAS"},
    {"tRC (ACT to ACT, same bank)", "tRC"},
    {"tRRD_L (ACT to ACT, same group)", "tRRD_L"},
    {"tRRD_S (ACT to ACT, other group of the SID)", "tRRD_S"},
    {"tFAW (fifth ACT in the SID)", "tFAW"},
    {"tRP (PRE to ACT, same bank)", "tRP.PRE_to_ACT"},
    {"tRP (PRE to REFPB, same bank)", "tRP.PRE_to_REFPB"},
    {"tRP (PRE to REFAB, any bank)", "tRP.PRE_to_REFAB"},
    {"tRP (PRE to SRE, any bank)", "tRP.PRE_to_SRE"},
    {"tRP (PRE to PDE, any bank)", "tRP.PRE_to_PDE"},
    {"tRTP (RD to PRE, same bank)", "tRTP"},
    {"WL+1+tWR (WR to PRE, same bank)", "tWR"},
    {"tCCD_L (column to column, same group)", "tCCD_L"},
    {"tCCD_S (column to column, other group)", "tCCD_S"},
    {"WL+1+tWTR_L (WR to RD, same group)", "tWTR_L"},
    {"WL+1+tWTR_S (WR to RD, other group)", "tWTR_S"},
    {"RL+1+tRTW-WL (RD to WR, any bank)", "tRTW"},
    {"tRFCab (REFAB to any command)", "tRFCab"},
    {"tRFCpb (REFPB to ACT, same bank)", "tRFCpb.REFPB_to_ACT"},
    {"tRFCpb (REFPB to REFPB, same bank)", "tRFCpb.REFPB_to_REFPB"},
    {"tRREFD (REFPB to ACT, other bank of the SID)", "tRREFD.REFPB_to_ACT"},
    {"tRREFD (REFPB to REFPB, other bank of the SID)", "tRREFD.REFPB_to_REFPB"},
    {"tXP (PDE to PDX)", "tXP.PDE_to_PDX"},
    {"tXP (PDX to any command)", "tXP.PDX_to_command"},
    {"T_CKESR (SRE to SRX)", "T_CKESR"},
    {"tXS (SRX to any command)", "tXS"},
    {"T_MRD (MRS to MRS)", "T_MRD"},
};

const char* const kRowStates[][2] = {
    {"ACT", "closed.others_closed"}, {"ACT", "closed.others_open"}, {"PRE", "open"},
    {"PREA", "one_open"},            {"PREA", "several_open"},      {"REFAB", "all_closed"},
    {"REFPB", "closed.others_closed"}, {"REFPB", "closed.others_open"}, {"MRS", "init"},
    {"PDE", "all_closed"},           {"PDX", "power_down"},         {"SRE", "all_closed"},
    {"SRX", "self_refresh"},
};

const char* const kColCommands[] = {"RD", "RDA", "WR", "WRA"};
const char* const kColStates[] = {"first_after_act", "row_hit"};
const char* const kTurnCauses[][2] = {
    {"to_write", "data"}, {"to_write", "ccol_writeback"}, {"to_read", "data"}, {"to_read", "ccol_fill"}};
const char* const kPowerEvents[] = {
    "PDE",          "SRE.from_active",   "SRE.from_power_down", "PDX.wake_request", "PDX.wake_refresh",
    "PDX.wake_self_refresh", "PDX.wake_no_command", "SRX.wake_request", "SRX.wake_no_command"};
const char* const kPowerStates[] = {"active", "power_down", "self_refresh"};
const char* const kBursts[] = {"FIXED", "INCR", "WRAP", "reserved"};
const char* const kSizes[] = {"1", "2", "4", "8", "16", "32", "64", "above_64"};
const char* const kLengths[] = {"1", "2_16", "17_256"};
const char* const kStrobes[] = {"full", "partial", "none"};
const char* const kChannels[] = {"AW", "W", "B", "AR", "R"};
const char* const kPositions[] = {"first", "middle", "last"};
const char* const kKinds[] = {"read", "partial_write", "maintenance_read"};
const char* const kOutcomes[] = {"clean", "corrected", "uncorrectable", "poisoned"};
const char* const kCcolEvents[] = {"fill", "writeback", "read_hit", "read_after_fill", "write_hit", "write_after_fill"};
// Events over all classes
const char* const kCcolPlainEvents[] = {"fill_poisoned", "held_read", "reclaim"};
const char* const kRelations[] = {"behind_migrator", "on_migrator_line", "ahead_of_migrator"};

std::string cat(std::initializer_list<std::string> parts) {
  std::string name;
  for (const std::string& part : parts) name += (name.empty() ? "" : ".") + part;
  return name;
}

// Position of a name in a table of names, or -1
template <size_t N>
int position(const char* const (&names)[N], const char* name) {
  for (size_t k = 0; k < N; k++)
    if (!std::strcmp(names[k], name)) return int(k);
  return -1;
}

}  // namespace

Fcov& Fcov::get() {
  static Fcov fcov;
  return fcov;
}

Fcov::Fcov() {
  // PHY commands per bank state
  for (const auto& row : kRowStates) declare(cat({"cmd", row[0], row[1]}));
  for (const char* command : kColCommands)
    for (const char* state : kColStates) declare(cat({"cmd", command, state}));

  // Spacings at their minimum
  for (const RuleBin& r : kRuleBins) declare(cat({"timing_at_bound", r.bin}));

  // Turns
  for (const auto& turn : kTurnCauses) declare(cat({"turn", turn[0], turn[1]}));

  // Refresh
  for (const char* kind : {"REFPB", "REFAB"}) {
    for (int owed = 0; owed <= 8; owed++) declare(cat({"refresh", kind, "owed" + std::to_string(owed)}));
    for (int temp = 0; temp < 4; temp++) declare(cat({"refresh", kind, "temp" + std::to_string(temp)}));
  }

  // Power states and PHY updates
  for (const char* event : kPowerEvents) declare(cat({"power", event}));
  for (const char* state : kPowerStates) declare(cat({"phy_update", state}));

  // AXI
  for (const char* dir : {"read", "write"}) {
    for (const char* burst : kBursts) declare(cat({"axi", dir, "burst", burst}));
    for (const char* size : kSizes) declare(cat({"axi", dir, "size", size}));
    for (const char* len : kLengths) declare(cat({"axi", dir, "len", len}));
    declare(cat({"axi", dir, "id", "new"}));
    declare(cat({"axi", dir, "id", "reused_outstanding"}));
  }
  for (const char* strobe : kStrobes) declare(cat({"axi", "write", "strobe", strobe}));
  for (const char* channel : kChannels) declare(cat({"axi", "backpressure", channel}));
  for (const char* position : kPositions) {
    declare(cat({"axi", "read", "SLVERR", position}));
    declare(cat({"axi", "read", "DECERR", position}));
    declare(cat({"axi", "write", "DECERR", position}));
  }

  // Profile classes and decode outcomes
  for (int c = 0; c < 4; c++) {
    const std::string cls = "class" + std::to_string(c);
    for (const char* kind : kKinds)
      for (const char* outcome : kOutcomes) declare(cat({"ecc", cls, kind, outcome}));
    declare(cat({"ecc", cls, "full_write"}));
    declare(cat({"ecc", cls, "poisoned_write"}));
  }

  // Check-column traffic, by slot class
  for (int c = 1; c < 4; c++)
    for (const char* event : kCcolEvents) declare(cat({"ccol", "class" + std::to_string(c), event}));
  declare("ccol.fill_repeated");
  for (const char* event : kCcolPlainEvents) declare(cat({"ccol", event}));

  // Migration binding
  for (const char* dir : {"read", "write"})
    for (const char* relation : kRelations) declare(cat({"migrate", dir, relation}));

  // Register port
  for (const char* dir : {"read", "write"}) {
    declare(cat({"apb", dir, "okay"}));
    declare(cat({"apb", dir, "pslverr"}));
  }

  // Find the bins of the per-cycle monitors once
  for (size_t k = 0; k < std::size(kChannels); k++)
    backpressure_bins_[k] = index_.at(cat({"axi", "backpressure", kChannels[k]}));
  for (size_t k = 0; k < std::size(kColCommands); k++)
    for (size_t n = 0; n < std::size(kColStates); n++)
      column_bins_[k][n] = index_.at(cat({"cmd", kColCommands[k], kColStates[n]}));
  for (size_t k = 0; k < std::size(kStrobes); k++)
    strobe_bins_[k] = index_.at(cat({"axi", "write", "strobe", kStrobes[k]}));
  for (int c = 0; c < 4; c++)
    for (size_t k = 0; k < std::size(kKinds); k++)
      for (size_t n = 0; n < std::size(kOutcomes); n++)
        read_bins_[c][k][n] = index_.at(cat({"ecc", "class" + std::to_string(c), kKinds[k], kOutcomes[n]}));
  closest_.assign(names_.size(), {0, 0});
}

void Fcov::declare(const std::string& name) {
  index_.emplace(name, names_.size());
  names_.push_back(name);
  counts_.push_back(0);
}

void Fcov::hit(const std::string& name, int64_t count) {
  auto it = index_.find(name);
  if (it == index_.end()) {
    TB_FAIL("coverage bin %s is not declared", name.c_str());
    return;
  }
  counts_[it->second] += count;
}

size_t Fcov::rule_index(const char* rule) {
  auto it = rules_.find(rule);
  if (it == rules_.end()) {
    size_t index = names_.size();
    for (const RuleBin& r : kRuleBins)
      if (std::string(r.rule) == rule) index = index_.at(cat({"timing_at_bound", r.bin}));
    if (index == names_.size()) {
      TB_FAIL("timing rule '%s' has no coverage bin", rule);
      return index;
    }
    it = rules_.emplace(rule, index).first;
  }
  return it->second;
}

void Fcov::rule_spacing(const char* rule, int64_t slack) {
  const size_t index = rule_index(rule);
  if (index >= names_.size()) return;
  if (slack == 0) counts_[index]++;
  auto& [least, spacings] = closest_[index];
  least = spacings == 0 ? slack : std::min(least, slack);
  spacings++;
}

bool Fcov::closest(const std::string& name, int64_t& slack) const {
  auto it = index_.find(name);
  if (it == index_.end() || closest_[it->second].second == 0) return false;
  slack = closest_[it->second].first;
  return true;
}

void Fcov::print_closest() const {
  for (const RuleBin& r : kRuleBins) {
    const size_t index = index_.at(cat({"timing_at_bound", r.bin}));
    const auto& [least, spacings] = closest_[index];
    if (spacings == 0 || counts_[index] > 0) continue;
    std::printf("fcov: %s never at its bound, closest %lld cycles past it in %lld spacings\n", names_[index].c_str(),
                (long long)least, (long long)spacings);
  }
}

void Fcov::phy_row(const char* command, const char* state) { hit(cat({"cmd", command, state})); }
void Fcov::phy_col(const char* command, const char* state) {
  const int k = position(kColCommands, command);
  const int n = position(kColStates, state);
  if (k < 0 || n < 0) hit(cat({"cmd", command, state}));
  else counts_[column_bins_[k][n]]++;
}

void Fcov::turn(bool to_write, const char* cause) { hit(cat({"turn", to_write ? "to_write" : "to_read", cause})); }

void Fcov::refresh(bool all_bank, double owed, int temp) {
  const int whole = owed < 0 ? 0 : owed > 8 ? 8 : int(owed);
  const char* kind = all_bank ? "REFAB" : "REFPB";
  hit(cat({"refresh", kind, "owed" + std::to_string(whole)}));
  hit(cat({"refresh", kind, "temp" + std::to_string(temp & 3)}));
}

void Fcov::power(const char* event) { hit(cat({"power", event})); }

void Fcov::phy_update(int power_state) { hit(cat({"phy_update", kPowerStates[power_state % 3]})); }

void Fcov::axi_burst(bool write, int burst, int size, int len) {
  const char* dir = write ? "write" : "read";
  hit(cat({"axi", dir, "burst", kBursts[burst & 3]}));
  hit(cat({"axi", dir, "size", kSizes[size & 7]}));
  hit(cat({"axi", dir, "len", kLengths[len == 0 ? 0 : len < 16 ? 1 : 2]}));
}

void Fcov::axi_strobe(uint64_t strobe, uint64_t lanes) {
  counts_[strobe_bins_[strobe == 0 ? 2 : (strobe & lanes) == lanes ? 0 : 1]]++;
}

void Fcov::axi_id(bool write, bool reused) {
  hit(cat({"axi", write ? "write" : "read", "id", reused ? "reused_outstanding" : "new"}));
}

void Fcov::axi_backpressure(const char* channel) {
  const int k = position(kChannels, channel);
  if (k < 0) hit(cat({"axi", "backpressure", channel}));
  else counts_[backpressure_bins_[k]]++;
}

void Fcov::axi_error(bool write, int resp, BeatPosition position) {
  hit(cat({"axi", write ? "write" : "read", resp == 3 ? "DECERR" : "SLVERR", kPositions[int(position)]}));
}

void Fcov::ecc_read(int slot_class, ReadKind kind, Outcome outcome) {
  counts_[read_bins_[slot_class & 3][int(kind)][int(outcome)]]++;
}

void Fcov::ecc_full_write(int slot_class) { hit(cat({"ecc", "class" + std::to_string(slot_class & 3), "full_write"})); }

void Fcov::ecc_poisoned_write(int slot_class) {
  hit(cat({"ecc", "class" + std::to_string(slot_class & 3), "poisoned_write"}));
}

void Fcov::ccol(const char* event) { hit(std::string("ccol.") + event); }

void Fcov::migrate_binding(bool write, int relation) {
  hit(cat({"migrate", write ? "write" : "read", kRelations[relation < 0 ? 0 : relation == 0 ? 1 : 2]}));
}

void Fcov::apb(bool write, bool slverr) { hit(cat({"apb", write ? "write" : "read", slverr ? "pslverr" : "okay"})); }

bool Fcov::write(const std::string& path) const {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) return false;
  for (size_t n = 0; n < names_.size(); n++) std::fprintf(file, "%s %lld\n", names_[n].c_str(), (long long)counts_[n]);
  return std::fclose(file) == 0;
}

int64_t Fcov::count(const std::string& name) const {
  auto it = index_.find(name);
  return it == index_.end() ? 0 : counts_[it->second];
}

size_t Fcov::bins_hit() const {
  size_t hit = 0;
  for (int64_t count : counts_) hit += count > 0;
  return hit;
}

}  // namespace tb
