// Parser model unit test
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "kn_parse_model.h"
#include "kn_pcap.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string &what) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::vector<uint8_t> from_hex(const char *text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; text[i] && text[i + 1]; i += 2) {
    bytes.push_back(uint8_t(std::stoul(std::string(text + i, 2), nullptr, 16)));
  }
  return bytes;
}

// Bytewise table CRC, written apart from the model's bitwise loop
uint64_t table_crc64(const uint8_t *data, size_t length, uint64_t seed) {
  static uint64_t table[256];
  static bool ready = false;
  if (!ready) {
    for (unsigned value = 0; value < 256; value++) {
      uint64_t entry = uint64_t(value) << 56;
      for (int bit = 0; bit < 8; bit++) {
        entry = (entry & (1ull << 63)) ? (entry << 1) ^ kn::kCrc64Poly : entry << 1;
      }
      table[value] = entry;
    }
    ready = true;
  }
  uint64_t crc = seed;
  for (size_t i = 0; i < length; i++) crc = table[(crc >> 56) ^ data[i]] ^ (crc << 8);
  return crc;
}

void test_hash() {
  std::printf("hash: check value and table CRC\n");
  const char *check_string = "123456789";
  const uint64_t check_value = 0x6C40DF5F0B497347ull;
  check(kn::flow_hash(reinterpret_cast<const uint8_t *>(check_string), 9, 0) == check_value,
        "CRC-64/ECMA-182 check value");

  std::mt19937_64 random(11);
  int mismatches = 0;
  for (int trial = 0; trial < 2000; trial++) {
    uint8_t key[kn::kKeyBytes];
    for (auto &byte : key) byte = uint8_t(random());
    const uint64_t seed = trial < 4 ? 0 : random();
    if (kn::flow_hash(key, sizeof(key), seed) != table_crc64(key, sizeof(key), seed)) mismatches++;
  }
  check(mismatches == 0, "bitwise and table CRC agree on 2000 keys");
}

void test_ones_sum() {
  std::printf("checksum: one's-complement sum\n");
  const auto data = from_hex("450000730000400040110000c0a80001c0a800c7");
  check(kn::ones_sum(data.data(), data.size()) == uint16_t(~0xB861 & 0xFFFF),
        "IPv4 header sum of the textbook example");
  const uint8_t odd[3] = {0x12, 0x34, 0x56};
  check(kn::ones_sum(odd, 3) == 0x6834, "odd length pads the last byte low");
  check(kn::ones_equal(0, 0xFFFF) && !kn::ones_equal(1, 0xFFFF), "negative zero equals zero");
}

