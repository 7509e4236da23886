// Back-end edit model
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace kn {

// One retire record as the reorder buffer sees it
struct EditRecord {
  std::vector<uint8_t> frame;
  int port = 0;
  uint64_t timestamp = 0;
  int results = 0;
  uint32_t result[2] = {0, 0};
  uint8_t edit[64] = {};  // bank bytes 32 to 95
  uint32_t hdr_info = 0;
  uint8_t punt_reason = 0;
};

struct OutFrame {
  bool host = false;
  std::vector<uint8_t> bytes;
  uint64_t tuser = 0;
  int shift = 0;  // length change of the frame in bytes
};

// Header info word layout
constexpr int kInfoProto = 0;
constexpr int kInfoL3 = 8;
constexpr int kInfoL4 = 16;
constexpr int kInfoKeyType = 25;
constexpr int kInfoVlans = 28;

// Outputs of a packet in send order
std::vector<OutFrame> ExpectedOutputs(const EditRecord& record);

// Recompute the IPv4 header and L4 checksums of an unfragmented frame from scratch; returns
// an empty string when they verify or when the frame has nothing to check
std::string VerifyChecksums(const std::vector<uint8_t>& frame, int l3, int l4, int proto);

}  // namespace kn
