// Register chapter and header readers
#pragma once

#include <cctype>
#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <regex>
#include <sstream>
#include <string>
#include <vector>

namespace tb {

struct RegField {
  std::string name;  // empty for a whole-register field
  int lsb = 0;
  int width = 0;
  uint32_t reset = 0;
  bool reset_known = false;
  uint32_t mask() const { return width >= 32 ? 0xffffffffu : ((1u << width) - 1) << lsb; }
};

struct RegSpec {
  std::string window;  // CSR, RAS or DEFECT
  std::string name;    // as in the chapter, without the index list
  std::vector<std::string> vars;
  uint32_t base = 0;
  std::map<std::string, uint32_t> stride;
  std::map<std::string, std::pair<uint32_t, uint32_t>> range;  // index ranges that the chapter gives
  std::string access;
  std::string reset_text;
  std::vector<RegField> fields;
  bool per_pc_fields = false;  // POWER_STATUS: two bits per PC
  bool irq_fields = false;     // fields listed in an interrupt source table

  uint32_t offset(const std::map<std::string, uint32_t>& index) const {
    uint32_t at = base;
    for (const auto& [var, step] : stride) at += step * index.at(var);
    return at;
  }
  uint32_t field_mask() const {
    uint32_t mask = 0;
    for (const RegField& f : fields) mask |= f.mask();
    return mask;
  }
  bool reset_known() const {
    if (fields.empty()) return false;
    for (const RegField& f : fields)
      if (!f.reset_known) return false;
    return true;
  }
  uint32_t reset() const {
    uint32_t value = 0;
    for (const RegField& f : fields) value |= (f.reset << f.lsb) & f.mask();
    return value;
  }
  std::string header_name() const {
    std::string short_name = name;
    if (short_name.rfind(window + "_", 0) == 0) short_name = short_name.substr(window.size() + 1);
    return "LK_" + window + "_" + short_name;
  }
};

struct IrqSource {
  int bit = 0;
  std::string name;
};

struct RegChapter {
  std::vector<RegSpec> regs;
  std::vector<IrqSource> csr_irqs;
  std::vector<IrqSource> ras_irqs;
  std::string text;
  std::vector<std::string> problems;
};

inline std::string trim(const std::string& s) {
  size_t a = 0, b = s.size();
  while (a < b && std::isspace(static_cast<unsigned char>(s[a]))) a++;
  while (b > a && std::isspace(static_cast<unsigned char>(s[b - 1]))) b--;
  return s.substr(a, b - a);
}

inline std::string unquote(const std::string& s) {
  std::string out;
  for (char c : s)
    if (c != '`') out += c;
  return trim(out);
}

inline bool read_text(const std::string& path, std::string& text) {
  std::ifstream in(path);
  if (!in) return false;
  std::stringstream buffer;
  buffer << in.rdbuf();
  text = buffer.str();
  return true;
}

// Numbers as the chapter writes them: 0x1F, 1,024, 8192
inline bool parse_number(const std::string& text, uint32_t& value) {
  std::string s;
  for (char c : trim(text))
    if (c != ',') s += c;
  if (s.empty()) return false;
  char* end = nullptr;
  const unsigned long v = std::strtoul(s.c_str(), &end, 0);
  if (*end != '\0') return false;
  value = uint32_t(v);
  return true;
}

// List-table rows of the chapter, each a list of cells, with the table title
struct ListTable {
  std::string title;
  std::vector<std::vector<std::string>> rows;
};

inline std::vector<ListTable> list_tables(const std::string& text) {
  std::vector<ListTable> tables;
  std::istringstream in(text);
  std::string line;
  ListTable* table = nullptr;
  while (std::getline(in, line)) {
    if (line.rfind(".. list-table::", 0) == 0) {
      tables.push_back(ListTable{trim(line.substr(15)), {}});
      table = &tables.back();
      continue;
    }
    if (!table) continue;
    if (line.rfind("   * -", 0) == 0) {
      table->rows.push_back({trim(line.substr(6))});
    } else if (line.rfind("     -", 0) == 0 && !table->rows.empty()) {
      table->rows.back().push_back(trim(line.substr(6)));
    } else if (line.rfind("       ", 0) == 0 && !table->rows.empty()) {
      table->rows.back().back() += " " + trim(line);
    } else if (!trim(line).empty() && line[0] != ' ') {
      table = nullptr;
    }
  }
  return tables;
}

// Offsets such as 0x1040 + 4 n and 0x2000 + 16 p + 4 w
inline bool parse_offset(const std::string& text, RegSpec& reg) {
  std::stringstream terms(text);
  std::string term;
  bool first = true;
  while (std::getline(terms, term, '+')) {
    term = trim(term);
    if (first) {
      if (!parse_number(term, reg.base)) return false;
      first = false;
      continue;
    }
    std::smatch m;
    if (!std::regex_match(term, m, std::regex(R"((\d+)\s+([a-z]))"))) return false;
    reg.stride[m[2]] = uint32_t(std::stoul(m[1]));
  }
  return !first;
}

inline std::string window_of(uint32_t offset) {
  if (offset < 0x1000) return "CSR";
  if (offset < 0x2000) return "RAS";
  return "DEFECT";
}

// Fields such as MINOR [7:0], MAJOR [15:8] and resets such as 1, 1 or 0x17100707
inline void parse_fields(const std::string& field_text, RegSpec& reg, std::vector<std::string>& problems) {
  if (field_text == "see below") {
    reg.irq_fields = true;
    return;
  }
  if (field_text.find("n at [") != std::string::npos) {
    reg.per_pc_fields = true;
    for (int pc = 0; pc < 8; pc++) reg.fields.push_back(RegField{"PC" + std::to_string(pc), 2 * pc, 2});
    return;
  }
  const std::regex field_re(R"(([A-Z][A-Z0-9_]*)?\s*\[(\d+)(?::(\d+))?\])");
  auto begin = std::sregex_iterator(field_text.begin(), field_text.end(), field_re);
  int count = 0;
  for (auto it = begin; it != std::sregex_iterator(); ++it, ++count) {
    const std::smatch& m = *it;
    RegField f;
    f.name = m[1];
    const int hi = std::stoi(m[2]);
    const int lo = m[3].matched ? std::stoi(m[3]) : hi;
    f.lsb = lo;
    f.width = hi - lo + 1;
    reg.fields.push_back(f);
  }
  if (count == 0) problems.push_back("register " + reg.name + ": cannot read the field list '" + field_text + "'");
}

// Index ranges written as "c (1 to 3)" or "(p = 0 to 7, w = 0 to 3)" in a register's description
inline void parse_ranges(const std::string& text, RegSpec& reg) {
  static const std::regex pattern(R"(\b([a-z])(?: =|) \(?(\d+) to (\d+)\b)");
  for (std::sregex_iterator it(text.begin(), text.end(), pattern), end; it != end; ++it) {
    const std::string var = (*it)[1];
    if (!reg.stride.count(var) || reg.range.count(var)) continue;
    reg.range[var] = {uint32_t(std::stoul((*it)[2])), uint32_t(std::stoul((*it)[3]))};
  }
}

inline void parse_resets(const std::string& reset_text, RegSpec& reg, size_t first_field) {
  const size_t count = reg.fields.size() - first_field;
  if (count == 0) return;
  uint32_t whole = 0;
  if (first_field == 0 && reg.fields.size() > 1 && reset_text.find(", ") == std::string::npos &&
      parse_number(reset_text, whole)) {
    // One value for a register of several fields
    for (RegField& f : reg.fields) {
      f.reset = (whole & f.mask()) >> f.lsb;
      f.reset_known = true;
    }
    return;
  }
  std::vector<std::string> parts;
  std::stringstream list(reset_text);
  std::string part;
  while (std::getline(list, part, ',')) parts.push_back(trim(part));
  if (parts.size() != count) {
    // A single number with a thousands separator, or text
    uint32_t value = 0;
    if (count == 1 && parse_number(reset_text, value)) {
      reg.fields.back().reset = value;
      reg.fields.back().reset_known = true;
    }
    return;
  }
  for (size_t k = 0; k < count; k++) {
    uint32_t value = 0;
    if (parse_number(parts[k], value)) {
      reg.fields[first_field + k].reset = value;
      reg.fields[first_field + k].reset_known = true;
    }
  }
}

inline RegChapter read_chapter(const std::string& path) {
  RegChapter chapter;
  if (!read_text(path, chapter.text)) {
    chapter.problems.push_back("cannot read " + path);
    return chapter;
  }
  for (const ListTable& table : list_tables(chapter.text)) {
    if (table.rows.empty()) continue;
    const auto& head = table.rows.front();
    if (head.size() >= 3 && head[0] == "Bit" && head[1] == "Name") {
      auto& list = table.title.find("RAS") != std::string::npos ? chapter.ras_irqs : chapter.csr_irqs;
      for (size_t r = 1; r < table.rows.size(); r++) {
        uint32_t bit = 0;
        if (parse_number(table.rows[r][0], bit)) list.push_back(IrqSource{int(bit), unquote(table.rows[r][1])});
      }
      continue;
    }
    if (head.size() < 5 || head[0] != "Offset") continue;
    for (size_t r = 1; r < table.rows.size(); r++) {
      std::vector<std::string> row = table.rows[r];
      row.resize(6);
      if (!row[0].empty()) {
        RegSpec reg;
        std::string name = unquote(row[1]);
        const size_t paren = name.find('(');
        if (paren != std::string::npos) name = name.substr(0, paren);
        reg.name = name;
        if (!parse_offset(row[0], reg)) {
          chapter.problems.push_back("register " + name + ": cannot read the offset '" + row[0] + "'");
          continue;
        }
        for (const auto& [var, step] : reg.stride) reg.vars.push_back(var);
        reg.window = window_of(reg.base);
        reg.access = row[3];
        reg.reset_text = row[4];
        chapter.regs.push_back(reg);
      } else if (chapter.regs.empty()) {
        continue;
      }
      RegSpec& reg = chapter.regs.back();
      parse_ranges(row[5], reg);
      if (!row[0].empty() || !row[2].empty()) {
        const size_t first = reg.fields.size();
        parse_fields(row[2], reg, chapter.problems);
        parse_resets(row[4], reg, first);
        if (row[0].empty() && row[3] != reg.access)
          reg.access = reg.access + "/" + row[3];
      }
    }
  }

  // The profile mask read-back of the controller window is given in prose
  std::smatch m;
  if (std::regex_search(chapter.text, m, std::regex(R"(The 32 words at (0x[0-9A-Fa-f]+) \+ 16 p \+ 4 w)"))) {
    RegSpec reg;
    reg.window = "CSR";
    reg.name = "PROFILE_MASK";
    parse_number(m[1], reg.base);
    reg.stride = {{"p", 16}, {"w", 4}};
    reg.vars = {"p", "w"};
    std::smatch ranges;
    if (std::regex_search(chapter.text, ranges, std::regex(R"(The 32 words at [^)]*\))"))) parse_ranges(ranges[0], reg);
    reg.access = "RO";
    reg.reset_text = "see below";
    reg.fields.push_back(RegField{"", 0, 32});
    chapter.regs.push_back(reg);
  } else {
    chapter.problems.push_back("the profile mask read-back words of the controller window are not described");
  }
  return chapter;
}

// C preprocessor constants of the register header, evaluated on demand
class HeaderMacros {
 public:
  struct Macro {
    std::vector<std::string> params;
    std::string body;
    bool function = false;
  };