void test_hand_frame() {
  std::printf("hand frame: Ethernet, IPv4, TCP SYN\n");
  auto frame = from_hex(
      "020000000002020000000001080045280028000100004006a8f50a000001c0a807099c40005012345678"
      "0000000050022000b8f30000");
  frame.resize(60, 0xA5);
  kn::FrameInfo info;
  info.port = 3;
  info.timestamp = 0x123456789ABCull;
  kn::ParseConfig config;
  config.seed = 0x0123456789ABCDEFull;
  const auto result = kn::parse_frame(frame, info, config);

  const uint32_t expected[16] = {
      (1u << 4) | (3u << 16) | (1u << 21),
      60u | (0x0800u << 16),
      0x56789ABCu,
      0x1234u,
      (64u << 16) | (0x28u << 24),
      6u | (0x02u << 8) | (14u << 16) | (34u << 24),
      40000u | (80u << 16),
      0x12345678u,
      0x0100000Au, 0, 0, 0,
      0x0907A8C0u, 0, 0, 0};
  for (unsigned i = 0; i < 16; i++) {
    check(result.words[i] == expected[i] && result.care[i] == 0xFFFFFFFFu,
          std::string("hand frame ") + kn::field_name(i) + " " + hex(result.words[i]));
  }
  check(result.code == 0 && result.packet_class == 1 && result.flow_key, "hand frame code and class");
  check(result.l4_checksum_checked, "hand frame L4 checksum checked");

  uint8_t key[40] = {0};
  const uint8_t source[4] = {10, 0, 0, 1};
  const uint8_t destination[4] = {192, 168, 7, 9};
  std::memcpy(key + 12, source, 4);
  std::memcpy(key + 28, destination, 4);
  key[32] = 0x9C;
  key[33] = 0x40;
  key[35] = 80;
  key[36] = 6;
  key[37] = 1;
  check(std::memcmp(result.key.data(), key, 40) == 0, "hand frame key");
  check(result.hash == table_crc64(key, 40, config.seed), "hand frame hash " + hex(result.hash));

  // Swap the two ends and expect the same key with the direction bit
  auto reverse = frame;
  for (unsigned i = 0; i < 4; i++) std::swap(reverse[26 + i], reverse[30 + i]);
  for (unsigned i = 0; i < 2; i++) std::swap(reverse[34 + i], reverse[36 + i]);
  const auto swapped = kn::parse_frame(reverse, info, config);
  check(swapped.key == result.key && swapped.hash == result.hash, "reverse frame key and hash");
  check(swapped.direction && (swapped.words[0] >> 20 & 1), "reverse frame direction bit");
  check(swapped.code == 0, "reverse frame still verifies");

  // Corrupt one payload-free header byte and expect the checksum codes
  auto broken = frame;
  broken[22] ^= 1;
  check(kn::parse_frame(broken, info, config).code == kn::kMalIpv4Csum, "TTL flip gives IPV4_CSUM");
  broken = frame;
  broken[50] ^= 1;
  check(kn::parse_frame(broken, info, config).code == kn::kMalL4Csum, "checksum flip gives L4_CSUM");
  broken = frame;
  broken[59] ^= 0xFF;
  check(kn::parse_frame(broken, info, config).code == 0, "padding is outside the L4 checksum");
}

void test_actions() {
  std::printf("actions: malformed class and key handling\n");
  auto frame = from_hex(
      "020000000002020000000001080045280028000100004006a8f50a000001c0a807099c40005012345678"
      "0000000050022000b8f40000");
  frame.resize(60, 0);
  kn::FrameInfo info;
  kn::ParseConfig config;
  auto result = kn::parse_frame(frame, info, config);
  check(result.code == kn::kMalL4Csum && result.packet_class == kn::kClassMalformed,
        "L4_CSUM is class 9");
  check(result.flow_key && result.key_care, "action 0 keeps the key");
  config.set_action(kn::kMalL4Csum, kn::kActionNoFlow);
  result = kn::parse_frame(frame, info, config);
  check(!result.flow_key && !result.key_care && (result.care[0] & 0xF0), "action 1 has no flow");
  config.set_action(kn::kMalL4Csum, kn::kActionDrop);
  result = kn::parse_frame(frame, info, config);
  check((result.care[0] & 0xF0) == 0, "action 2 leaves the class open");
  check(config.action(kn::kMalL4Csum) == 2 && config.action(0) == 0, "action register decode");
}

void test_frame_sum() {
  std::printf("frame sum: stops at the L3 end\n");
  // IPv4 total length 22: the sum covers bytes 0 to 35 and leaves the two trailer bytes out
  auto frame = from_hex(
      "0102030405060a0b0c0d0e0f0800"
      "450000160000000040fd0000c0000201c6336401"
      "dead"
      "beef");
  check(kn::frame_sum_end(frame.data(), frame.size()) == 36, "IPv4 end at 14 plus total length");
  check(kn::frame_sum(frame.data(), frame.size()) == 0x862b, "IPv4 frame sum " + hex(kn::frame_sum(frame.data(), frame.size())));

  // A total length past the frame's end gives the whole frame
  auto long_frame = frame;
  long_frame[17] = 0x40;
  check(kn::frame_sum_end(long_frame.data(), long_frame.size()) == long_frame.size(), "IPv4 length past the end");

  // One VLAN tag and an IPv6 payload length of 3 end the sum at an odd byte
  auto six = from_hex(
      "0102030405060a0b0c0d0e0f8100000586dd"
      "6000000000033b40"
      "20010db8000000000000000000000001"
      "20010db8000000000000000000000002"
      "aabbccddee");
  check(kn::frame_sum_end(six.data(), six.size()) == 18 + 40 + 3, "IPv6 end at 18 plus 40 plus payload length");
  check(kn::frame_sum(six.data(), six.size()) == 0xa28b, "IPv6 frame sum " + hex(kn::frame_sum(six.data(), six.size())));

  // Other EtherTypes sum the whole frame
  auto other = frame;
  other[12] = 0x88;
  other[13] = 0xb5;
  check(kn::frame_sum_end(other.data(), other.size()) == other.size(), "unknown EtherType sums everything");
}

