// Parser reference model
#include "kn_parse_model.h"

#include <algorithm>
#include <cstring>

namespace kn {

namespace {

constexpr uint16_t kEtherIpv4 = 0x0800;
constexpr uint16_t kEtherIpv6 = 0x86DD;
constexpr uint16_t kEtherArp = 0x0806;
constexpr uint16_t kTpidQ = 0x8100;
constexpr uint16_t kTpidAd = 0x88A8;
constexpr unsigned kMaxVlanTags = 2;
constexpr unsigned kMaxExtHeaders = 2;

constexpr unsigned kProtoIcmp = 1;
constexpr unsigned kProtoTcp = 6;
constexpr unsigned kProtoUdp = 17;
constexpr unsigned kProtoIcmpv6 = 58;
constexpr unsigned kExtHopByHop = 0;
constexpr unsigned kExtRouting = 43;
constexpr unsigned kExtFragment = 44;
constexpr unsigned kExtDestination = 60;

// Word 0 fields
constexpr unsigned kInfoClassLsb = 4;
constexpr unsigned kInfoMalLsb = 8;
constexpr unsigned kInfoPortLsb = 16;
constexpr unsigned kInfoDirection = 20;
constexpr unsigned kInfoKeyTypeLsb = 21;
constexpr unsigned kInfoVlansLsb = 24;
constexpr unsigned kInfoOptions = 26;
constexpr unsigned kInfoFragment = 27;
constexpr unsigned kInfoReissued = 28;

// Care masks for the pinned fields of a malformed packet
constexpr uint32_t kCareStatus = 0x0000000F;
constexpr uint32_t kCareClass = 0x000000F0;
constexpr uint32_t kCareCode = 0x0000FF00;
constexpr uint32_t kCarePort = 0x000F0000;
constexpr uint32_t kCareDirection = 1u << kInfoDirection;
constexpr uint32_t kCareKeyType = 3u << kInfoKeyTypeLsb;
constexpr uint32_t kCareReissued = 1u << kInfoReissued;
constexpr uint32_t kCareLength = 0x00003FFF;
constexpr uint32_t kCareTsHigh = 0x0000FFFF;
constexpr uint32_t kCareDstPort = 0xFFFF0000;

bool is_tpid(uint16_t type) { return type == kTpidQ || type == kTpidAd; }

bool is_ext_header(unsigned next) {
  return next == kExtHopByHop || next == kExtRouting || next == kExtDestination ||
         next == kExtFragment;
}

bool is_echo(unsigned protocol, unsigned type) {
  if (protocol == kProtoIcmp) return type == 8 || type == 0;
  if (protocol == kProtoIcmpv6) return type == 128 || type == 129;
  return false;
}

uint32_t pack_le(const uint8_t *bytes) {
  return uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
         uint32_t(bytes[3]) << 24;
}

class Parser {
 public:
  Parser(const uint8_t *frame, size_t length, const FrameInfo &info, const ParseConfig &config)
      : frame_(frame), length_(length), info_(info), config_(config) {}

  ParseResult run();

 private:
  unsigned byte(size_t offset) const { return offset < length_ ? frame_[offset] : 0; }
  unsigned be16(size_t offset) const { return byte(offset) << 8 | byte(offset + 1); }
  uint32_t be32(size_t offset) const { return uint32_t(be16(offset)) << 16 | be16(offset + 2); }

  bool fail(unsigned code) {
    if (result_.code == kMalNone) result_.code = code;
    return false;
  }

  bool parse_l2();
  bool parse_ipv4(size_t l3);
  bool parse_ipv6(size_t l3);
  bool parse_l4(size_t l4, size_t payload, bool ipv6, bool unfragmented);
  bool check_l4_sum(size_t l4, size_t payload, bool ipv6);
  void build_key();
  void finish();

  const uint8_t *frame_;
  size_t length_;
  const FrameInfo &info_;
  const ParseConfig &config_;
  ParseResult result_;

