// Engine program images
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace kn {

// Expected retire of a directed case, read from its .kn_expect section
struct Expectation {
  uint32_t fault = 0;
  uint32_t results = 0;
  uint32_t result[2] = {};
  uint32_t done = 0;
  uint32_t instructions = 0;
  std::vector<std::pair<uint32_t, uint32_t>> bank;
};

struct Image {
  std::string name;
  std::vector<uint32_t> imem;
  std::vector<uint32_t> dmem;
  std::vector<uint32_t> dispatch;
  bool has_expectation = false;
  Expectation expect;
};

bool read_words(const std::string &path, std::vector<uint32_t> *words);

// Load STEM.imem.bin, STEM.dmem.bin and, where present, STEM.dispatch.bin and STEM.expect.bin
bool load_image(const std::string &stem, Image *image, std::string *error);

std::vector<std::string> list_stems(const std::string &directory, const std::string &suffix);

}  // namespace kn