  bool load(const std::string& path) {
    std::string text;
    if (!read_text(path, text)) return false;
    std::string joined;
    for (size_t k = 0; k < text.size(); k++) {
      if (text[k] == '\\' && k + 1 < text.size() && text[k + 1] == '\n') {
        k++;
        continue;
      }
      joined += text[k];
    }
    std::istringstream in(joined);
    std::string line;
    const std::regex define_re(R"(^\s*#define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s*(.*)$)");
    while (std::getline(in, line)) {
      std::smatch m;
      if (!std::regex_match(line, m, define_re)) continue;
      Macro macro;
      macro.function = m[2].matched;
      std::stringstream params(m[3].str());
      std::string p;
      while (std::getline(params, p, ',')) macro.params.push_back(trim(p));
      macro.body = trim(m[4]);
      names_.push_back(m[1]);
      macros_[m[1]] = macro;
    }
    return true;
  }

  const std::vector<std::string>& names() const { return names_; }
  bool has(const std::string& name) const { return macros_.count(name) != 0; }
  const Macro& get(const std::string& name) const { return macros_.at(name); }

  // Value of a macro, with arguments for a function-like one
  bool value(const std::string& name, const std::vector<uint64_t>& args, uint64_t& out) const {
    auto it = macros_.find(name);
    if (it == macros_.end() || it->second.body.empty()) return false;
    if (it->second.params.size() != args.size()) return false;
    std::map<std::string, uint64_t> bound;
    for (size_t k = 0; k < args.size(); k++) bound[it->second.params[k]] = args[k];
    Parser parser{*this, it->second.body, 0, bound, true};
    out = parser.ternary();
    parser.skip();
    return parser.ok && parser.at == parser.text.size();
  }
  bool value(const std::string& name, uint64_t& out) const { return value(name, {}, out); }

