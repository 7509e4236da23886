// System test cases
#ifndef KN_SYS_CASES_H
#define KN_SYS_CASES_H

#include <string>
#include <vector>

#include "kn_ref_model.h"

namespace kn {
namespace sys {

enum class Target { kNone, kA, kB, kC };

struct SysCase {
  std::string name;
  std::string pcap;
  App app = App::kIpv4Forward;
  unsigned bucket_log2 = 10;
  uint64_t malformed_actions = 0;
  bool auto_insert = true;

  // Offered load as a fraction of 100 Gb/s, and backpressure on the two output streams
  double load = 0.5;
  double mac_stall = 0.0;
  unsigned mac_burst = 0;
  double host_stall = 0.0;

  // DRAM latency jitter and channel stalls
  unsigned dram_jitter = 0;
  double dram_stall = 0.0;

  MeterConfig meter;
  Target target = Target::kNone;

  // Packets before this index are warm-up and not measured, offered at their own load if set
  unsigned warmup = 0;
  double warmup_load = 0.0;

  // Flows of the pcap to write into the table before traffic
  bool preload = false;
  bool large = false;

  unsigned watchdog = 256;

  // Bucket reads of IPv4 frames from these sources fail with SLVERR
  std::vector<std::string> error_sources;

  // Every n-th frame comes from the host instead of the MAC
  unsigned inject_every = 0;

  // Frames from this index on start this many cycles later
  unsigned pause_before = 0;
  uint64_t pause_cycles = 0;