void test_window_rules() {
  std::printf("window: TCP options and check order\n");
  kn::FrameInfo info;
  kn::ParseConfig config;

  // IPv6 with a 72-byte Hop-by-Hop header puts TCP at byte 126
  std::vector<uint8_t> frame(126 + 40, 0);
  const uint8_t head[] = {2, 0, 0, 0, 0, 2, 2, 0, 0, 0, 0, 1, 0x86, 0xdd, 0x60, 0, 0, 0, 0, 112, 0, 64};
  std::memcpy(frame.data(), head, sizeof(head));
  frame[22 + 15] = 1;
  frame[38 + 15] = 2;
  frame[54] = 6;
  frame[55] = 8;
  frame[126 + 12] = 0x40;
  auto result = kn::parse_frame(frame, info, config);
  check(result.code == kn::kMalBeyondWindow, "TCP fixed header past byte 127 " + std::to_string(result.code));
  check(result.flow_key && result.key_type == kn::kKeyIpv6, "an L4 window error with action 0 keeps a key");
  check(result.key_mask[32] == 0 && result.key_mask[36] == 0xFF, "the key ports are left open");

  // Cut the IPv6 payload to 82 so that only 10 TCP bytes remain, and truncation ranks first
  frame[19] = 82;
  result = kn::parse_frame(frame, info, config);
  check(result.code == kn::kMalTcpTrunc, "TCP truncation before the window " + std::to_string(result.code));

  // A malformed IPv6 header has no key, whatever the action
  frame[14] = 0x50;
  result = kn::parse_frame(frame, info, config);
  check(result.code == kn::kMalIpv6Version && !result.flow_key && (result.care[0] & (3u << 21)) &&
            ((result.words[0] >> 21) & 3) == 0,
        "IPV6_VERSION with action 0 has key type 0");
}

// Fields of the headers that passed stay when a later header fails
void test_failed_header_fields() {
  std::printf("fields: headers before a failed header\n");
  kn::FrameInfo info;
  info.port = 5;
  kn::ParseConfig config;
  config.set_action(kn::kMalIpv6ExtDepth, kn::kActionNoFlow);

  // IPv6 with Hop-by-Hop, Destination Options and Routing headers of 8 bytes each, then TCP
  auto six = from_hex(
      "02000000000202000000000186dd"
      "6b800000002c0011"
      "20010db8000000000000000000000001"
      "20010db8ffff00000000000000000009"
      "3c00010400000000"
      "2b00010400000000"
      "0600000000000000"
      "9c40005012345678000000005002200000000000");
  auto result = kn::parse_frame(six, info, config);
  const uint32_t six_words[16] = {
      (9u << 4) | (12u << 8) | (5u << 16),
      98u | (0x86DDu << 16),
      0, 0,
      (17u << 16) | (0xB8u << 24),
      14u << 16,
      0, 0,
      0xB80D0120u, 0, 0, 0x01000000u,
      0xB80D0120u, 0x0000FFFFu, 0, 0x09000000u};
  check(result.code == kn::kMalIpv6ExtDepth, "three extension headers give IPV6_EXT_DEPTH");
  for (unsigned i = 0; i < 16; i++) {
    check(result.words[i] == six_words[i] && result.care[i] == 0xFFFFFFFFu,
          std::string("IPV6_EXT_DEPTH ") + kn::field_name(i) + " " + hex(result.words[i]) + " care " +
              hex(result.care[i]));
  }

  // IPv4 and a TCP data offset of 4: the IPv4 fields, protocol and L4 offset stay
  auto four = from_hex(
      "020000000002020000000001080045280028000100004006a8f50a000001c0a807099c40005012345678"
      "0000000040022000b8f30000");
  four.resize(60, 0xA5);
  result = kn::parse_frame(four, kn::FrameInfo(), kn::ParseConfig());
  const uint32_t four_words[16] = {
      (9u << 4) | (15u << 8) | (1u << 21),
      60u | (0x0800u << 16),
      0, 0,
      (64u << 16) | (0x28u << 24),
      6u | (14u << 16) | (34u << 24),
      0, 0,
      0x0100000Au, 0, 0, 0,
      0x0907A8C0u, 0, 0, 0};
  check(result.code == kn::kMalTcpOffset, "TCP data offset 4 gives TCP_OFFSET");
  for (unsigned i = 0; i < 16; i++) {
    check(result.words[i] == four_words[i] && result.care[i] == 0xFFFFFFFFu,
          std::string("TCP_OFFSET ") + kn::field_name(i) + " " + hex(result.words[i]) + " care " +
              hex(result.care[i]));
  }
}

