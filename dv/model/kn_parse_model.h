// Parser reference model
#ifndef KN_PARSE_MODEL_H
#define KN_PARSE_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace kn {

constexpr unsigned kHeaderWindow = 128;
constexpr unsigned kKeyBytes = 40;
constexpr unsigned kFieldWords = 16;
constexpr uint64_t kCrc64Poly = 0x42F0E1EBA9EA3693ull;

enum MalformedCode : unsigned {
  kMalNone = 0,
  kMalL2Trunc = 1,
  kMalVlanDepth = 2,
  kMalIpv4Trunc = 3,
  kMalIpv4Version = 4,
  kMalIpv4Ihl = 5,
  kMalIpv4Csum = 6,
  kMalIpv4LenLong = 7,
  kMalIpv4LenShort = 8,
  kMalIpv6Trunc = 9,
  kMalIpv6Version = 10,
  kMalIpv6LenLong = 11,
  kMalIpv6ExtDepth = 12,
  kMalIpv6ExtTrunc = 13,
  kMalTcpTrunc = 14,
  kMalTcpOffset = 15,
  kMalUdpTrunc = 16,
  kMalUdpLen = 17,
  kMalIcmpTrunc = 18,
  kMalL4Csum = 19,
  kMalBeyondWindow = 20,
  kMalBufferError = 21,
};

enum PacketClass : unsigned {
  kClassOther = 0,
  kClassIpv4Tcp = 1,
  kClassIpv4Udp = 2,
  kClassIpv4Icmp = 3,
  kClassIpv4Other = 4,
  kClassIpv6Tcp = 5,
  kClassIpv6Udp = 6,
  kClassIpv6Icmp = 7,
  kClassIpv6Other = 8,
  kClassMalformed = 9,
  kClassArp = 10,
};

enum KeyType : unsigned { kKeyNone = 0, kKeyIpv4 = 1, kKeyIpv6 = 2 };

enum MalformedAction : unsigned {
  kActionFlow = 0,
  kActionNoFlow = 1,
  kActionDrop = 2,
  kActionPunt = 3,
};

struct ParseConfig {
  uint64_t seed = 0;
  uint64_t malformed_actions = 0;

  unsigned action(unsigned code) const;
  void set_action(unsigned code, unsigned value);
};

struct FrameInfo {
  unsigned port = 0;
  uint64_t timestamp = 0;
  bool reissued = false;
  bool buffer_error = false;
};

// Bank words 0 to 15 and the key as the parser hands them on. The care masks
// clear the bits that the specification leaves open for this packet.
struct ParseResult {
  std::array<uint32_t, kFieldWords> words{};
  std::array<uint32_t, kFieldWords> care{};
  std::array<uint8_t, kKeyBytes> key{};
  std::array<uint8_t, kKeyBytes> key_mask = full_key_mask();
  uint64_t hash = 0;
  bool key_care = false;
  bool hash_care = false;

  static std::array<uint8_t, kKeyBytes> full_key_mask() {
    std::array<uint8_t, kKeyBytes> mask{};
    mask.fill(0xFF);
    return mask;
  }

  unsigned code = kMalNone;
  unsigned packet_class = kClassOther;
  unsigned key_type = kKeyNone;
  bool direction = false;
  bool flow_key = false;
  unsigned vlan_tags = 0;
  unsigned l3_offset = 0;
  unsigned l4_offset = 0;
  unsigned protocol = 0;
  bool l4_checksum_checked = false;
  bool header_chain_passed = false;
};

struct FieldMismatch {
  std::string name;
  uint64_t expected = 0;
  uint64_t seen = 0;
};

ParseResult parse_frame(const uint8_t *frame, size_t length, const FrameInfo &info,
                        const ParseConfig &config);
ParseResult parse_frame(const std::vector<uint8_t> &frame, const FrameInfo &info,
                        const ParseConfig &config);

// Compare a parser output with the model and list every differing field.
std::vector<FieldMismatch> compare_parse(const ParseResult &expected,
                                         const std::array<uint32_t, kFieldWords> &words,
                                         const std::array<uint8_t, kKeyBytes> &key,
                                         uint64_t hash);

uint64_t flow_hash(const uint8_t *key, size_t length, uint64_t seed);

// Sixteen-bit one's-complement sum with end-around carry, bytes taken big-endian
// in pairs starting at an even offset.
uint16_t ones_sum(const uint8_t *data, size_t length, uint32_t start = 0);
uint16_t ones_add(uint16_t a, uint16_t b);

// Frame sum of the receive descriptor. It stops at the L3 end of an IPv4 or IPv6 frame
// when that end lies inside the frame, and covers the whole frame otherwise.
size_t frame_sum_end(const uint8_t *frame, size_t length);
uint16_t frame_sum(const uint8_t *frame, size_t length);
bool ones_equal(uint16_t a, uint16_t b);

const char *malformed_name(unsigned code);
const char *class_name(unsigned packet_class);
const char *field_name(unsigned word);

}  // namespace kn

#endif
