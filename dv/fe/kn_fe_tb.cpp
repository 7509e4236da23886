// Receive and parser testbench
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "kn_fe_bench.h"
#include "kn_cover.h"
#include "kn_known.h"
#include "kn_pcap.h"
#include "kn_ucode.h"
#include "verilated.h"

using namespace kn;

namespace {

std::string cases_dir = "build/fe/cases";
uint64_t next_timestamp = 1000000;

std::vector<FrameSpec> load_group(Bench &bench, const std::string &group) {
  std::vector<PcapRecord> records;
  std::vector<CaseExpectation> manifest;
  std::string problem;
  const std::string base = cases_dir + "/fe_" + group;
  std::vector<FrameSpec> frames;
  if (!read_pcap(base + ".pcap", records, problem) || !read_manifest(base + ".txt", manifest, problem)) {
    bench.error(problem);
    return frames;
  }
  for (size_t i = 0; i < records.size(); i++) {
    FrameSpec frame;
    frame.name = group + "/" + (i < manifest.size() ? manifest[i].name : std::to_string(i));
    frame.data = records[i].data;
    frame.port = unsigned(i % 15);
    frame.timestamp = records[i].timestamp_ns;
    frames.push_back(frame);
  }
  return frames;
}

FrameSpec make_frame(const std::string &name, size_t length, unsigned seed) {
  FrameSpec frame;
  frame.name = name;
  frame.data.resize(length);
  std::mt19937 random(seed);
  for (auto &byte : frame.data) byte = uint8_t(random());
  // Give the frame an unknown EtherType so that the parse is short
  if (length >= 14) {
    frame.data[12] = 0x88;
    frame.data[13] = 0xB5;
  }
  frame.port = seed % 15;
  frame.timestamp = next_timestamp;
  next_timestamp += 1000;
  return frame;
}

void send_all(Bench &bench, std::vector<FrameSpec> frames, Pace pace, bool host = false) {
  for (auto &frame : frames) {
    frame.pace = pace;
    bench.send(frame, host);
  }
}

void finish(Bench &bench) {
  bench.drain();
  bench.check_counters();
  if (!bench.hold_frees && !bench.hold_tx && bench.free_count() != kCells) {
    bench.error("free cell count is " + std::to_string(bench.free_count()) + " after every frame was freed");
  }
}

// Traffic groups through the whole front end
void run_group(Bench &bench, const std::string &group, double ready) {
  bench.out_ready_probability = ready;
  auto frames = load_group(bench, group);
  std::printf("  %s: %zu frames\n", group.c_str(), frames.size());
  send_all(bench, frames, Pace::kLine);
  finish(bench);
}

void case_clean(Bench &bench) {
  for (const char *group : {"clean", "vlan", "ipv6ext", "ipv4", "padding"}) run_group(bench, group, 0.7);
}

void case_malformed(Bench &bench) {
  for (const char *group : {"malformed", "checksum", "beyond"}) run_group(bench, group, 0.7);
}

void case_malformed_actions(Bench &bench) {
  std::mt19937 random(5);
  for (unsigned code = 1; code < 32; code++) bench.parse.set_action(code, random() & 3);
  bench.parse.seed = 0xFEEDFACECAFEBEEFull;
  for (const char *group : {"malformed", "checksum", "beyond"}) run_group(bench, group, 0.5);
}

// Bytes after the L3 end, check order, TCP options and IPv6 fragments
void case_trailer(Bench &bench) { run_group(bench, "trailer", 0.7); }

void case_window(Bench &bench) { run_group(bench, "window", 0.7); }

void case_v6frag(Bench &bench) { run_group(bench, "v6frag", 0.7); }

void case_new_rules_actions(Bench &bench) {
  std::mt19937 random(19);
  for (unsigned code = 1; code < 32; code++) bench.parse.set_action(code, random() & 3);
  bench.parse.seed = 0x5A5A00FF12345678ull;
  for (const char *group : {"trailer", "window", "v6frag"}) run_group(bench, group, 0.5);
}

// Every code dispatched without flow handling, so no malformed packet may show a key type
void case_no_flow_action(Bench &bench) {
  for (unsigned code = 1; code < 32; code++) bench.parse.set_action(code, kActionNoFlow);
  for (const char *group : {"malformed", "window", "beyond"}) run_group(bench, group, 0.7);
}

// A failed extension header keeps the IPv6 header's fields, without and with a flow
void case_ext_header_failed(Bench &bench) {
  for (unsigned code : {kMalIpv6ExtDepth, kMalIpv6ExtTrunc, kMalBeyondWindow}) {
    bench.parse.set_action(code, kActionNoFlow);
  }
  run_group(bench, "extfail", 0.7);
  bench.parse.malformed_actions = 0;
  run_group(bench, "extfail", 1.0);
}

std::vector<uint32_t> standard_program() {
  return std::vector<uint32_t>(kn_ucode_program, kn_ucode_program + KN_UC_PROGRAM_LEN);
}

// Load a program with receive disabled, as software must
void load_case_program(Bench &bench, const std::vector<uint32_t> &program) {
  bench.rx_enable = false;
  bench.run(8);
  bench.load_program(program);
  bench.rx_enable = true;
  bench.run(4);
}

// CSUM on the ICMP instruction changes nothing, because ICMP over IPv4 is never checked
void case_icmp_csum_flag(Bench &bench) {
  auto program = standard_program();
  program[KN_UC_IPV4_ICMP] |= KN_UC_CSUM;
  std::printf("  word %u is 0x%08x\n", unsigned(KN_UC_IPV4_ICMP), program[KN_UC_IPV4_ICMP]);
  load_case_program(bench, program);
  run_group(bench, "icmpsum", 0.8);
}

// An ETH instruction reached from IPv4 reads the Ethernet header at byte 0 again
void case_eth_again(Bench &bench) {
  constexpr unsigned kClassEthAgain = 12;
  auto program = standard_program();
  program[KN_UC_IPV4] &= ~(KN_UC_STOP(KN_UC_SEL_L3_OTHER) << KN_UC_STOP_LSB);
  program[KN_UC_IPV4_OTHER] = KN_UC_INSN(KN_UC_OP_ETH, 0, 0xFF, kClassEthAgain, 0);
  std::printf("  word %u is 0x%08x, word %u is 0x%08x\n", unsigned(KN_UC_IPV4), program[KN_UC_IPV4],
              unsigned(KN_UC_IPV4_OTHER), program[KN_UC_IPV4_OTHER]);
  load_case_program(bench, program);

  // The packet ends at the ETH instruction with its class, and the fields stay as recorded
  bench.adjust_expect = [&bench](const FrameSpec &frame, ParseResult &expect) {
    if (expect.code != kMalNone || expect.packet_class != kClassIpv4Other) return;
    expect.packet_class = kClassEthAgain;
    expect.words[0] = (expect.words[0] & ~0xF0u) | kClassEthAgain << 4;

    // Take the EtherType after the tags from the frame bytes as well
    const auto &data = frame.data;
    size_t at = 12;
    for (unsigned tags = 0; tags < 2 && data.size() > at + 1; tags++) {
      const unsigned type = unsigned(data[at]) << 8 | data[at + 1];
      if (type != 0x8100 && type != 0x88A8) break;
      at += 4;
    }
    const unsigned ethertype = data.size() > at + 1 ? unsigned(data[at]) << 8 | data[at + 1] : 0;
    if (expect.words[1] >> 16 != ethertype) {
      bench.error(frame.name + ": model EtherType " + std::to_string(expect.words[1] >> 16) + ", frame bytes " +
                  std::to_string(ethertype));
    }
  };
  run_group(bench, "ethagain", 0.8);
}

// A program that sends IPv4's other protocols to EXT keeps the IPv4 fields when that EXT fails
void case_ext_after_ipv4(Bench &bench) {
  auto program = standard_program();
  program[KN_UC_IPV4] &= ~(KN_UC_STOP(KN_UC_SEL_L3_OTHER) << KN_UC_STOP_LSB);
  program[KN_UC_IPV4_OTHER] = program[KN_UC_IPV6_EXT];
  std::printf("  word %u is 0x%08x, word %u is 0x%08x\n", unsigned(KN_UC_IPV4), program[KN_UC_IPV4],
              unsigned(KN_UC_IPV4_OTHER), program[KN_UC_IPV4_OTHER]);
  load_case_program(bench, program);
  bench.min_frame = 1;

  // Take the code of the extension header from the frame bytes in the guide's check order
  bench.adjust_expect = [&bench](const FrameSpec &frame, ParseResult &expect) {
    if (expect.code != kMalNone || expect.packet_class != kClassIpv4Other) return;
    const auto &data = frame.data;
    const unsigned protocol = expect.words[5] & 0xFF;
    const size_t l4 = expect.words[5] >> 24;
    if (protocol != 0 && protocol != 43 && protocol != 44 && protocol != 60) {
      bench.error(frame.name + ": protocol " + std::to_string(protocol) + " is not an extension header");
      return;
    }
    const size_t left = data.size() > l4 ? data.size() - l4 : 0;
    const size_t room = l4 < kHeaderWindow ? kHeaderWindow - l4 : 0;
    const size_t length = protocol == 44 ? 8 : left >= 2 ? 8 * (size_t(data[l4 + 1]) + 1) : 0;
    unsigned code = kMalNone;
    if (left < 2) {
      code = kMalIpv6ExtTrunc;
    } else if (room < 2) {
      code = kMalBeyondWindow;
    } else if (left < length) {
      code = kMalIpv6ExtTrunc;
    } else if (room < length) {
      code = kMalBeyondWindow;
    } else {
      bench.error(frame.name + ": the extension header passes, so the case does not test it");
      return;
    }

    // Keep every IPv4 field, clear the protocol and L4 offset, and drop the key
    expect.code = code;
    expect.packet_class = kClassMalformed;
    expect.words[0] &= ~(0xFFF0u | 1u << 20 | 3u << 21);
    expect.words[0] |= kClassMalformed << 4 | code << 8;
    expect.words[5] &= 0x00FF0000u;
    expect.key_type = kKeyNone;
    expect.flow_key = false;
    expect.direction = false;
    expect.key.fill(0);
    expect.key_mask = ParseResult::full_key_mask();
    expect.key_care = true;
    expect.hash = 0;
    expect.hash_care = true;
  };
  run_group(bench, "ext4fail", 0.8);
}

// An L4 word that goes on to a word of its own
struct EndAfterL4 {
  unsigned word;
  unsigned end_word;
  unsigned end_class;
  unsigned stop;
  unsigned end_op = KN_UC_OP_END;
  unsigned end_base = 0;
};

// Load the standard program with each L4 word jumping to a word that ends the packet. A packet
// that the standard program ends at that L4 word with code 0 takes the class of the word it
// jumps to, and every other result stays as the standard program gives it, because that word
// records nothing new.
void load_end_after_l4(Bench &bench, const std::vector<EndAfterL4> &redirects, unsigned end_stop = 0) {
  auto program = standard_program();
  program.resize(kUcodeWords, 0);
  std::map<unsigned, unsigned> classes;
  for (const auto &redirect : redirects) {
    const uint32_t word = program[redirect.word];
    const uint32_t kept = word & ~(0x3Fu << KN_UC_BASE_LSB) & ~(0xFFu << KN_UC_STOP_LSB);
    program[redirect.word] = kept | redirect.end_word << KN_UC_BASE_LSB | redirect.stop << KN_UC_STOP_LSB;
    program[redirect.end_word] = KN_UC_INSN(redirect.end_op, redirect.end_base, end_stop, redirect.end_class, 0);
    classes[(word >> KN_UC_CLASS_LSB) & 0xF] = redirect.end_class;
    std::printf("  word %u is 0x%08x, word %u is 0x%08x\n", redirect.word, program[redirect.word],
                redirect.end_word, program[redirect.end_word]);
  }
  load_case_program(bench, program);

  bench.adjust_expect = [classes](const FrameSpec &, ParseResult &expect) {
    if (expect.code != kMalNone) return;
    const auto found = classes.find(expect.packet_class);
    if (found == classes.end()) return;
    expect.packet_class = found->second;
    expect.words[0] = (expect.words[0] & ~0xF0u) | found->second << 4;
  };
}

// Run a group with default actions, then with random actions and a seed
void run_end_after_l4(Bench &bench, const std::string &group, unsigned action_seed) {
  run_group(bench, group, 0.8);
  std::mt19937 random(action_seed);
  for (unsigned code = 1; code < 32; code++) bench.parse.set_action(code, random() & 3);
  bench.parse.set_action(kMalL4Csum, kActionNoFlow);
  bench.parse.seed = 0x00C0FFEE5EED0001ull + action_seed;
  run_group(bench, group, 0.6);
}

// The IPv4 TCP word goes on to an END word of class 13
void case_tcp_then_end(Bench &bench) {
  load_end_after_l4(bench, {{KN_UC_IPV4_TCP, 20, 13, 0}});
  run_end_after_l4(bench, "l4end_v4", 41);
}

// The IPv4 TCP, UDP and ICMP words go on to END words of classes 13 to 15. The UDP word has
// every STOP bit set but that of selector 0, which is the only one an L4 header gives.
void case_ipv4_l4_then_end(Bench &bench) {
  load_end_after_l4(bench, {{KN_UC_IPV4_TCP, 20, 13, 0}, {KN_UC_IPV4_UDP, 21, 14, 0xFE}, {KN_UC_IPV4_ICMP, 22, 15, 0}});
  run_end_after_l4(bench, "l4end_v4", 43);
}

// The IPv6 TCP, UDP and ICMPv6 words go on to END words of classes 13 to 15
void case_ipv6_l4_then_end(Bench &bench) {
  load_end_after_l4(bench, {{KN_UC_IPV6_TCP, 23, 13, 0}, {KN_UC_IPV6_UDP, 24, 14, 0}, {KN_UC_IPV6_ICMP, 25, 15, 0}});
  run_end_after_l4(bench, "l4end_v6", 47);
}

// Operation values 10 to 15 act as END after every L4 word of both jump tables. Their BASE
// points back at the L4 word, so a word that did not end the packet would loop to the
// eight-instruction limit.
void case_l4_then_reserved_op(Bench &bench) {
  load_end_after_l4(bench, {{KN_UC_IPV4_TCP, 20, 13, 0, 10, KN_UC_IPV4_TCP},
                            {KN_UC_IPV4_UDP, 21, 14, 0, 11, KN_UC_IPV4_UDP},
                            {KN_UC_IPV4_ICMP, 22, 15, 0, 12, KN_UC_IPV4_ICMP},
                            {KN_UC_IPV6_TCP, 23, 13, 0, 13, KN_UC_IPV6_TCP},
                            {KN_UC_IPV6_UDP, 24, 14, 0, 14, KN_UC_IPV6_UDP},
                            {KN_UC_IPV6_ICMP, 25, 15, 0, 15, KN_UC_IPV6_ICMP}});
  run_group(bench, "l4end_v4", 0.8);
  run_group(bench, "l4end_v6", 0.8);
}

// Every L4 word goes on to an END word, and the held packets of both groups are reissued while
// new IPv6 frames arrive
void case_l4_then_end_reissue(Bench &bench) {
  load_end_after_l4(bench, {{KN_UC_IPV4_TCP, 20, 13, 0},
                            {KN_UC_IPV4_UDP, 21, 14, 0},
                            {KN_UC_IPV4_ICMP, 22, 15, 0},
                            {KN_UC_IPV6_TCP, 23, 11, 0},
                            {KN_UC_IPV6_UDP, 24, 12, 0},
                            {KN_UC_IPV6_ICMP, 25, 13, 0}});
  bench.hold_tx = true;
  send_all(bench, load_group(bench, "l4end_v4"), Pace::kLine);
  send_all(bench, load_group(bench, "l4end_v6"), Pace::kLine);
  bench.drain();
  const auto held = bench.held_packets();
  std::printf("  reissuing %zu packets while new frames arrive\n", held.size());
  for (const auto &packet : held) {
    bench.reissue(packet, false);
    if (packet->expect.code != kMalNone) bench.expect_counter(kCntMalformed, 1);
  }
  send_all(bench, load_group(bench, "l4end_v6"), Pace::kLine);
  bench.out_ready_probability = 0.7;
  bench.run(100);
  bench.hold_tx = false;
  finish(bench);
}

// The six L4 words go on to ETH words that stop on every selector. ETH reads byte 0 again and
// passes with the fields it found the first time, so only the class changes.
void case_l4_then_eth_again(Bench &bench) {
  load_end_after_l4(bench, {{KN_UC_IPV4_TCP, 20, 13, 0, KN_UC_OP_ETH},
                            {KN_UC_IPV4_UDP, 21, 14, 0, KN_UC_OP_ETH},
                            {KN_UC_IPV4_ICMP, 22, 15, 0, KN_UC_OP_ETH},
                            {KN_UC_IPV6_TCP, 23, 13, 0, KN_UC_OP_ETH},
                            {KN_UC_IPV6_UDP, 24, 14, 0, KN_UC_OP_ETH},
                            {KN_UC_IPV6_ICMP, 25, 15, 0, KN_UC_OP_ETH}},
                    0xFF);
  run_group(bench, "l4end_v4", 0.8);
  run_group(bench, "l4end_v6", 0.8);
}

void case_short(Bench &bench) {
  bench.min_frame = 1;
  run_group(bench, "short", 0.8);
}

void case_mix(Bench &bench) {
  std::mt19937 random(77);
  for (unsigned code = 1; code < 32; code++) bench.parse.set_action(code, random() % 3);
  bench.parse.seed = 0x0123456789ABCDEFull;
  bench.out_ready_probability = 0.8;
  auto frames = load_group(bench, "mix");
  std::printf("  mix: %zu frames, one in eight injected\n", frames.size());

  // Keep MAC and host traffic together under the parser's sustained rate
  for (size_t i = 0; i < frames.size(); i++) {
    const bool host = i % 8 == 7;
    frames[i].pace = Pace::kLine;
    frames[i].idle_before = host ? 24 : 0;
    bench.send(frames[i], host);
  }
  finish(bench);
}

// Deep headers followed by a short frame of the same flow
void case_flow_order(Bench &bench) {
  auto frames = load_group(bench, "order");
  std::printf("  %zu frames back to back, twice\n", frames.size());
  send_all(bench, frames, Pace::kBackToBack);
  bench.drain();
  send_all(bench, frames, Pace::kLine);
  finish(bench);
}

void case_sizes(Bench &bench) {
  const size_t sizes[] = {60, 64, 65, 128, 129, 9000};
  unsigned count = 0;
  for (size_t size : sizes) {
    for (unsigned i = 0; i < 24; i++) {
      FrameSpec frame = make_frame("size" + std::to_string(size) + "_" + std::to_string(i), size, count++);
      frame.pace = Pace::kLine;
      bench.send(frame);
    }
  }
  for (unsigned i = 0; i < 120; i++) {
    FrameSpec frame = make_frame("mixed_size_" + std::to_string(i), sizes[i % 6], count++);
    frame.pace = Pace::kLine;
    bench.send(frame);
  }
  std::printf("  %u frames at line rate\n", count);
  finish(bench);
}

// One cell write per cell: transmit reads may lose at most one cycle per cell written
void case_cell_writes(Bench &bench) {
  const auto head = make_frame("warmup", 60, 1);
  bench.send(head);
  bench.drain();
  const unsigned flood_cell = bench.delivered().back()->head;
  bench.hold_frees = true;
  bench.hold_tx = true;
  bench.set_read_flood(true, flood_cell);
  const uint64_t stalls_before = bench.read_stalls();
  const uint64_t reads_before = bench.reads_issued();
  const uint64_t start = bench.cycle();

  unsigned cells = 0;
  for (unsigned i = 0; i < 400; i++) {
    const size_t size = i % 2 ? 129 : 65;
    FrameSpec frame = make_frame("dr19_" + std::to_string(i), size, 100 + i);
    frame.pace = Pace::kLine;
    cells += unsigned((size + 127) / 128);
    bench.send(frame);
  }
  bench.run_until([&] { return bench.mac_frames() >= 401; }, 20000);
  bench.run(40);
  const uint64_t stalls = bench.read_stalls() - stalls_before;
  const uint64_t cycles = bench.cycle() - start;
  std::printf("  %u cells in %llu cycles, %llu reads, %llu read stalls\n", cells, (unsigned long long)cycles,
              (unsigned long long)(bench.reads_issued() - reads_before), (unsigned long long)stalls);
  if (stalls > cells) bench.error("transmit reads stalled " + std::to_string(stalls) + " times for " + std::to_string(cells) + " cell writes");
  bench.set_read_flood(false);
  bench.run(20);
  bench.hold_tx = false;
  bench.hold_frees = false;
  finish(bench);
}

// Every receive drop reason, with the reasons in precedence order
void case_drops(Bench &bench) {
  unsigned seed = 500;
  auto send = [&](const std::string &name, size_t size, bool error, bool host = false) {
    FrameSpec frame = make_frame(name, size, seed++);
    frame.mac_error = error;
    frame.pace = Pace::kLine;
    bench.send(frame, host);
  };
  send("good", 64, false);
  send("mac_error", 64, true);
  send("mac_error_long", 3000, true);
  send("runt_59", 59, false);
  send("runt_1", 1, false);
  send("mac_error_and_runt", 20, true);
  send("largest_default", 9216, false);
  send("oversize_default", 9217, false);
  send("mac_error_and_oversize", 9300, true);
  send("host_runt", 40, false, true);
  send("host_error", 100, true, true);
  send("host_good", 100, false, true);
  bench.drain();

  bench.min_frame = 64;
  bench.max_frame = 1518;
  send("runt_63", 63, false);
  send("min_64", 64, false);
  send("max_1518", 1518, false);
  send("oversize_1519", 1519, false);
  bench.drain();

  // Disabled wins over every other reason
  bench.rx_enable = false;
  bench.run(8);
  send("disabled", 64, false);
  send("disabled_error", 64, true);
  send("disabled_runt", 10, false);
  send("disabled_host", 80, false, true);
  bench.drain();
  bench.rx_enable = true;
  bench.run(8);
  send("enabled_again", 64, false);
  finish(bench);
}

// Withheld frees run the buffer out of cells, exactly at its size
unsigned fill_buffer(Bench &bench, const std::string &label) {
  bench.strict_capacity = true;
  bench.hold_frees = true;
  const size_t before = bench.delivered().size();
  const uint64_t drops_before = bench.counter(kCntDropNoCell);
  for (unsigned i = 0; i < kCells + 40; i++) {
    FrameSpec frame = make_frame(label + std::to_string(i), 128, 9000 + i);
    frame.pace = Pace::kLine;
    bench.send(frame);
  }
  bench.drain();
  const unsigned accepted = unsigned(bench.delivered().size() - before);
  std::printf("  %s: %u frames of one cell accepted, %llu dropped for no cell\n", label.c_str(), accepted,
              (unsigned long long)(bench.counter(kCntDropNoCell) - drops_before));
  bench.hold_frees = false;
  bench.drain();
  bench.strict_capacity = false;
  return accepted;
}

void case_no_cell(Bench &bench) {
  bench.read_cells = false;
  const unsigned first = fill_buffer(bench, "fill_a_");

  // Mix sizes and drop reasons between the two fills
  bench.read_cells = true;
  bench.out_ready_probability = 0.6;
  std::mt19937 random(31);
  for (unsigned i = 0; i < 300; i++) {
    const size_t size = i % 3 ? 1 + random() % 300 : 1 + random() % 9400;
    FrameSpec frame = make_frame("mixed_" + std::to_string(i), size, 4000 + i);
    frame.mac_error = random() % 7 == 0;
    frame.pace = Pace::kLine;
    bench.send(frame);
  }
  bench.drain();
  std::printf("  mixed sizes: %zu frames delivered in all, %u cells free\n", bench.delivered().size(), bench.free_count());

  bench.read_cells = false;
  const unsigned second = fill_buffer(bench, "fill_b_");
  if (first != kCells || second != kCells) {
    bench.error("buffer held " + std::to_string(first) + " and then " + std::to_string(second) + " cells, expected " + std::to_string(kCells));
  }
  bench.check_counters();
}

void case_no_seq(Bench &bench) {
  bench.strict_capacity = true;
  bench.hold_releases = true;
  bench.read_cells = false;
  for (unsigned i = 0; i < kSeqSlots + 20; i++) {
    FrameSpec frame = make_frame("seq_" + std::to_string(i), 60, 7000 + i);
    frame.pace = Pace::kLine;
    bench.send(frame);
  }
  bench.drain();
  std::printf("  %zu delivered with releases withheld\n", bench.delivered().size());
  bench.hold_releases = false;
  bench.drain();
  for (unsigned i = 0; i < 40; i++) {
    FrameSpec frame = make_frame("after_" + std::to_string(i), 60, 7600 + i);
    frame.pace = Pace::kLine;
    bench.send(frame);
  }
  bench.strict_capacity = false;
  finish(bench);
}

// Single-bit correction and double-bit detection in the packet buffer
void case_ecc(Bench &bench) {
  bench.hold_tx = true;
  auto frames = load_group(bench, "clean");
  for (unsigned i = 0; i < 5; i++) {
    frames[i].pace = Pace::kLine;
    bench.send(frames[i]);
  }
  FrameSpec body = make_frame("three_cells", 300, 42);
  body.pace = Pace::kLine;
  bench.send(body);
  bench.drain();
  auto held = bench.held_packets();
  if (held.size() != 6) {
    bench.error("expected six held packets, found " + std::to_string(held.size()));
    return;
  }

  // Single-bit errors are corrected on transmit and reissue reads
  bench.corrupt_cell(held[0]->head, 1, 0);
  bench.corrupt_cell(held[1]->head, 1, 1);
  bench.corrupt_cell(held[3]->head, 1, 0);
  bench.reissue(held[3], false);

  // Double-bit errors set the half flag and give a reissue BUFFER_ERROR
  bench.corrupt_cell(held[2]->head, 2, 1);
  held[2]->uncorrectable[0] = 2;
  bench.corrupt_cell(held[4]->head, 2, 0);
  held[4]->uncorrectable[0] = 1;
  bench.reissue(held[4], true);
  bench.reissue(held[5], false);
  bench.run(200);
  bench.hold_tx = false;
  bench.drain();

  // Every logged buffer event names a corrupted row with the right kind
  const std::set<unsigned> single = {held[0]->head, held[1]->head, held[3]->head};
  const std::set<unsigned> dual = {held[2]->head, held[4]->head};
  std::set<unsigned> corrected_rows;
  std::set<unsigned> uncorrected_rows;
  for (const auto &event : bench.buffer_events()) {
    std::printf("  buffer event @%llu: code %u row %u\n", (unsigned long long)event.cycle, event.code, event.row);
    if (event.code == 0 && single.count(event.row)) {
      corrected_rows.insert(event.row);
      bench.expect_counter(kCntEccCorrected, 1);
    } else if (event.code == 1 && dual.count(event.row)) {
      uncorrected_rows.insert(event.row);
      bench.expect_counter(kCntEccUncorrected, 1);
    } else {
      bench.error("buffer event code " + std::to_string(event.code) + " for row " + std::to_string(event.row));
    }
  }

  // The scrubber may find a row before or after the reads, so the counters follow the log
  bench.expect_counter(kCntMalformed, 1);
  bench.check_counters();
  if (corrected_rows != single) bench.error("not every single-bit row was logged as corrected");
  if (uncorrected_rows != dual) bench.error("not every double-bit row was logged as uncorrectable");
}

void case_reissue(Bench &bench) {
  bench.hold_tx = true;
  auto frames = load_group(bench, "ipv6ext");
  send_all(bench, frames, Pace::kLine);
  bench.drain();
  auto held = bench.held_packets();
  std::printf("  reissuing %zu packets while new frames arrive\n", held.size());
  for (const auto &packet : held) {
    bench.reissue(packet, false);
    if (packet->expect.code != kMalNone) bench.expect_counter(kCntMalformed, 1);
  }
  auto more = load_group(bench, "vlan");
  send_all(bench, more, Pace::kLine);
  bench.run(100);
  bench.hold_tx = false;
  finish(bench);
}

void case_rx_disabled(Bench &bench) {
  // Toggle the enable while a long frame arrives: the first beat decides
  bench.rx_enable = true;
  FrameSpec accepted = make_frame("enabled_at_first_beat", 1000, 1);
  bench.send(accepted);
  bench.run_until([&] { return bench.mac_beats() >= 2; }, 5000);
  bench.rx_enable = false;
  bench.drain();

  FrameSpec dropped = make_frame("disabled_at_first_beat", 1000, 2);
  bench.send(dropped);
  const uint64_t beats = bench.mac_beats();
  bench.run_until([&] { return bench.mac_beats() >= beats + 2; }, 5000);
  bench.rx_enable = true;
  bench.drain();

  bench.rx_enable = false;
  run_group(bench, "clean", 1.0);
  bench.rx_enable = true;
  run_group(bench, "clean", 1.0);
}

// MAX_FRAME written while a 3,000-byte frame waits between two of its beats. The writes fall
// in the middle of a 12-cycle hold, so the limit in force at every beat is plain.
void case_max_frame_in_frame(Bench &bench) {
  struct Write {
    unsigned after_beat;
    unsigned limit;
  };
  struct Step {
    const char *name;
    bool host;
    unsigned limit_at_first;
    std::vector<Write> writes;
  };
  const std::vector<Step> steps = {
      {"raised_after_oversize", false, 1000, {{20, 9216}}},
      {"raised_after_injected_oversize", true, 1000, {{20, 9216}}},
      {"lowered_under_frame", false, 9216, {{20, 2000}}},
      {"lowered_under_injected_frame", true, 9216, {{20, 2000}}},
      {"lowered_under_received_then_raised", false, 9216, {{20, 1000}, {30, 9216}}},
      {"lowered_under_received_then_raised_injected", true, 9216, {{20, 1000}, {30, 9216}}},
  };
  auto beats = [&](bool host) { return host ? bench.host_beats() : bench.mac_beats(); };
  auto hold = [&](bool host, bool on) { (host ? bench.hold_inject : bench.hold_mac) = on; };

  unsigned seed = 8200;
  for (const Step &step : steps) {
    bench.max_frame = step.limit_at_first;
    bench.run(8);
    auto frames_taken = [&] { return bench.counter(kCntRxFrames) + bench.counter(kCntInjectFrames); };
    auto model_taken = [&] { return bench.expected_counter(kCntRxFrames) + bench.expected_counter(kCntInjectFrames); };
    const uint64_t oversize_before = bench.counter(kCntDropOversize);
    const uint64_t model_oversize_before = bench.expected_counter(kCntDropOversize);
    const uint64_t taken_before = frames_taken();
    const uint64_t model_taken_before = model_taken();
    const uint64_t start = beats(step.host);
    bench.send(make_frame(std::string("max_") + step.name, 3000, seed++), step.host);

    // Hold the frame after the chosen beat and write the new limit halfway through the hold
    std::string trace = "MAX_FRAME " + std::to_string(step.limit_at_first);
    for (const Write &write : step.writes) {
      if (!bench.run_until([&] { return beats(step.host) >= start + write.after_beat; }, 20000)) {
        bench.error(std::string(step.name) + ": beat " + std::to_string(write.after_beat) + " never came");
      }
      hold(step.host, true);
      bench.run(6);
      bench.max_frame = write.limit;
      bench.run(6);
      hold(step.host, false);
      trace += ", " + std::to_string(write.limit) + " after beat " + std::to_string(write.after_beat);
    }
    bench.drain();
    std::printf("  %s (%s): %llu oversize drops (model %llu), %llu frames taken (model %llu), %u cells free\n",
                step.name, trace.c_str(), (unsigned long long)(bench.counter(kCntDropOversize) - oversize_before),
                (unsigned long long)(bench.expected_counter(kCntDropOversize) - model_oversize_before),
                (unsigned long long)(frames_taken() - taken_before),
                (unsigned long long)(model_taken() - model_taken_before), bench.free_count());
    bench.check_counters();
    if (bench.free_count() != kCells) {
      bench.error(std::string(step.name) + ": " + std::to_string(bench.free_count()) + " cells free after the drain");
    }
  }

  // A frame under a steady limit still goes through whole
  bench.max_frame = 9216;
  bench.run(8);
  bench.send(make_frame("max_steady_after_changes", 3000, seed++));
  finish(bench);
}

void bring_up(Bench &bench);

// Aging time: bits 51:20 of the newest frame's ingress timestamp, dropped frames included
void case_age_now(Bench &bench) {
  auto expect_now = [&](uint64_t timestamp, const std::string &after) {
    const uint32_t want = uint32_t((timestamp & 0xFFFFFFFFFFFFull) >> 20);
    if (bench.age_now() != want) {
      char text[128];
      std::snprintf(text, sizeof text, "rx_age_now 0x%08x after %s, expected 0x%08x", bench.age_now(),
                    after.c_str(), want);
      bench.error(text);
    }
  };
  expect_now(0, "reset");

  struct Step {
    const char *name;
    uint64_t timestamp;
    bool host;
    bool mac_error;
  };
  const Step steps[] = {
      {"first_mac", 0x123456789ABCull, false, false},  {"below_window", 0xFFFFFull, false, false},
      {"window_lsb", 0x100000ull, false, false},       {"injected", 0x0000ABCDE12345ull, true, false},
      {"mac_error_drop", 0xFEDCBA987654ull, false, true}, {"older_than_last", 0x000000300000ull, false, false},
      {"all_ones", 0xFFFFFFFFFFFFull, false, false},
  };
  unsigned index = 0;
  for (const Step &step : steps) {
    FrameSpec frame = make_frame(std::string("age_") + step.name, 60 + 40 * index, 8100 + index);
    frame.timestamp = step.timestamp;
    frame.mac_error = step.mac_error;
    bench.send(frame, step.host);
    bench.drain();
    expect_now(step.timestamp, step.name);
    index++;
  }

  // Held through idle cycles and back to zero in reset
  bench.run(200);
  expect_now(0xFFFFFFFFFFFFull, "idle cycles");
  bench.reset();
  expect_now(0, "a second reset");
  bring_up(bench);
}

void case_reset_mid_frame(Bench &bench) {
  bench.out_ready_probability = 0.2;
  auto frames = load_group(bench, "ipv6ext");
  send_all(bench, frames, Pace::kLine);
  FrameSpec jumbo = make_frame("jumbo_cut_by_reset", 9000, 3);
  bench.send(jumbo);
  const uint64_t beats_before = frames.size() * 2;
  bench.run_until([&] { return bench.mac_beats() >= beats_before + 4; }, 20000);
  std::printf("  reset after %llu beats with %zu packets delivered\n", (unsigned long long)bench.mac_beats(),
              bench.delivered().size());
  bench.reset(5);
  bring_up(bench);
  run_group(bench, "clean", 0.8);
  run_group(bench, "malformed", 0.8);
}

void case_reset_mid_inject(Bench &bench) {
  bench.out_ready_probability = 0.5;
  auto frames = load_group(bench, "clean");
  send_all(bench, frames, Pace::kLine);
  FrameSpec cut = make_frame("inject_cut_by_reset", 4000, 11);
  bench.send(cut, true);
  bench.run_until([&] { return bench.host_beats() >= 12; }, 40000);
  std::printf("  reset after %llu inject beats and %llu MAC beats with %zu packets delivered\n",
              (unsigned long long)bench.host_beats(), (unsigned long long)bench.mac_beats(), bench.delivered().size());
  if (bench.host_beats() < 12) bench.error("the injected frame did not get under way before the reset");

  // Offer an injected frame from the first cycle after initialization
  bench.reset(5);
  bench.load_microcode();
  bench.rx_enable = true;
  bench.send(make_frame("inject_first_cycle", 200, 12), true);
  uint64_t done_cycle = 0;
  bench.run_until([&] {
    if (bench.init_done() && !done_cycle) done_cycle = bench.cycle();
    return bench.host_beats() > 0;
  }, 20000);
  std::printf("  initialization done at cycle %llu, injected beat taken at %llu\n", (unsigned long long)done_cycle,
              (unsigned long long)bench.cycle());
  if (bench.cycle() != done_cycle + 1) bench.error("injected frame was not taken in the first cycle after initialization");
  bench.drain();

  // Run both sources together after the reset
  auto more = load_group(bench, "ipv4");
  send_all(bench, frames, Pace::kLine);
  send_all(bench, more, Pace::kBackToBack, true);
  finish(bench);
}

// A row with a queued ECC rewrite is freed and written by a new frame before the rewrite
// lands. One-beat frames back to back make receive write in every cycle, which holds the
// rewrite off, and a nearly full buffer hands the freed row to one of them.
void case_rewrite_race(Bench &bench) {
  constexpr unsigned kSpare = 9;
  constexpr unsigned kFillFrames = 28;
  constexpr unsigned kFillBytes = 9216;
  bench.out_ready_probability = 1.0;
  for (unsigned delay = 0; delay < 7; delay++) {
    const std::string tag = "dr8_" + std::to_string(delay) + "_";

    // Hold a one-cell victim and fill the buffer up to the spare cells
    bench.hold_tx = true;
    FrameSpec victim = make_frame(tag + "victim", 100, 800 + delay);
    victim.pace = Pace::kLine;
    bench.send(victim);
    for (unsigned i = 0; i < kFillFrames; i++) {
      FrameSpec fill = make_frame(tag + "fill_" + std::to_string(i), kFillBytes, 810 + i);
      fill.pace = Pace::kBackToBack;
      bench.send(fill);
    }
    bench.drain();
    const unsigned left = bench.free_count();
    if (left > kSpare) {
      FrameSpec last = make_frame(tag + "fill_last", size_t(left - kSpare) * kCellBytes, 850);
      last.pace = Pace::kLine;
      bench.send(last);
      bench.drain();
    }
    if (bench.free_count() != kSpare) {
      bench.error(tag + "setup left " + std::to_string(bench.free_count()) + " free cells, expected " + std::to_string(kSpare));
      return;
    }
    const auto held = bench.held_packets();
    const unsigned row = held.front()->head;

    // Correct one bit on the victim's transmit read, then flood after the chosen delay
    bench.corrupt_cell(row, 1, 0);
    const uint64_t reads = bench.reads_issued();
    const size_t events_before = bench.buffer_events().size();
    bench.hold_tx = false;
    bench.run_until([&] { return bench.reads_issued() > reads; }, 1000);
    bench.run(delay);
    for (unsigned i = 0; i <= kSpare; i++) {
      FrameSpec fresh = make_frame(tag + "new_" + std::to_string(i), 60, 900 + 16 * delay + i);
      fresh.pace = Pace::kBackToBack;
      bench.send(fresh);
    }
    if (!bench.drain(40000)) return;

    // The row must have gone to a new frame, whose read compared its bytes
    std::string taker;
    for (const auto &packet : bench.delivered()) {
      if (packet->frame.name.rfind(tag + "new_", 0) == 0 && packet->head == row) taker = packet->frame.name;
    }
    std::printf("  delay %u: row %u corrected on read and taken by %s\n", delay, row, taker.empty() ? "no new frame" : taker.c_str());
    if (taker.empty()) bench.error(tag + "no new frame took row " + std::to_string(row) + ", so the race was not set up");

    // Count the correction of the victim's row and nothing else
    unsigned corrected = 0;
    for (size_t i = events_before; i < bench.buffer_events().size(); i++) {
      const auto &event = bench.buffer_events()[i];
      if (event.code == 0 && event.row == row) {
        corrected++;
        bench.expect_counter(kCntEccCorrected, 1);
      } else {
        bench.error(tag + "buffer event code " + std::to_string(event.code) + " for row " + std::to_string(event.row));
      }
    }
    if (corrected == 0) bench.error(tag + "the victim's row was not logged as corrected");
  }
  finish(bench);
}

void case_first_cycle(Bench &bench) {
  bench.reset(4);
  bench.load_microcode();
  if (bench.init_done()) bench.error("initialization ended before the microcode was loaded");
  bench.rx_enable = true;
  FrameSpec frame = make_frame("first_cycle", 64, 9);
  bench.send(frame);
  uint64_t done_cycle = 0;
  bench.run_until([&] {
    if (bench.init_done() && !done_cycle) done_cycle = bench.cycle();
    return bench.mac_beats() > 0;
  }, 20000);
  if (!bench.init_done()) bench.error("initialization did not finish");
  std::printf("  initialization done at cycle %llu, frame taken at %llu\n", (unsigned long long)done_cycle,
              (unsigned long long)bench.cycle());
  if (bench.cycle() != done_cycle + 1) bench.error("frame was not taken in the first cycle after initialization");
  finish(bench);
}

void check_rate(Bench &bench, const std::string &group, double pace, double limit) {
  bench.out_ready_probability = 1.0;
  bench.context_return_delay = 4;
  auto frames = load_group(bench, group);
  const int first_id = int(bench.delivered().size());
  for (auto &frame : frames) {
    frame.pace = Pace::kFixed;
    frame.interval = pace;
    bench.send(frame);
  }
  bench.drain();
  const RateSample sample = bench.rate(first_id, first_id + int(frames.size()) - 1);
  const double measured = sample.cycles_per_packet();
  std::printf("  %s: %u packets sent every %.2f cycles, %.2f cycles per packet out, latency %llu to %llu\n",
              group.c_str(), sample.packets, pace, measured, (unsigned long long)sample.first_latency,
              (unsigned long long)sample.last_latency);
  if (sample.packets != frames.size()) bench.error(group + ": not every frame was delivered");
  if (measured > limit + 0.05) bench.error(group + ": " + std::to_string(measured) + " cycles per packet, limit " + std::to_string(limit));
  if (sample.last_latency > sample.first_latency + 8) bench.error(group + ": parse latency grows, so the parser falls behind");
  bench.check_counters();
}

void case_rate_tcp64(Bench &bench) { check_rate(bench, "rate_tcp64", 3.0, 3.0); }

void case_rate_deep(Bench &bench) {
  const double line = wire_cycles(98);
  check_rate(bench, "rate_deep", line, line);
}

void case_inject(Bench &bench) {
  auto frames = load_group(bench, "clean");
  auto more = load_group(bench, "ipv4");
  for (auto &frame : frames) frame.pace = Pace::kBackToBack;
  for (auto &frame : more) frame.pace = Pace::kBackToBack;
  send_all(bench, frames, Pace::kLine, false);
  send_all(bench, more, Pace::kBackToBack, true);
  bench.out_ready_probability = 0.6;
  finish(bench);
}

// The parser takes a frame only with a context in hand
void case_context_wait(Bench &bench) {
  for (unsigned i = 0; i < 120; i++) {
    FrameSpec frame = make_frame("context_wait_" + std::to_string(i), 128, 300 + i);
    frame.pace = Pace::kLine;
    bench.send(frame);
  }
  for (unsigned round = 0; round < 12; round++) {
    bench.run(60);
    bench.hold_contexts = true;
    bench.run(18);
    bench.hold_contexts = false;
  }
  finish(bench);
}

struct Case {
  const char *name;
  std::function<void(Bench &)> body;
};

void bring_up(Bench &bench) {
  if (!bench.wait_init()) bench.error("initialization did not finish");
  bench.load_microcode();
  bench.rx_enable = true;
  bench.run(4);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->assertOn(true);
  context->randReset(2);
  context->randSeed(20261);
  std::string only;
  std::string known_list;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("--cases=", 0) == 0) cases_dir = arg.substr(8);
    if (arg.rfind("--only=", 0) == 0) only = arg.substr(7);
    if (arg.rfind("--known=", 0) == 0) known_list = arg.substr(8);
  }

  const std::vector<Case> cases = {
      {"clean_traffic", case_clean},
      {"malformed_codes", case_malformed},
      {"malformed_actions", case_malformed_actions},
      {"l4_sum_after_l3_end", case_trailer},
      {"window_and_check_order", case_window},
      {"ipv6_fragment_routing", case_v6frag},
      {"new_rules_actions", case_new_rules_actions},
      {"no_flow_action", case_no_flow_action},
      {"short_frames", case_short},
      {"random_mix_with_inject", case_mix},
      {"flow_order", case_flow_order},
      {"frame_sizes_line_rate", case_sizes},
      {"one_write_per_cell", case_cell_writes},
      {"drop_reasons", case_drops},
      {"no_free_cell_and_leak", case_no_cell},
      {"no_sequence_number", case_no_seq},
      {"ecc_correct_detect", case_ecc},
      {"reissue", case_reissue},
      {"receive_disabled", case_rx_disabled},
      {"max_frame_changed_in_frame", case_max_frame_in_frame},
      {"age_now", case_age_now},
      {"reset_mid_frame", case_reset_mid_frame},
      {"reset_mid_inject", case_reset_mid_inject},
      {"ecc_rewrite_race", case_rewrite_race},
      {"first_cycle_after_init", case_first_cycle},
      {"inject_source", case_inject},
      {"context_wait", case_context_wait},
      {"parser_rate_tcp64", case_rate_tcp64},
      {"parser_rate_deepest", case_rate_deep},
      {"ext_header_failed_fields", case_ext_header_failed},
      {"icmp_csum_flag_ipv4", case_icmp_csum_flag},
      {"eth_instruction_again", case_eth_again},
      {"ext_after_ipv4_fields", case_ext_after_ipv4},
      {"tcp_then_end_class_13", case_tcp_then_end},
      {"ipv4_l4_then_end", case_ipv4_l4_then_end},
      {"ipv6_l4_then_end", case_ipv6_l4_then_end},
      {"l4_then_reserved_op", case_l4_then_reserved_op},
      {"l4_then_end_reissue", case_l4_then_end_reissue},
      {"l4_then_eth_again", case_l4_then_eth_again},
  };

  // Declare the cover points, each case with the events that show its situation happened
  KN_COVER_DECLARE("kn_fe_bench", {
      {"clean_traffic", "clean_two_tags", "clean_l4_checked"},
      {"malformed_codes", "ipv4_checksum_bad", "l4_checksum_bad", "beyond_window"},
      {"malformed_actions", "punt_action", "no_flow_action", "drop_action"},
      {"l4_sum_after_l3_end", "l4_checked_before_trailer"},
      {"window_and_check_order", "beyond_window", "l4_header_malformed"},
      {"ipv6_fragment_routing", "ipv6_routing_l4_checked", "ipv6_later_fragment"},
      {"new_rules_actions", "punt_action", "no_flow_action"},
      {"no_flow_action", "no_flow_action"},
      {"ext_header_failed_fields", "ipv6_ext_failed"},
      {"icmp_csum_flag_ipv4", "ipv4_icmp_out"},
      {"eth_instruction_again", "class_12_out"},
      {"ext_after_ipv4_fields", "ipv4_ext_failed"},
      {"tcp_then_end_class_13", "end_after_tcp_syn", "end_after_tcp", "l4_checksum_bad"},
      {"ipv4_l4_then_end", "end_after_tcp", "end_after_udp", "end_after_icmp_echo", "l4_checksum_bad"},
      {"ipv6_l4_then_end", "end_after_tcp", "end_after_udp", "end_after_icmp6_echo", "l4_checksum_bad"},
      {"l4_then_reserved_op", "end_after_tcp", "end_after_udp", "end_after_icmp_echo", "end_after_icmp6_echo"},
      {"l4_then_end_reissue", "reissue_end_after_l4"},
      {"l4_then_eth_again", "end_after_tcp", "end_after_udp", "end_after_icmp_echo", "end_after_icmp6_echo"},
      {"short_frames", "short_frame_malformed"},
      {"random_mix_with_inject", "injected_malformed"},
      {"flow_order", "same_flow_back_to_back"},
      {"frame_sizes_line_rate", "jumbo_out"},
      {"one_write_per_cell", "transmit_read_stall"},
      {"drop_reasons", "drop_mac_error", "drop_runt", "drop_oversize", "drop_disabled", "taken_at_min_frame",
       "taken_at_max_frame"},
      {"receive_disabled", "drop_disabled", "enable_changed_in_frame"},
      {"max_frame_changed_in_frame", "raised_after_oversize", "raised_after_injected_oversize", "lowered_in_frame",
       "lowered_in_injected_frame"},
      {"age_now", "age_from_dropped_frame", "age_moves_back"},
      {"reset_mid_frame", "reset_in_mac_frame", "reset_with_packets_waiting"},
      {"reset_mid_inject", "reset_in_injected_frame"},
      {"parser_rate_tcp64", "output_within_3_cycles"},
      {"parser_rate_deepest", "output_within_6_cycles"},
  });

  int passed = 0;
  int failed = 0;
  int known = 0;
  uint64_t seed = 1;
  for (const auto &test : cases) {
    if (!only.empty() && only != test.name) continue;
    std::printf("case %s\n", test.name);
    std::fflush(stdout);
    kn_cover_case(test.name);
    Bench bench(context.get(), seed++);
    bench.reset();
    if (std::string(test.name) != "first_cycle_after_init") bring_up(bench);
    test.body(bench);
    std::string reason;
    const bool listed = kn_known_failure(known_list, "test-fe", test.name, &reason);
    if (bench.error_count() == 0 && listed) {
      failed++;
      std::printf("  FAIL: passes but is listed as a known failure\n");
    } else if (bench.error_count() == 0) {
      passed++;
      std::printf("  pass (%llu cycles)\n", (unsigned long long)bench.cycle());
    } else if (listed) {
      known++;
      std::printf("  known failure: %u errors (%s)\n", bench.error_count(), reason.c_str());
    } else {
      failed++;
      std::printf("  FAIL: %u errors\n", bench.error_count());
    }
    std::fflush(stdout);
  }
  if (known) std::printf("%d known failures, listed in the known-failure list\n", known);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