void test_cases(const std::string &directory, const std::string &group, const kn::ParseConfig &config) {
  std::vector<kn::PcapRecord> records;
  std::vector<kn::CaseExpectation> cases;
  std::string error;
  const std::string base = directory + "/fe_" + group;
  if (!kn::read_pcap(base + ".pcap", records, error) || !kn::read_manifest(base + ".txt", cases, error)) {
    check(false, error);
    return;
  }
  check(records.size() == cases.size() && !records.empty(), group + ": pcap and manifest agree");
  std::printf("%s: %zu frames\n", group.c_str(), records.size());

  for (size_t i = 0; i < records.size() && i < cases.size(); i++) {
    const auto &expect = cases[i];
    kn::FrameInfo info;
    info.port = unsigned(i % 15);
    info.timestamp = records[i].timestamp_ns;
    const auto result = kn::parse_frame(records[i].data, info, config);
    const std::string name = group + "/" + expect.name;
    std::string detail;
    auto compare = [&](const char *label, long want, long seen) {
      if (want >= 0 && want != seen) {
        detail += std::string(" ") + label + " " + std::to_string(want) + "/" + std::to_string(seen);
      }
    };
    compare("length", expect.length, long(records[i].data.size()));
    compare("code", expect.code, result.code);
    compare("sum_end", expect.sum_end, long(kn::frame_sum_end(records[i].data.data(), records[i].data.size())));
    if (config.malformed_actions == 0) compare("key", expect.key_type, result.key_type);
    if (config.malformed_actions == 0) compare("flow_key", expect.key_type >= 0 ? expect.key_type != 0 : -1, result.flow_key);
    compare("class", expect.packet_class, result.packet_class);
    if (expect.code == 0) {
      compare("vlans", expect.vlans, result.vlan_tags);
      compare("l3", expect.l3, result.l3_offset);
      compare("l4", expect.l4, result.l4_offset);
      compare("proto", expect.protocol, result.protocol);
      compare("sport", expect.src_port, result.words[6] & 0xFFFF);
      compare("dport", expect.dst_port, result.words[6] >> 16);
      compare("ts", long(records[i].timestamp_ns & 0xFFFFFFFF), result.words[2]);
    }
    check(detail.empty(), name + " (expected/model)" + detail);
  }
}

}  // namespace

int main(int argc, char **argv) {
  const std::string directory = argc > 1 ? argv[1] : "build/fe/cases";
  test_hash();
  test_ones_sum();
  test_hand_frame();
  test_actions();
  test_frame_sum();
  test_window_rules();
  test_failed_header_fields();

  kn::ParseConfig config;
  config.seed = 0x5EED5EED12345678ull;
  for (const char *group : {"clean", "vlan", "ipv6ext", "ipv4", "malformed", "checksum", "padding",
                            "short", "beyond", "order", "rate_tcp64", "rate_deep", "mix", "trailer",
                            "window", "v6frag", "extfail", "ext4fail", "icmpsum",
                            "ethagain", "l4end_v4", "l4end_v6"}) {
    test_cases(directory, group, config);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
