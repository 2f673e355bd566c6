// Microcode assembler

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

using Microword = std::array<uint32_t, 4>;

struct MicroProgram {
  std::string name;
  uint32_t type_offset = 0;
  std::vector<Microword> words;
  std::map<uint32_t, uint32_t> jump_table;  // type byte to start
  std::map<std::string, uint32_t> labels;
};

// Assembles a program from the text form kept with the test cases. Returns
// false with "file:line: message" on the first fault.
bool assemble_microcode(const std::string &path, MicroProgram &program, std::string &error);

// Places a value into a 128-bit microword.
void microword_put(Microword &word, uint32_t lsb, uint32_t width, uint64_t value);
uint64_t microword_get(const Microword &word, uint32_t lsb, uint32_t width);

// Microwords from start to end of a program without branches, or -1.
int straight_path_length(const MicroProgram &program, uint32_t start);