  uint16_t ether_type_ = 0;
  uint8_t src_addr_[16]{};
  uint8_t dst_addr_[16]{};
  unsigned src_port_ = 0;
  unsigned dst_port_ = 0;
  bool l2_passed_ = false;
  bool is_ip_ = false;
  bool non_first_fragment_ = false;
  bool l4_known_ = false;
  bool echo_ = false;
};

ParseResult Parser::run() {
  auto &words = result_.words;
  words[0] = (info_.port & 0xF) << kInfoPortLsb | (info_.reissued ? 1u << kInfoReissued : 0);
  words[1] = uint32_t(length_) & kCareLength;
  words[2] = uint32_t(info_.timestamp);
  words[3] = uint32_t(info_.timestamp >> 32) & kCareTsHigh;

  if (info_.buffer_error) {
    fail(kMalBufferError);
  } else if (parse_l2()) {
    const size_t l3 = 14 + 4 * result_.vlan_tags;
    result_.l3_offset = unsigned(l3);
    if (ether_type_ == kEtherIpv4) {
      parse_ipv4(l3);
    } else if (ether_type_ == kEtherIpv6) {
      parse_ipv6(l3);
    } else if (ether_type_ == kEtherArp) {
      result_.packet_class = kClassArp;
    } else {
      result_.packet_class = kClassOther;
    }
  }
  finish();
  return result_;
}

bool Parser::parse_l2() {
  if (length_ < 14) return fail(kMalL2Trunc);
  uint16_t type = be16(12);
  size_t offset = 14;
  unsigned tags = 0;
  unsigned tci[2] = {0, 0};

  // Consume up to two tags, refusing a third before reading it
  while (is_tpid(type)) {
    if (tags == kMaxVlanTags) return fail(kMalVlanDepth);
    if (length_ < offset + 4) return fail(kMalL2Trunc);
    tci[tags] = be16(offset);
    type = be16(offset + 2);
    offset += 4;
    tags++;
  }

  l2_passed_ = true;
  result_.vlan_tags = tags;
  ether_type_ = type;
  result_.words[0] |= tags << kInfoVlansLsb;
  result_.words[1] |= uint32_t(type) << 16;
  result_.words[3] |= uint32_t(tci[0]) << 16;
  result_.words[4] |= tci[1];
  return true;
}

bool Parser::parse_ipv4(size_t l3) {
  const size_t available = length_ - l3;
  if (available < 20) return fail(kMalIpv4Trunc);
  const unsigned version = byte(l3) >> 4;
  const unsigned ihl = byte(l3) & 0xF;
  if (available < 4 * ihl) return fail(kMalIpv4Trunc);
  if (l3 + 4 * std::max(ihl, 5u) > kHeaderWindow) return fail(kMalBeyondWindow);
  if (version != 4) return fail(kMalIpv4Version);
  if (ihl < 5) return fail(kMalIpv4Ihl);
  const size_t header = 4 * ihl;
  if (ones_sum(frame_ + l3, header) != 0xFFFF) return fail(kMalIpv4Csum);
  const size_t total = be16(l3 + 2);
  if (total > available) return fail(kMalIpv4LenLong);
  if (total < header) return fail(kMalIpv4LenShort);

  // Record the L3 fields
  is_ip_ = true;
  result_.l3_offset = unsigned(l3);
  result_.protocol = byte(l3 + 9);
  std::memcpy(src_addr_ + 12, frame_ + l3 + 12, 4);
  std::memcpy(dst_addr_ + 12, frame_ + l3 + 16, 4);
  result_.words[4] |= byte(l3 + 8) << 16 | byte(l3 + 1) << 24;
  result_.words[8] = pack_le(frame_ + l3 + 12);
  result_.words[12] = pack_le(frame_ + l3 + 16);
  const unsigned flags = be16(l3 + 6);
  const bool more_fragments = flags & 0x2000;
  const unsigned fragment_offset = flags & 0x1FFF;
  if (ihl > 5) result_.words[0] |= 1u << kInfoOptions;
  if (more_fragments || fragment_offset) result_.words[0] |= 1u << kInfoFragment;
  result_.header_chain_passed = true;
  result_.l4_offset = unsigned(l3 + header);

  if (fragment_offset) {
    non_first_fragment_ = true;
    result_.packet_class = kClassIpv4Other;
    return true;
  }
  return parse_l4(l3 + header, total - header, false, !more_fragments);
}

bool Parser::parse_ipv6(size_t l3) {
  const size_t available = length_ - l3;
  if (available < 40) return fail(kMalIpv6Trunc);
  if (l3 + 40 > kHeaderWindow) return fail(kMalBeyondWindow);
  if ((byte(l3) >> 4) != 6) return fail(kMalIpv6Version);
  const size_t payload = be16(l3 + 4);
  if (payload > available - 40) return fail(kMalIpv6LenLong);

  // Record the L3 fields
  is_ip_ = true;
  result_.l3_offset = unsigned(l3);
  std::memcpy(src_addr_, frame_ + l3 + 8, 16);
  std::memcpy(dst_addr_, frame_ + l3 + 24, 16);
  const unsigned traffic_class = (be16(l3) >> 4) & 0xFF;
  result_.words[4] |= byte(l3 + 7) << 16 | traffic_class << 24;
  for (unsigned i = 0; i < 4; i++) {
    result_.words[8 + i] = pack_le(frame_ + l3 + 8 + 4 * i);
    result_.words[12 + i] = pack_le(frame_ + l3 + 24 + 4 * i);
  }

  // Walk the extension chain
  unsigned next = byte(l3 + 6);
  size_t offset = l3 + 40;
  const size_t end = l3 + 40 + payload;
  unsigned headers = 0;
  bool fragmented = false;
  while (is_ext_header(next)) {
    if (headers == kMaxExtHeaders) return fail(kMalIpv6ExtDepth);
    if (offset + 2 > length_) return fail(kMalIpv6ExtTrunc);
    if (offset + 2 > kHeaderWindow) return fail(kMalBeyondWindow);
    const size_t size = next == kExtFragment ? 8 : 8 * (byte(offset + 1) + 1);
    if (offset + size > length_) return fail(kMalIpv6ExtTrunc);
    if (offset + size > kHeaderWindow) return fail(kMalBeyondWindow);
    if (next == kExtFragment) {
      const unsigned fragment = be16(offset + 2);
      if (fragment & 0xFFF9) fragmented = true;
      if (fragment & 0xFFF8) non_first_fragment_ = true;
    }
    next = byte(offset);
    offset += size;
    headers++;
    if (non_first_fragment_) break;
  }

  result_.protocol = next;
  result_.header_chain_passed = true;
  result_.l4_offset = unsigned(offset);
  if (non_first_fragment_) {
    result_.packet_class = kClassIpv6Other;
    return true;
  }
  const size_t l4_payload = end > offset ? end - offset : 0;
  return parse_l4(offset, l4_payload, true, !fragmented);
}

bool Parser::parse_l4(size_t l4, size_t payload, bool ipv6, bool unfragmented) {
  const unsigned protocol = result_.protocol;
  result_.l4_offset = unsigned(l4);
  auto &words = result_.words;

  if (protocol == kProtoTcp) {
    if (payload < 20) return fail(kMalTcpTrunc);
    if (l4 + 20 > kHeaderWindow) return fail(kMalBeyondWindow);
    const unsigned data_offset = byte(l4 + 12) >> 4;
    if (data_offset < 5 || 4 * data_offset > payload) return fail(kMalTcpOffset);
    src_port_ = be16(l4);
    dst_port_ = be16(l4 + 2);
    words[5] |= byte(l4 + 13) << 8;
    words[7] = be32(l4 + 4);
    result_.packet_class = ipv6 ? kClassIpv6Tcp : kClassIpv4Tcp;
  } else if (protocol == kProtoUdp) {
    if (payload < 8) return fail(kMalUdpTrunc);
    if (l4 + 8 > kHeaderWindow) return fail(kMalBeyondWindow);
    const unsigned udp_length = be16(l4 + 4);
    if (udp_length < 8 || udp_length > payload) return fail(kMalUdpLen);
    src_port_ = be16(l4);
    dst_port_ = be16(l4 + 2);
    result_.packet_class = ipv6 ? kClassIpv6Udp : kClassIpv4Udp;
  } else if ((!ipv6 && protocol == kProtoIcmp) || (ipv6 && protocol == kProtoIcmpv6)) {
    if (payload < 8) return fail(kMalIcmpTrunc);
    if (l4 + 8 > kHeaderWindow) return fail(kMalBeyondWindow);
    const unsigned type = byte(l4);
    words[5] |= type << 8;
    if (is_echo(protocol, type)) {
      echo_ = true;
      src_port_ = be16(l4 + 4);
      dst_port_ = src_port_;
    }
    result_.packet_class = ipv6 ? kClassIpv6Icmp : kClassIpv4Icmp;
  } else {
    result_.packet_class = ipv6 ? kClassIpv6Other : kClassIpv4Other;
    return true;
  }

  l4_known_ = true;
  if (!unfragmented) return true;
  return check_l4_sum(l4, payload, ipv6);
}

bool Parser::check_l4_sum(size_t l4, size_t payload, bool ipv6) {
  const unsigned protocol = result_.protocol;
  if (protocol == kProtoIcmp) return true;
  if (protocol == kProtoUdp && be16(l4 + 6) == 0) return true;
  result_.l4_checksum_checked = true;

  // Add the pseudo-header to the L4 bytes
  uint8_t pseudo[40];
  size_t pseudo_length;
  if (ipv6) {
    std::memcpy(pseudo, src_addr_, 16);
    std::memcpy(pseudo + 16, dst_addr_, 16);
    pseudo[32] = uint8_t(payload >> 24);
    pseudo[33] = uint8_t(payload >> 16);
    pseudo[34] = uint8_t(payload >> 8);
    pseudo[35] = uint8_t(payload);
    pseudo[36] = pseudo[37] = pseudo[38] = 0;
    pseudo[39] = uint8_t(protocol);
    pseudo_length = 40;
  } else {
    std::memcpy(pseudo, src_addr_ + 12, 4);
    std::memcpy(pseudo + 4, dst_addr_ + 12, 4);
    pseudo[8] = 0;
    pseudo[9] = uint8_t(protocol);
    pseudo[10] = uint8_t(payload >> 8);
    pseudo[11] = uint8_t(payload);
    pseudo_length = 12;
  }
  const uint16_t sum = ones_sum(frame_ + l4, payload, ones_sum(pseudo, pseudo_length));
  if (sum != 0xFFFF) return fail(kMalL4Csum);
  return true;
}

void Parser::build_key() {
  uint8_t source[18];
  uint8_t destination[18];
  std::memcpy(source, src_addr_, 16);
  std::memcpy(destination, dst_addr_, 16);
  source[16] = uint8_t(src_port_ >> 8);
  source[17] = uint8_t(src_port_);
  destination[16] = uint8_t(dst_port_ >> 8);
  destination[17] = uint8_t(dst_port_);

  // Order the two ends so that both directions give one key
  const bool swap = std::memcmp(source, destination, 18) > 0;
  const uint8_t *a = swap ? destination : source;
  const uint8_t *b = swap ? source : destination;
  auto &key = result_.key;
  key.fill(0);
  std::memcpy(key.data(), a, 16);
  std::memcpy(key.data() + 16, b, 16);
  key[32] = a[16];
  key[33] = a[17];
  key[34] = b[16];
  key[35] = b[17];
  key[36] = uint8_t(result_.protocol);
  key[37] = uint8_t(result_.key_type);
  result_.direction = swap;
  result_.hash = flow_hash(key.data(), kKeyBytes, config_.seed);
}

void Parser::finish() {
  auto &words = result_.words;
  auto &care = result_.care;
  care.fill(0xFFFFFFFFu);
  const unsigned code = result_.code;
  const unsigned action = config_.action(code);
  const bool keyed = is_ip_ && result_.header_chain_passed && !non_first_fragment_;

  // Offsets and protocol as far as the header chain passed
  if (l2_passed_) words[5] |= (result_.l3_offset & 0xFF) << 16;
  if (result_.header_chain_passed) {
    words[5] |= (result_.protocol & 0xFF) | (result_.l4_offset & 0xFF) << 24;
  }

  // Ports and key
  if (l4_known_) words[6] = (src_port_ & 0xFFFF) | (echo_ ? 0 : (dst_port_ & 0xFFFF) << 16);
  if (echo_) care[6] &= ~kCareDstPort;
  if (keyed) {
    result_.key_type = ether_type_ == kEtherIpv6 ? kKeyIpv6 : kKeyIpv4;
    build_key();
    result_.key_care = true;
    result_.hash_care = true;
  }

  if (code == kMalNone) {
    result_.flow_key = result_.key_type != kKeyNone;
  } else if (code == kMalL4Csum) {
    // Every header was parsed, so only the class and the key handling change.
    result_.flow_key = action == kActionFlow;
    result_.packet_class = kClassMalformed;
    if (action >= kActionDrop) care[0] &= ~kCareClass;
    if (action != kActionFlow) {
      care[0] &= ~(kCareKeyType | kCareDirection);
      result_.key_care = false;
      result_.hash_care = false;
    }
  } else if (code == kMalIpv4Csum || code == kMalBufferError) {
    // These pin only the descriptor fields, the code and the key type.
    result_.packet_class = kClassMalformed;
    result_.hash_care = false;
    result_.flow_key = false;
    result_.key_type = kKeyNone;
    result_.direction = false;
    result_.key_care = false;
    care.fill(0);
    care[0] = kCareStatus | kCareCode | kCarePort | kCareReissued;
    if (action < kActionDrop) care[0] |= kCareClass;
    if (code != kMalBufferError && action < kActionDrop) care[0] |= kCareKeyType | kCareDirection;
    care[1] = kCareLength;
    care[2] = 0xFFFFFFFFu;
    care[3] = kCareTsHigh;
  } else {
    // A header failed its own checks. The fields of the headers before it were recorded
    // and every later field is zero, so all words are compared.
    result_.packet_class = kClassMalformed;
    result_.hash_care = false;
    if (action >= kActionDrop) care[0] &= ~kCareClass;
    if (keyed && action == kActionFlow) {
      // The L4 header failed after the IP chain passed, so the key keeps its addresses
      // and protocol. Its ports are left open because the header that holds them failed.
      result_.flow_key = true;
      for (unsigned i = 32; i < 36; i++) result_.key_mask[i] = 0;
      if (std::memcmp(src_addr_, dst_addr_, 16) == 0) care[0] &= ~kCareDirection;
    } else {
      result_.flow_key = false;
      result_.key_type = kKeyNone;
      result_.direction = false;
      result_.key_care = false;
      if (keyed || action >= kActionDrop) care[0] &= ~(kCareKeyType | kCareDirection);
    }
  }

  words[0] |= (result_.packet_class & 0xF) << kInfoClassLsb | (code & 0xFF) << kInfoMalLsb;
  words[0] |= (result_.key_type & 3) << kInfoKeyTypeLsb;
  if (result_.direction) words[0] |= 1u << kInfoDirection;
  for (unsigned i = 0; i < kFieldWords; i++) words[i] &= care[i];
}

}  // namespace

unsigned ParseConfig::action(unsigned code) const {
  if (code == kMalNone || code >= 32) return kActionFlow;
  return unsigned(malformed_actions >> (2 * code)) & 3;
}

void ParseConfig::set_action(unsigned code, unsigned value) {
  malformed_actions &= ~(3ull << (2 * code));
  malformed_actions |= uint64_t(value & 3) << (2 * code);
}

ParseResult parse_frame(const uint8_t *frame, size_t length, const FrameInfo &info,
                        const ParseConfig &config) {
  Parser parser(frame, length, info, config);
  return parser.run();
}

ParseResult parse_frame(const std::vector<uint8_t> &frame, const FrameInfo &info,
                        const ParseConfig &config) {
  return parse_frame(frame.data(), frame.size(), info, config);
}

std::vector<FieldMismatch> compare_parse(const ParseResult &expected,
                                         const std::array<uint32_t, kFieldWords> &words,
                                         const std::array<uint8_t, kKeyBytes> &key,
                                         uint64_t hash) {
  std::vector<FieldMismatch> mismatches;
  for (unsigned i = 0; i < kFieldWords; i++) {
    const uint32_t mask = expected.care[i];
    if ((words[i] & mask) != (expected.words[i] & mask)) {
      mismatches.push_back({field_name(i), expected.words[i] & mask, words[i] & mask});
    }
  }
  if (expected.key_care) {
    for (unsigned i = 0; i < kKeyBytes; i++) {
      const uint8_t mask = expected.key_mask[i];
      if ((key[i] & mask) != (expected.key[i] & mask)) {
        mismatches.push_back({"key byte " + std::to_string(i), uint64_t(expected.key[i] & mask),
                              uint64_t(key[i] & mask)});
      }
    }
  }
  if (expected.hash_care && hash != expected.hash) {
    mismatches.push_back({"hash", expected.hash, hash});
  }
  return mismatches;
}

uint64_t flow_hash(const uint8_t *key, size_t length, uint64_t seed) {
  uint64_t crc = seed;
  for (size_t i = 0; i < length; i++) {
    crc ^= uint64_t(key[i]) << 56;
    for (unsigned bit = 0; bit < 8; bit++) {
      const bool top = crc >> 63;
      crc <<= 1;
      if (top) crc ^= kCrc64Poly;
    }
  }
  return crc;
}

uint16_t ones_add(uint16_t a, uint16_t b) {
  uint32_t sum = uint32_t(a) + b;
  return uint16_t((sum & 0xFFFF) + (sum >> 16));
}

uint16_t ones_sum(const uint8_t *data, size_t length, uint32_t start) {
  uint32_t sum = start;
  for (size_t i = 0; i + 1 < length; i += 2) sum += uint32_t(data[i]) << 8 | data[i + 1];
  if (length & 1) sum += uint32_t(data[length - 1]) << 8;
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return uint16_t(sum);
}

size_t frame_sum_end(const uint8_t *frame, size_t length) {
  auto be16 = [&](size_t offset) -> unsigned {
    const unsigned high = offset < length ? frame[offset] : 0;
    const unsigned low = offset + 1 < length ? frame[offset + 1] : 0;
    return high << 8 | low;
  };
  size_t l3 = 14;
  unsigned type = be16(12);
  for (unsigned tags = 0; tags < kMaxVlanTags && is_tpid(uint16_t(type)); tags++) {
    type = be16(l3 + 2);
    l3 += 4;
  }
  size_t end = length;
  if (type == kEtherIpv4) end = l3 + be16(l3 + 2);
  if (type == kEtherIpv6) end = l3 + 40 + be16(l3 + 4);
  return end <= length ? end : length;
}

uint16_t frame_sum(const uint8_t *frame, size_t length) {
  return ones_sum(frame, frame_sum_end(frame, length));
}

bool ones_equal(uint16_t a, uint16_t b) {
  if (a == b) return true;
  return (a == 0 && b == 0xFFFF) || (a == 0xFFFF && b == 0);
}

const char *malformed_name(unsigned code) {
  static const char *const names[] = {
      "NONE",           "L2_TRUNC",       "VLAN_DEPTH",     "IPV4_TRUNC",
      "IPV4_VERSION",   "IPV4_IHL",       "IPV4_CSUM",      "IPV4_LEN_LONG",
      "IPV4_LEN_SHORT", "IPV6_TRUNC",     "IPV6_VERSION",   "IPV6_LEN_LONG",
      "IPV6_EXT_DEPTH", "IPV6_EXT_TRUNC", "TCP_TRUNC",      "TCP_OFFSET",
      "UDP_TRUNC",      "UDP_LEN",        "ICMP_TRUNC",     "L4_CSUM",
      "BEYOND_WINDOW",  "BUFFER_ERROR"};
  return code < sizeof(names) / sizeof(names[0]) ? names[code] : "UNKNOWN";
}

const char *class_name(unsigned packet_class) {
  static const char *const names[] = {"OTHER",     "IPV4_TCP",   "IPV4_UDP", "IPV4_ICMP",
                                      "IPV4_OTHER", "IPV6_TCP",  "IPV6_UDP", "IPV6_ICMP",
                                      "IPV6_OTHER", "MALFORMED", "ARP"};
  return packet_class < sizeof(names) / sizeof(names[0]) ? names[packet_class] : "UNKNOWN";
}

const char *field_name(unsigned word) {
  static const char *const names[] = {
      "word 0 (info)",  "word 1 (length, EtherType)", "word 2 (timestamp)",
      "word 3 (timestamp, outer TCI)", "word 4 (inner TCI, TTL, TOS)",
      "word 5 (protocol, flags, offsets)", "word 6 (ports)", "word 7 (TCP sequence)",
      "word 8 (source address)", "word 9 (source address)", "word 10 (source address)",
      "word 11 (source address)", "word 12 (destination address)",
      "word 13 (destination address)", "word 14 (destination address)",
      "word 15 (destination address)"};
  return word < kFieldWords ? names[word] : "word ?";
}

}  // namespace kn
