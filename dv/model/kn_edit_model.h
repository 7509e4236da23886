// Header editor reference model
#ifndef KN_EDIT_MODEL_H
#define KN_EDIT_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace kn {

using Bytes = std::vector<uint8_t>;

// Bank words 8 to 23 at retire, as the reorder record carries them
using EditWords = std::array<uint32_t, 16>;

enum ResultBit : unsigned {
  kResDstMac = 8,
  kResSrcMac = 9,
  kResSrcAddr = 10,
  kResDstAddr = 11,
  kResSrcPort = 12,
  kResDstPort = 13,
  kResTtlDec = 14,
  kResDscp = 15,
  kResVlanPush = 22,
  kResVlanPop = 23,
};

enum Destination : unsigned { kDestDrop = 0, kDestMac = 1, kDestHost = 2 };

enum KeyType : unsigned { kKeyNone = 0, kKeyIpv4 = 1, kKeyIpv6 = 2 };

struct HeaderInfo {
  unsigned vlans = 0;
  unsigned ethertype = 0;
  unsigned key_type = kKeyNone;
  unsigned l3_offset = 0;
  unsigned l4_offset = 0;
  unsigned l3_end = 0;
  unsigned protocol = 0;
  uint8_t tcp_flags = 0;
  bool options = false;
  bool fragment = false;
  bool later_fragment = false;
  bool has_l4 = false;
};

HeaderInfo parse_headers(const Bytes& frame);

// One's-complement arithmetic on 16-bit big-endian words
uint32_t ones_sum(const uint8_t* data, size_t length, uint32_t sum = 0);
uint16_t ones_fold(uint32_t sum);

// Full checksums computed from scratch, as they should be in a correct frame
uint16_t ipv4_header_checksum(const Bytes& frame, const HeaderInfo& info);
uint16_t l4_checksum(const Bytes& frame, const HeaderInfo& info);
unsigned l4_checksum_offset(const HeaderInfo& info);

enum ChecksumState : unsigned { kChecksumNone = 0, kChecksumGood = 1, kChecksumBad = 2, kChecksumZero = 3 };

struct ChecksumView {
  ChecksumState ip = kChecksumNone;
  ChecksumState l4 = kChecksumNone;
};

// Whether the IPv4 header checksum and the L4 checksum of a frame verify
ChecksumView check_frame(const Bytes& frame);

struct EditedFrame {
  unsigned dest = kDestDrop;
  unsigned reason = 0;
  Bytes frame;

  // Offsets of checksum fields where 0x0000 and 0xFFFF are both right, because an
  // incoming checksum that was already wrong leaves one's-complement zero ambiguous
  std::vector<unsigned> either_zero;

  // Every checksum of the input verified, so the output's must too
  bool well_formed = false;
};

// The output that a result word makes of a frame
EditedFrame edit_frame(const Bytes& frame, uint32_t result, const EditWords& edit);

// The unmodified output of a hardware punt
EditedFrame punt_frame(const Bytes& frame, unsigned reason);

// Compares an output with the model, returning a description of the first difference
bool edit_matches(const EditedFrame& expected, const Bytes& seen, std::string* difference);

}  // namespace kn

#endif
