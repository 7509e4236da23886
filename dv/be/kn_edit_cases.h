// Edit cases written by the scapy generator
#ifndef KN_EDIT_CASES_H
#define KN_EDIT_CASES_H

#include <cstdint>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "kn_edit_model.h"

namespace kn {

struct WrongChecksum {
  unsigned output_offset;
  unsigned input_offset;
  uint16_t input_correct;
};

struct EditCase {
  std::string name;
  uint32_t result = 0;
  EditWords edit{};
  Bytes input;
  Bytes expected;
  std::vector<WrongChecksum> wrong;
};

inline Bytes bytes_from_hex(const std::string& text) {
  Bytes out;
  if (text == "-") return out;
  for (size_t i = 0; i + 1 < text.size(); i += 2) {
    out.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  }
  return out;
}

inline bool load_edit_cases(const std::string& path, std::vector<EditCase>* cases) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    EditCase item;
    std::string text;
    fields >> item.name >> text;
    item.result = static_cast<uint32_t>(std::stoul(text, nullptr, 16));
    for (auto& word : item.edit) {
      fields >> text;
      word = static_cast<uint32_t>(std::stoul(text, nullptr, 16));
    }
    fields >> text;
    item.input = bytes_from_hex(text);
    fields >> text;
    item.expected = bytes_from_hex(text);
    fields >> text;
    std::istringstream list(text == "-" ? "" : text);
    std::string entry;
    while (std::getline(list, entry, ',')) {
      WrongChecksum wrong{};
      unsigned correct = 0;
      std::sscanf(entry.c_str(), "%u:%u:%x", &wrong.output_offset, &wrong.input_offset, &correct);
      wrong.input_correct = static_cast<uint16_t>(correct);
      item.wrong.push_back(wrong);
    }
    cases->push_back(item);
  }
  return !cases->empty();
}

}  // namespace kn

#endif
