// Flow-state test traffic
#ifndef KN_FS_TRAFFIC_H
#define KN_FS_TRAFFIC_H

#include <array>
#include <cstdint>
#include <vector>

#include "kn_fs_ref.h"
#include "kn_parse_model.h"

namespace kn {
namespace fs {

constexpr unsigned kTcpFin = 0x01;
constexpr unsigned kTcpSyn = 0x02;
constexpr unsigned kTcpRst = 0x04;
constexpr unsigned kTcpAck = 0x10;

// An IPv4 flow whose source sorts below its destination, so the key never swaps
struct FlowSpec {
  uint32_t src = 0x0a000001;
  uint32_t dst = 0xc0a80001;
  uint16_t sport = 1024;
  uint16_t dport = 80;
  uint8_t protocol = 6;
};

struct Frame {
  std::vector<uint8_t> bytes;
  ParseResult parse;
  FsPacket packet;
};

// Build a frame of the flow and run the parser model on it
std::vector<uint8_t> build_frame(const FlowSpec &flow, unsigned tcp_flags, unsigned length);
Frame make_frame(const FlowSpec &flow, unsigned tcp_flags, uint64_t timestamp,
                 const ParseConfig &config, unsigned length = 64);

// Spoil a header so that the parser gives the frame a malformed code
void spoil_ipv4_checksum(std::vector<uint8_t> &frame);
void spoil_l4_checksum(std::vector<uint8_t> &frame);

Key key_of(const FlowSpec &flow);
uint64_t hash_of(const FlowSpec &flow, uint64_t seed);

// A different flow whose hash agrees with the given one on bits 40:0, found by solving the
// linear system of the CRC over the free address and port bits; variant picks one solution
FlowSpec lock_twin(const FlowSpec &flow, uint64_t seed, unsigned variant);

// Flows numbered from start whose hash bits under mask equal those of target
std::vector<FlowSpec> same_bits(const FlowSpec &target, uint64_t seed, uint64_t mask, unsigned count,
                                uint32_t start);

// Flow number n of a large family, spread over addresses and ports
FlowSpec numbered_flow(uint32_t n);

}  // namespace fs
}  // namespace kn

#endif
