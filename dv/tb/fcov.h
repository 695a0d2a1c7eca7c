// Functional coverage bins
#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace tb {

enum class ReadKind { kHost, kPartialWrite, kMaintenance };
enum class Outcome { kClean, kCorrected, kUncorrectable, kPoisoned };
enum class BeatPosition { kFirst, kMiddle, kLast };

// Named counters, every one declared up front so that a bin no test hits is still listed
class Fcov {
 public:
  static Fcov& get();

  // Count one hit of a declared bin; an undeclared name is a harness error
  void hit(const std::string& name, int64_t count = 1);
  // Record a legal spacing of a timing rule of the checker, keyed by the rule's string literal, by its cycles
  // past the bound; a spacing at the bound hits the rule's bin
  void rule_spacing(const char* rule, int64_t slack);
  // Smallest slack seen of a rule bin; false when the rule never saw a legal spacing
  bool closest(const std::string& name, int64_t& slack) const;
  // Print the closest spacing of every rule that was seen but never at its bound
  void print_closest() const;

  // Groups filled by the monitors
  void phy_row(const char* command, const char* state);
  void phy_col(const char* command, const char* state);
  void turn(bool to_write, const char* cause);
  void refresh(bool all_bank, double owed, int temp);
  void power(const char* event);
  void phy_update(int power_state);
  void axi_burst(bool write, int burst, int size, int len);
  void axi_strobe(uint64_t strobe, uint64_t lanes);
  void axi_id(bool write, bool reused);
  void axi_backpressure(const char* channel);
  void axi_error(bool write, int resp, BeatPosition position);
  void ecc_read(int slot_class, ReadKind kind, Outcome outcome);
  void ecc_full_write(int slot_class);
  void ecc_poisoned_write(int slot_class);
  void ccol(const char* event);
  // Line of a host request against the migrator's line: below (-1), the same (0) or above (1)
  void migrate_binding(bool write, int relation);
  void apb(bool write, bool slverr);

  // Write every bin as "name count" lines; false when the file cannot be written
  bool write(const std::string& path) const;
  int64_t count(const std::string& name) const;
  size_t bins() const { return names_.size(); }
  size_t bins_hit() const;

 private:
  Fcov();
  void declare(const std::string& name);
  size_t rule_index(const char* rule);

  std::vector<std::string> names_;
  std::vector<int64_t> counts_;
  std::unordered_map<std::string, size_t> index_;
  std::unordered_map<const char*, size_t> rules_;
  // Smallest slack and number of spacings per bin, used by the rule bins only
  std::vector<std::pair<int64_t, int64_t>> closest_;

  // Bins hit every cycle, by channel, command and state, strobe, and class, kind and outcome
  size_t backpressure_bins_[5] = {};
  size_t column_bins_[4][2] = {};
  size_t strobe_bins_[3] = {};
  size_t read_bins_[4][3][4] = {};
};

}  // namespace tb