 private:
  struct Parser {
    const HeaderMacros& macros;
    std::string text;
    size_t at;
    std::map<std::string, uint64_t> bound;
    bool ok;

    void skip() {
      while (at < text.size() && std::isspace(static_cast<unsigned char>(text[at]))) at++;
    }
    bool eat(const char* token) {
      skip();
      const size_t n = std::strlen(token);
      if (text.compare(at, n, token) != 0) return false;
      // Do not take the first character of a two-character operator
      if (n == 1 && at + 1 < text.size()) {
        const char next = text[at + 1];
        if ((token[0] == '<' && next == '<') || (token[0] == '>' && next == '>') ||
            (token[0] == '|' && next == '|') || (token[0] == '&' && next == '&') || (token[0] == '=' && next == '='))
          return false;
      }
      at += n;
      return true;
    }
    uint64_t ternary() {
      const uint64_t c = logical_or();
      if (!eat("?")) return c;
      const uint64_t a = ternary();
      if (!eat(":")) ok = false;
      const uint64_t b = ternary();
      return c ? a : b;
    }
    uint64_t logical_or() {
      uint64_t v = logical_and();
      while (eat("||")) v = (logical_and() != 0) | (v != 0);
      return v;
    }
    uint64_t logical_and() {
      uint64_t v = bit_or();
      while (eat("&&")) v = (bit_or() != 0) & (v != 0);
      return v;
    }
    uint64_t bit_or() {
      uint64_t v = bit_and();
      while (eat("|")) v |= bit_and();
      return v;
    }
    uint64_t bit_and() {
      uint64_t v = equality();
      while (eat("&")) v &= equality();
      return v;
    }
    uint64_t equality() {
      uint64_t v = shift();
      for (;;) {
        if (eat("==")) v = v == shift();
        else if (eat("!=")) v = v != shift();
        else return v;
      }
    }
    uint64_t shift() {
      uint64_t v = additive();
      for (;;) {
        if (eat("<<")) v <<= additive();
        else if (eat(">>")) v >>= additive();
        else return v;
      }
    }
    uint64_t additive() {
      uint64_t v = term();
      for (;;) {
        if (eat("+")) v += term();
        else if (eat("-")) v -= term();
        else return v;
      }
    }
    uint64_t term() {
      uint64_t v = unary();
      while (eat("*")) v *= unary();
      return v;
    }
    uint64_t unary() {
      if (eat("~")) return uint32_t(~unary());
      if (eat("(")) {
        const uint64_t v = ternary();
        if (!eat(")")) ok = false;
        return v;
      }
      skip();
      if (at < text.size() && std::isdigit(static_cast<unsigned char>(text[at]))) {
        char* end = nullptr;
        const uint64_t v = std::strtoull(text.c_str() + at, &end, 0);
        at = size_t(end - text.c_str());
        while (at < text.size() && (text[at] == 'u' || text[at] == 'U' || text[at] == 'l' || text[at] == 'L')) at++;
        return v;
      }
      size_t end = at;
      while (end < text.size() && (std::isalnum(static_cast<unsigned char>(text[end])) || text[end] == '_')) end++;
      if (end == at) {
        ok = false;
        return 0;
      }
      const std::string name = text.substr(at, end - at);
      at = end;
      auto b = bound.find(name);
      if (b != bound.end()) return b->second;
      std::vector<uint64_t> args;
      if (macros.has(name) && macros.get(name).function) {
        if (!eat("(")) ok = false;
        do {
          args.push_back(ternary());
        } while (eat(","));
        if (!eat(")")) ok = false;
      }
      uint64_t v = 0;
      if (!macros.value(name, args, v)) ok = false;
      return v;
    }
  };

  std::vector<std::string> names_;
  std::map<std::string, Macro> macros_;
};

}  // namespace tb