  // Table bases other than the model's defaults, when not zero
  uint64_t bucket_base = 0;
  uint64_t entry_base = 0;
};

inline bool ipv4_source_is(const std::vector<uint8_t> &frame, const std::string &address) {
  if (frame.size() < 34 || frame[12] != 0x08 || frame[13] != 0x00) return false;
  const std::string text = std::to_string(frame[26]) + "." + std::to_string(frame[27]) + "." +
                           std::to_string(frame[28]) + "." + std::to_string(frame[29]);
  return text == address;
}

// Model configuration of a case, with the failing DRAM lines worked out from its frames
inline RefConfig case_config(const SysCase &item, const std::vector<std::vector<uint8_t>> &frames) {
  RefConfig config;
  config.app = item.app;
  config.seed = 0x5eed0000c0ffee11ull;
  config.bucket_log2 = item.bucket_log2;
  config.auto_insert = item.auto_insert;
  config.malformed_actions = item.malformed_actions;
  config.watchdog_kills_all = item.watchdog == 1;
  if (item.bucket_base) config.bucket_base = item.bucket_base;
  if (item.entry_base) config.entry_base = item.entry_base;
  const RefModel scratch(config);
  for (const auto &frame : frames) {
    for (const auto &source : item.error_sources) {
      if (ipv4_source_is(frame, source)) config.read_error_lines.insert(scratch.bucket_line_of(frame));
    }
  }
  config.read_error_lines.erase(0);
  return config;
}

// Malformed actions: two bits per code
inline uint64_t malformed_action(unsigned code, unsigned action) {
  return uint64_t(action & 3) << (2 * code);
}

inline std::vector<SysCase> sys_cases() {
  std::vector<SysCase> cases;
  SysCase item;

  item = SysCase();
  item.name = "fwd_clean";
  item.pcap = "fwd_clean.pcap";
  item.app = App::kIpv4Forward;
  item.load = 0.6;
  cases.push_back(item);

  item.name = "fwd_backpressure";
  item.mac_stall = 0.3;
  item.mac_burst = 20;
  item.host_stall = 0.3;
  item.dram_jitter = 40;
  item.dram_stall = 0.2;
  cases.push_back(item);

  item = SysCase();
  item.name = "srtcm_clean";
  item.pcap = "srtcm_clean.pcap";
  item.app = App::kSrtcm;
  item.load = 0.4;
  item.meter = {8192, 3000, 6000, false};
  cases.push_back(item);

  item.name = "srtcm_aware";
  item.meter = {4096, 2000, 9000, true};
  item.dram_jitter = 60;
  cases.push_back(item);

  item = SysCase();
  item.name = "fw_tcp";
  item.pcap = "fw_tcp.pcap";
  item.app = App::kFirewall;
  item.load = 0.5;
  cases.push_back(item);

  item.name = "fw_tcp_backpressure";
  item.mac_stall = 0.5;
  item.mac_burst = 50;
  item.dram_jitter = 100;
  item.dram_stall = 0.3;
  cases.push_back(item);

  item.name = "fw_lookup_error";
  item.mac_stall = 0.0;
  item.mac_burst = 0;
  item.dram_jitter = 20;
  item.dram_stall = 0.0;
  item.error_sources = {"203.0.113.50", "10.0.7.7"};
  cases.push_back(item);

  item.name = "fw_inject";
  item.error_sources.clear();
  item.inject_every = 3;
  cases.push_back(item);

  item = SysCase();
  item.name = "watchdog_fwd";
  item.pcap = "fwd_clean.pcap";
  item.app = App::kIpv4Forward;
  item.watchdog = 1;
  item.load = 0.3;
  cases.push_back(item);

  item = SysCase();
  item.name = "malformed";
  item.pcap = "malformed.pcap";
  item.app = App::kIpv4Forward;
  item.load = 0.3;
  item.malformed_actions = malformed_action(1, 3) | malformed_action(2, 2) | malformed_action(4, 3) |
                           malformed_action(5, 1) | malformed_action(6, 2) | malformed_action(7, 3) |
                           malformed_action(9, 2) | malformed_action(14, 3) | malformed_action(19, 1);
  cases.push_back(item);

  item = SysCase();
  item.name = "table_full";
  item.pcap = "table_full.pcap";
  item.app = App::kFirewall;
  item.bucket_log2 = 0;
  item.load = 0.2;

  // Let the delete of the reset flow complete before the last SYN looks up, because an insert
  // only reuses a slot whose delete has completed and the two frames are of different flows
  item.pause_before = 21;
  item.pause_cycles = 3000;
  cases.push_back(item);

  item = SysCase();
  item.name = "target_c_hits";
  item.pcap = "target_c_hits.pcap";
  item.app = App::kFirewall;
  item.load = 0.8;
  item.target = Target::kC;
  item.warmup = 512;

  // The warm-up opens 256 flows back to back, each an insert. Inserts are limited to 16 claims
  // pending in kn_flk, each held for about two DRAM write latencies, so the block inserts about
  // 25 Mpps. A faster warm-up fills the reorder buffer behind waiting claims and receive drops
  // frames once 512 sequence numbers are in flight, so the warm-up is offered at 10%.
  item.warmup_load = 0.1;
  cases.push_back(item);

  item.name = "target_c_mixed";
  item.pcap = "target_c_mixed.pcap";
  item.warmup = 0;
  item.warmup_load = 0.0;
  cases.push_back(item);

  item = SysCase();
  item.name = "target_b";
  item.pcap = "target_b.pcap";
  item.app = App::kFirewall;
  item.bucket_log2 = 16;

  // Offer 75.9 Mpps, just above the target rate. Receive never backpressures, so frames beyond
  // what the block sustains would be dropped as NO_CELL and could not be told apart from a loss.
  item.load = 0.51;
  item.preload = true;
  item.target = Target::kB;
  cases.push_back(item);

  item = SysCase();
  item.name = "target_a";
  item.pcap = "target_a.pcap";
  item.app = App::kFirewall;
  item.bucket_log2 = 14;
  item.load = 1.0;
  item.target = Target::kA;
  item.large = true;

  // The first round of the traffic opens all 1,024 slots with back-to-back SYNs, faster than
  // the block inserts, so it is offered at 10%
  item.warmup = 1024;
  item.warmup_load = 0.1;
  cases.push_back(item);

  // The same shape with one flow in 40 source-translated
  item.name = "target_a_translated";
  item.pcap = "target_a_translated.pcap";
  cases.push_back(item);

  // The translated mix opened 1,024 flows at a time, every 20 rounds, at full load throughout
  item.name = "target_a_bursts";
  item.pcap = "target_a_bursts.pcap";
  item.warmup = 0;
  item.warmup_load = 0.0;
  cases.push_back(item);

  // Target (c) on the target (a) shape at 80% load
  item = SysCase();
  item.name = "target_c_spread";
  item.pcap = "target_c_spread.pcap";
  item.app = App::kFirewall;
  item.bucket_log2 = 14;
  item.load = 0.8;
  item.target = Target::kC;
  item.warmup = 1024;
  item.warmup_load = 0.1;
  cases.push_back(item);

  return cases;
}

}  // namespace sys
}  // namespace kn

#endif
