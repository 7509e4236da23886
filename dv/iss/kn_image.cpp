// Engine program images
#include "kn_image.h"

#include <algorithm>
#include <dirent.h>
#include <fstream>
#include <iterator>

namespace kn {

namespace {
constexpr uint32_t kExpectMagic = 0x4b4e5845;

bool file_exists(const std::string &path) {
  std::ifstream file(path, std::ios::binary);
  return file.good();
}
}  // namespace

bool read_words(const std::string &path, std::vector<uint32_t> *words) {
  std::ifstream file(path, std::ios::binary);
  if (!file) return false;
  std::vector<unsigned char> bytes((std::istreambuf_iterator<char>(file)),
                                   std::istreambuf_iterator<char>());
  words->assign((bytes.size() + 3) / 4, 0);
  for (size_t i = 0; i < bytes.size(); ++i) (*words)[i / 4] |= uint32_t(bytes[i]) << (8 * (i % 4));
  return true;
}

bool load_image(const std::string &stem, Image *image, std::string *error) {
  image->name = stem.substr(stem.find_last_of('/') + 1);
  if (!read_words(stem + ".imem.bin", &image->imem)) {
    *error = "cannot read " + stem + ".imem.bin";
    return false;
  }

  // An image without data has an empty dmem file or none at all
  image->dmem.clear();
  if (file_exists(stem + ".dmem.bin")) read_words(stem + ".dmem.bin", &image->dmem);
  image->dispatch.clear();
  if (file_exists(stem + ".dispatch.bin")) read_words(stem + ".dispatch.bin", &image->dispatch);

  // Parse the expectation header and its bank pairs
  image->has_expectation = false;
  std::vector<uint32_t> expect;
  if (file_exists(stem + ".expect.bin") && read_words(stem + ".expect.bin", &expect) &&
      !expect.empty()) {
    if (expect.size() < 7 || expect[0] != kExpectMagic || (expect.size() - 7) % 2 != 0) {
      *error = "bad expectation section in " + stem;
      return false;
    }
    Expectation &e = image->expect;
    e.fault = expect[1];
    e.results = expect[2];
    e.result[0] = expect[3];
    e.result[1] = expect[4];
    e.done = expect[5];
    e.instructions = expect[6];
    e.bank.clear();
    for (size_t i = 7; i < expect.size(); i += 2) e.bank.emplace_back(expect[i], expect[i + 1]);
    image->has_expectation = true;
  }
  return true;
}

std::vector<std::string> list_stems(const std::string &directory, const std::string &suffix) {
  std::vector<std::string> stems;
  DIR *dir = opendir(directory.c_str());
  if (!dir) return stems;
  while (dirent *entry = readdir(dir)) {
    std::string name = entry->d_name;
    if (name.size() > suffix.size() &&
        name.compare(name.size() - suffix.size(), suffix.size(), suffix) == 0) {
      stems.push_back(directory + "/" + name.substr(0, name.size() - suffix.size()));
    }
  }
  closedir(dir);
  std::sort(stems.begin(), stems.end());
  return stems;
}

}  // namespace kn
