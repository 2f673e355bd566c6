// Microcode assembler

#include "ucode.h"

#include <fstream>
#include <sstream>

extern "C" {
#include "pfh_regs.h"
}

void microword_put(Microword &word, uint32_t lsb, uint32_t width, uint64_t value) {
  for (uint32_t i = 0; i < width; ++i) {
    uint32_t bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) word[bit / 32] |= mask;
    else word[bit / 32] &= ~mask;
  }
}

uint64_t microword_get(const Microword &word, uint32_t lsb, uint32_t width) {
  uint64_t value = 0;
  for (uint32_t i = 0; i < width; ++i) {
    uint32_t bit = lsb + i;
    value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

namespace {

struct Source {
  std::string path;
  int line = 0;
};

struct PendingTarget {
  uint32_t word;
  std::string label;
  int line;
};

std::string trim(const std::string &text) {
  size_t begin = text.find_first_not_of(" \t");
  if (begin == std::string::npos) return "";
  size_t end = text.find_last_not_of(" \t\r");
  return text.substr(begin, end - begin + 1);
}

std::vector<std::string> split(const std::string &text, char separator) {
  std::vector<std::string> parts;
  std::string part;
  std::istringstream stream(text);
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

bool parse_number(const std::string &text, uint64_t &value) {
  if (text.empty()) return false;
  char *end = nullptr;
  value = strtoull(text.c_str(), &end, 0);
  return end && *end == '\0';
}

// Key=value options and bare flags of one microword part
struct Options {
  std::map<std::string, std::string> values;
  std::vector<std::string> flags;
  bool has(const std::string &key) const { return values.count(key) != 0; }
  bool flag(const std::string &name) const {
    for (auto &f : flags)
      if (f == name) return true;
    return false;
  }
};

Options parse_options(const std::vector<std::string> &tokens, size_t first) {
  Options options;
  for (size_t i = first; i < tokens.size(); ++i) {
    size_t eq = tokens[i].find('=');
    if (eq == std::string::npos) options.flags.push_back(tokens[i]);
    else options.values[tokens[i].substr(0, eq)] = tokens[i].substr(eq + 1);
  }
  return options;
}

std::vector<std::string> tokens_of(const std::string &text) {
  std::vector<std::string> tokens;
  std::istringstream stream(text);
  std::string token;
  while (stream >> token) tokens.push_back(token);
  return tokens;
}

}  // namespace

bool assemble_microcode(const std::string &path, MicroProgram &program, std::string &error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  program = MicroProgram();
  std::vector<PendingTarget> pending;
  std::vector<std::pair<uint32_t, std::string>> entries;
  std::string raw;
  int line_number = 0;
  auto fail = [&](const std::string &message) {
    error = path + ":" + std::to_string(line_number) + ": " + message;
    return false;
  };

  while (std::getline(file, raw)) {
    ++line_number;
    std::string text = trim(raw.substr(0, raw.find('#')));
    if (text.empty()) continue;

    // Directives
    std::vector<std::string> head = tokens_of(text);
    if (head[0] == "program" && head.size() == 2) {
      program.name = head[1];
      continue;
    }
    if (head[0] == "type_offset" && head.size() == 2) {
      uint64_t value;
      if (!parse_number(head[1], value) || value > PFH_SLOT_CFG_TYPE_OFFSET_MASK)
        return fail("bad type offset");
      program.type_offset = uint32_t(value);
      continue;
    }
    if (head[0] == "entry" && head.size() == 3) {
      uint64_t type;
      if (!parse_number(head[1], type) || type >= PFH_JT_ENTRIES) return fail("bad type byte");
      entries.push_back({uint32_t(type), head[2]});
      continue;
    }

    // Labels
    if (text.back() == ':' && head.size() == 1) {
      std::string label = text.substr(0, text.size() - 1);
      if (program.labels.count(label)) return fail("label " + label + " defined twice");
      program.labels[label] = uint32_t(program.words.size());
      continue;
    }

    // Microword parts
    Microword word{0, 0, 0, 0};
    for (uint32_t slot = 0; slot < 4; ++slot)
      microword_put(word, PFH_UW_SLOT_LSB(slot) + PFH_UW_SLOT_DEST, 6, PFH_DEST_NONE);
    microword_put(word, PFH_UW_CONV_LSB + PFH_UW_CONV_DEST, 6, PFH_DEST_NONE);
    uint32_t next_slot = 0;
    bool have_sequence = false;
    uint32_t index = uint32_t(program.words.size());

    for (const std::string &part_text : split(text, ';')) {
      std::vector<std::string> tokens = tokens_of(part_text);
      if (tokens.empty()) continue;
      const std::string &op = tokens[0];
      uint64_t value = 0;

      if (op == "x") {
        Options options = parse_options(tokens, 1);
        uint32_t slot = next_slot++;
        if (options.has("slot")) {
          if (!parse_number(options.values["slot"], value) || value > 3) return fail("bad slot");
          slot = uint32_t(value);
        }
        if (slot > 3) return fail("more than four extract slots");
        uint32_t lsb = PFH_UW_SLOT_LSB(slot);
        uint64_t dest = PFH_DEST_NONE, width = 1, offset = 0;
        if (options.has("dest") && !parse_number(options.values["dest"], dest)) return fail("bad dest");
        if (options.has("w") && (!parse_number(options.values["w"], width) || width < 1 || width > 8))
          return fail("bad width");
        bool field_mode = options.has("field");
        if (field_mode) {
          if (!parse_number(options.values["field"], offset) || offset > 63) return fail("bad field");
        } else if (!options.has("off") || !parse_number(options.values["off"], offset) || offset > 63) {
          return fail("bad offset");
        }
        microword_put(word, lsb + PFH_UW_SLOT_DEST, 6, dest);
        microword_put(word, lsb + PFH_UW_SLOT_WIDTH, 3, width - 1);
        microword_put(word, lsb + PFH_UW_SLOT_BIG_ENDIAN, 1, options.flag("be"));
        microword_put(word, lsb + PFH_UW_SLOT_SIGN, 1, options.flag("signed"));
        microword_put(word, lsb + PFH_UW_SLOT_FIELD_MODE, 1, field_mode);
        microword_put(word, lsb + PFH_UW_SLOT_OFFSET, 6, offset);
        continue;
      }

      if (op == "conv") {
        if (tokens.size() < 2) return fail("converter kind missing");
        Options options = parse_options(tokens, 2);
        uint64_t kind, len = 0, dest = PFH_DEST_NONE, scale = 0, offset = 0;
        if (tokens[1] == "ascii") {
          kind = PFH_CONV_ASCII;
          if (options.has("len") && (!parse_number(options.values["len"], len) || len > 32))
            return fail("bad ascii length");
          len &= 0x1F;
        } else if (tokens[1] == "varint") {
          kind = PFH_CONV_VARINT;
          len = PFH_CONV_LEN_VARINT(options.flag("signed"));
        } else if (tokens[1] == "binary") {
          kind = PFH_CONV_BINARY;
          uint64_t width = 8;
          if (options.has("w") && (!parse_number(options.values["w"], width) || width < 1 || width > 8))
            return fail("bad width");
          len = PFH_CONV_LEN_BINARY(width, options.flag("be"), options.flag("signed"));
        } else {
          return fail("unknown converter " + tokens[1]);
        }
        if (options.has("dest") && !parse_number(options.values["dest"], dest)) return fail("bad dest");
        if (options.has("scale") && (!parse_number(options.values["scale"], scale) || scale > 31))
          return fail("bad scale");
        bool field_mode = options.has("field");
        if (field_mode) {
          if (!parse_number(options.values["field"], offset) || offset > 63) return fail("bad field");
        } else if (!options.has("off") || !parse_number(options.values["off"], offset) || offset > 63) {
          return fail("bad offset");
        }
        uint32_t lsb = PFH_UW_CONV_LSB;
        microword_put(word, lsb + PFH_UW_CONV_DEST, 6, dest);
        microword_put(word, lsb + PFH_UW_CONV_SCALE, 5, scale);
        microword_put(word, lsb + PFH_UW_CONV_LEN, 5, len);
        microword_put(word, lsb + PFH_UW_CONV_OFFSET, 6, offset);
        microword_put(word, lsb + PFH_UW_CONV_FIELD_MODE, 1, field_mode);
        microword_put(word, lsb + PFH_UW_CONV_OP, 2, kind);
        continue;
      }

      if (op == "adv") {
        if (tokens.size() != 3 || !parse_number(tokens[2], value) || value > 63) return fail("bad advance");
        uint64_t kind;
        if (tokens[1] == "bytes") kind = PFH_ADV_BYTES;
        else if (tokens[1] == "fields") kind = PFH_ADV_FIELDS;
        else if (tokens[1] == "conv") kind = PFH_ADV_CONV;
        else return fail("unknown advance " + tokens[1]);
        microword_put(word, PFH_UW_ADV_KIND, 2, kind);
        microword_put(word, PFH_UW_ADV_AMOUNT, 6, value);
        continue;
      }

      // Sequencing parts
      if (op == "next" || op == "end" || op == "jump" || op == "branch") {
        if (have_sequence) return fail("two sequencing parts");
        have_sequence = true;
        Options options = parse_options(tokens, 1);
        uint64_t sequence_op = op == "next" ? PFH_SEQ_NEXT
                             : op == "end"  ? PFH_SEQ_END
                             : op == "jump" ? PFH_SEQ_JUMP
                                            : PFH_SEQ_BRANCH;
        microword_put(word, PFH_UW_SEQ_OP, 2, sequence_op);
        if (op == "branch") {
          static const std::map<std::string, uint64_t> conditions = {
              {"eq", PFH_COND_EQ}, {"ne", PFH_COND_NE}, {"lt", PFH_COND_LT}, {"ge", PFH_COND_GE}};
          if (!options.has("if") || !conditions.count(options.values["if"])) return fail("bad condition");
          uint64_t compare_slot, immediate;
          if (!options.has("slot") || !parse_number(options.values["slot"], compare_slot) || compare_slot > 3)
            return fail("bad compare slot");
          if (!options.has("imm") || !parse_number(options.values["imm"], immediate) || immediate > 255)
            return fail("bad immediate");
          microword_put(word, PFH_UW_COND, 2, conditions.at(options.values["if"]));
          microword_put(word, PFH_UW_CMP_SLOT, 2, compare_slot);
          microword_put(word, PFH_UW_IMM, 8, immediate);
        } else if (options.has("action")) {
          uint64_t action;
          if (!parse_number(options.values["action"], action) || action > 255) return fail("bad action");
          microword_put(word, PFH_UW_COND, 2, PFH_COND_WRITE_ACTION);
          microword_put(word, PFH_UW_IMM, 8, action);
        }
        if (op == "jump" || op == "branch") {
          if (!options.has("to")) return fail("target missing");
          pending.push_back({index, options.values["to"], line_number});
        }
        continue;
      }

      return fail("unknown part '" + op + "'");
    }
    program.words.push_back(word);
    if (program.words.size() > PFH_UC_WORDS) return fail("program exceeds the slot");
  }

  // Resolve targets and the jump table
  for (auto &target : pending) {
    line_number = target.line;
    if (!program.labels.count(target.label)) return fail("unknown label " + target.label);
    microword_put(program.words[target.word], PFH_UW_TARGET, 9, program.labels[target.label]);
  }
  for (auto &entry : entries) {
    if (!program.labels.count(entry.second)) {
      error = path + ": jump table names unknown label " + entry.second;
      return false;
    }
    program.jump_table[entry.first] = program.labels[entry.second];
  }
  if (program.words.empty()) {
    error = path + ": no microwords";
    return false;
  }
  return true;
}

int straight_path_length(const MicroProgram &program, uint32_t start) {
  uint32_t pc = start;
  for (int steps = 1; steps <= int(PFH_UC_WORDS); ++steps) {
    if (pc >= program.words.size()) return -1;
    uint64_t op = microword_get(program.words[pc], PFH_UW_SEQ_OP, 2);
    if (op == PFH_SEQ_END) return steps;
    if (op == PFH_SEQ_BRANCH) return -1;
    pc = op == PFH_SEQ_JUMP ? uint32_t(microword_get(program.words[pc], PFH_UW_TARGET, 9)) : (pc + 1) % PFH_UC_WORDS;
  }
  return -1;
}
