// Random test frames for the back end
#ifndef KN_BE_FRAMES_H
#define KN_BE_FRAMES_H

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>

#include "kn_edit_model.h"

namespace kn {

struct FrameMix {
  unsigned bad_ip_percent = 4;
  unsigned bad_l4_percent = 4;
  unsigned fragment_percent = 3;

  // Untagged IPv4 with TCP or UDP only, cut or padded to exactly the length asked for
  bool plain = false;
};

Bytes plain_frame(std::mt19937_64& random, unsigned length);

// A frame of about the given length, never below 60 bytes
Bytes random_frame(std::mt19937_64& random, unsigned length, const FrameMix& mix);

// Bank words 8 to 23 with random addresses, ports, tag and MACs
EditWords random_edit_words(std::mt19937_64& random);

// A result word with a random destination and edits
uint32_t random_result(std::mt19937_64& random);

class PcapWriter {
 public:
  explicit PcapWriter(const std::string& path);
  ~PcapWriter();
  bool ok() const { return file_ != nullptr; }
  void write(const Bytes& frame, uint64_t cycle);
  unsigned count() const { return count_; }
  void close();

 private:
  std::FILE* file_ = nullptr;
  unsigned count_ = 0;
};

}  // namespace kn

#endif
