// Bank inputs for the firmware applications
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <random>
#include <vector>

#include "kn_iss.h"

namespace kn {

// Parsed fields of one packet as the parser would give them
struct Packet {
  uint32_t packet_class = 0;
  uint32_t key_type = 0;
  uint32_t ethertype = 0x0800;
  uint8_t src[16] = {};
  uint8_t dst[16] = {};
  uint16_t sport = 0;
  uint16_t dport = 0;
  uint8_t proto = 0;
  uint8_t tcp_flags = 0;
  uint8_t ttl = 64;
  uint8_t tos = 0;
  uint16_t length = 64;
  uint32_t port = 0;
  uint32_t malformed = 0;
  bool fragment = false;
  uint64_t timestamp = 0;
  uint32_t tcp_seq = 0;
  // Status forced on the lookup (for error cases), or -1 for the flow table's answer
  int forced_status = -1;
};

using FlowKey = std::array<uint8_t, 40>;

bool packet_key(const Packet &packet, FlowKey *key, bool *reversed);
void build_bank(const Packet &packet, uint32_t status, const uint32_t line[16], uint32_t bank[32]);

// Flow-state behaviour that firmware sees through the bank, one packet at a time
class FlowTable {
 public:
  bool auto_insert = true;

  // Fill the dispatch bank and return the lookup status
  uint32_t dispatch(const Packet &packet, uint32_t bank[32]);
  // Apply a retire of the packet last dispatched
  void retire(const Retire &retire);
  size_t size() const { return flows_.size(); }

 private:
  struct Flow {
    uint32_t state[4] = {};
    uint32_t age_class = 0;
    uint32_t stamp = 0;
    bool poisoned = false;
  };

  std::map<FlowKey, Flow> flows_;
  FlowKey last_key_ = {};
  uint32_t last_status_ = 0;
  uint32_t last_stamp_ = 0;
  std::mt19937 random_{7};
};

enum class App { kIpv4Forward, kSrtcm, kFirewall };

const char *app_name(App app);

// Representative traffic for one application, fixed by the seed
std::vector<Packet> app_traffic(App app, uint32_t seed, uint32_t count);

// Deterministic meter colors for application runs
uint32_t app_meter_color(const MeterRequest &request);

}  // namespace kn
