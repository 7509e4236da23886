// Flow-state test traffic
#include "kn_fs_traffic.h"

#include <cstring>

namespace kn {
namespace fs {

namespace {

constexpr unsigned kEth = 14;
constexpr unsigned kIpv4 = 20;

void put16(std::vector<uint8_t> &bytes, unsigned offset, unsigned value) {
  bytes[offset] = uint8_t(value >> 8);
  bytes[offset + 1] = uint8_t(value);
}

void put32be(std::vector<uint8_t> &bytes, unsigned offset, uint32_t value) {
  for (unsigned i = 0; i < 4; i++) bytes[offset + i] = uint8_t(value >> (24 - 8 * i));
}

uint16_t l4_checksum(const std::vector<uint8_t> &frame, unsigned protocol, unsigned l4_length) {
  uint8_t pseudo[12];
  std::memcpy(pseudo, frame.data() + kEth + 12, 8);
  pseudo[8] = 0;
  pseudo[9] = uint8_t(protocol);
  pseudo[10] = uint8_t(l4_length >> 8);
  pseudo[11] = uint8_t(l4_length);
  const uint16_t sum = ones_sum(frame.data() + kEth + kIpv4, l4_length, ones_sum(pseudo, 12));
  return uint16_t(~sum);
}

}  // namespace

std::vector<uint8_t> build_frame(const FlowSpec &flow, unsigned tcp_flags, unsigned length) {
  const bool tcp = flow.protocol == 6;
  const unsigned l4_length = tcp ? 20 : 8;
  const unsigned total = kEth + kIpv4 + l4_length;
  std::vector<uint8_t> frame(length < total ? total : length, 0);

  // Ethernet
  const uint8_t macs[12] = {0x02, 0, 0, 0, 0, 1, 0x02, 0, 0, 0, 0, 2};
  std::memcpy(frame.data(), macs, 12);
  put16(frame, 12, 0x0800);

  // IPv4
  const unsigned ip = kEth;
  frame[ip] = 0x45;
  put16(frame, ip + 2, kIpv4 + l4_length);
  put16(frame, ip + 4, 0x1234);
  put16(frame, ip + 6, 0x4000);
  frame[ip + 8] = 64;
  frame[ip + 9] = flow.protocol;
  put32be(frame, ip + 12, flow.src);
  put32be(frame, ip + 16, flow.dst);
  put16(frame, ip + 10, uint16_t(~ones_sum(frame.data() + ip, kIpv4)));

  // TCP or UDP
  const unsigned l4 = kEth + kIpv4;
  put16(frame, l4, flow.sport);
  put16(frame, l4 + 2, flow.dport);
  if (tcp) {
    put32be(frame, l4 + 4, 1000);
    frame[l4 + 12] = 5 << 4;
    frame[l4 + 13] = uint8_t(tcp_flags);
    put16(frame, l4 + 14, 8192);
    put16(frame, l4 + 16, l4_checksum(frame, 6, l4_length));
  } else {
    put16(frame, l4 + 4, l4_length);
    put16(frame, l4 + 6, l4_checksum(frame, flow.protocol, l4_length));
  }
  return frame;
}

Frame make_frame(const FlowSpec &flow, unsigned tcp_flags, uint64_t timestamp,
                 const ParseConfig &config, unsigned length) {
  Frame frame;
  frame.bytes = build_frame(flow, tcp_flags, length);
  FrameInfo info;
  info.timestamp = timestamp;
  frame.parse = parse_frame(frame.bytes, info, config);
  frame.packet.key = frame.parse.key;
  frame.packet.hash = frame.parse.hash;
  frame.packet.flow_key = frame.parse.flow_key;
  frame.packet.syn = flow.protocol == 6 && (tcp_flags & (kTcpSyn | kTcpAck)) == kTcpSyn;
  frame.packet.timestamp = timestamp;
  return frame;
}

void spoil_ipv4_checksum(std::vector<uint8_t> &frame) { frame[kEth + 10] ^= 0x5a; }

void spoil_l4_checksum(std::vector<uint8_t> &frame) {
  const unsigned offset = frame[kEth + 9] == 6 ? 16 : 6;
  frame[kEth + kIpv4 + offset] ^= 0x21;
}

Key key_of(const FlowSpec &flow) {
  ParseConfig config;
  return make_frame(flow, kTcpAck, 0, config).packet.key;
}

uint64_t hash_of(const FlowSpec &flow, uint64_t seed) {
  const Key key = key_of(flow);
  return flow_hash(key.data(), key.size(), seed);
}

FlowSpec lock_twin(const FlowSpec &flow, uint64_t seed, unsigned variant) {
  (void)seed;

  // Free bits: the low 24 bits of each address and both ports, as key bit positions
  std::vector<unsigned> bits;
  for (unsigned byte : {13u, 14u, 15u, 29u, 30u, 31u, 32u, 33u, 34u, 35u}) {
    for (unsigned bit = 0; bit < 8; bit++) bits.push_back(byte * 8 + bit);
  }
  const unsigned columns = unsigned(bits.size());

  // Lock bits of the CRC's linear part for each free bit
  std::vector<uint64_t> column(columns);
  for (unsigned i = 0; i < columns; i++) {
    uint8_t key[40] = {};
    key[bits[i] / 8] = uint8_t(1u << (bits[i] % 8));
    column[i] = flow_hash(key, 40, 0) & kLockMask;
  }

  // Gaussian elimination over GF(2), tracking which free bits make each reduced column
  std::vector<std::vector<bool>> made(columns, std::vector<bool>(columns, false));
  for (unsigned i = 0; i < columns; i++) made[i][i] = true;
  std::vector<unsigned> kernel;
  std::vector<int> pivot_of_bit(41, -1);
  for (unsigned i = 0; i < columns; i++) {
    while (column[i]) {
      const unsigned bit = unsigned(__builtin_ctzll(column[i]));
      if (pivot_of_bit[bit] < 0) {
        pivot_of_bit[bit] = int(i);
        break;
      }
      const unsigned pivot = unsigned(pivot_of_bit[bit]);
      column[i] ^= column[pivot];
      for (unsigned j = 0; j < columns; j++) made[i][j] = made[i][j] != made[pivot][j];
    }
    if (!column[i]) kernel.push_back(i);
  }

  // Apply one kernel vector to the flow's key bits
  const std::vector<bool> &difference = made[kernel[variant % kernel.size()]];
  Key key = key_of(flow);
  for (unsigned j = 0; j < columns; j++) {
    if (difference[j]) key[bits[j] / 8] ^= uint8_t(1u << (bits[j] % 8));
  }
  FlowSpec twin = flow;
  twin.src = uint32_t(key[12]) << 24 | key[13] << 16 | key[14] << 8 | key[15];
  twin.dst = uint32_t(key[28]) << 24 | key[29] << 16 | key[30] << 8 | key[31];
  twin.sport = uint16_t(key[32] << 8 | key[33]);
  twin.dport = uint16_t(key[34] << 8 | key[35]);
  return twin;
}

std::vector<FlowSpec> same_bits(const FlowSpec &target, uint64_t seed, uint64_t mask, unsigned count,
                                uint32_t start) {
  std::vector<FlowSpec> found;
  const uint64_t want = hash_of(target, seed) & mask;
  const Key target_key = key_of(target);
  for (uint32_t n = start; found.size() < count; n++) {
    const FlowSpec flow = numbered_flow(n);
    if ((hash_of(flow, seed) & mask) == want && key_of(flow) != target_key) found.push_back(flow);
  }
  return found;
}

FlowSpec numbered_flow(uint32_t n) {
  FlowSpec flow;
  flow.src = 0x0a000000 | (n & 0xffffff);
  flow.dst = 0xc0a80000 | ((n * 7u) & 0xffff);
  flow.sport = uint16_t(1024 + (n >> 8));
  flow.dport = uint16_t(80 + (n & 0xff));
  flow.protocol = 6;
  return flow;
}

}  // namespace fs
}  // namespace kn
