// Harness self-test without the design
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "kn_pcap.h"
#include "kn_ref_model.h"
#include "kn_scoreboard.h"
#include "kn_sys_cases.h"
#include "kn_sys_models.h"

extern "C" {
extern const kn_entry_fn kn_dispatch_integrity[16];
extern const kn_entry_fn kn_dispatch_frames[16];
}

using kn::Line;
using kn::RefConfig;
using kn::RefModel;
using kn::RefPacket;
using kn::sys::AxiRequest;
using kn::sys::DramConfig;
using kn::sys::DramModel;
using kn::sys::LineBytes;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const std::string &text) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  std::printf("  FAIL %s\n", text.c_str());
}

uint16_t be16(const std::vector<uint8_t> &frame, size_t offset) {
  return uint16_t(frame[offset] << 8 | frame[offset + 1]);
}

// Plain one's-complement sum, written here apart from the models
uint32_t sum16(const uint8_t *data, size_t length, uint32_t sum = 0) {
  for (size_t i = 0; i + 1 < length; i += 2) sum += uint32_t(data[i]) << 8 | data[i + 1];
  if (length & 1) sum += uint32_t(data[length - 1]) << 8;
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return sum;
}

bool ipv4_checksum_ok(const std::vector<uint8_t> &frame, size_t l3) {
  const size_t length = (frame[l3] & 0xf) * 4;
  return sum16(&frame[l3], length) == 0xffff;
}

bool tcp_checksum_ok(const std::vector<uint8_t> &frame, size_t l3) {
  const size_t header = (frame[l3] & 0xf) * 4;
  const size_t total = be16(frame, l3 + 2);
  const size_t l4_length = total - header;
  uint32_t sum = sum16(&frame[l3 + 12], 8);
  sum = sum16(nullptr, 0, sum + frame[l3 + 9] + uint32_t(l4_length));
  sum = sum16(&frame[l3 + header], l4_length, sum);
  return sum == 0xffff;
}

std::vector<std::vector<uint8_t>> load_frames(const std::string &path) {
  std::vector<kn::PcapRecord> records;
  std::string error;
  std::vector<std::vector<uint8_t>> frames;
  if (!kn::read_pcap(path, records, error)) {
    check(false, error);
    return frames;
  }
  for (auto &record : records) frames.push_back(record.data);
  return frames;
}

// Run the model over a case's pcap, paced like the testbench
RefModel *run_case(const kn::sys::SysCase &item, const std::string &directory) {
  const auto frames = load_frames(directory + "/" + item.pcap);
  RefModel *model = new RefModel(kn::sys::case_config(item, frames));
  for (unsigned index = 0; index < kn::kMeters; index++) model->configure_meter(index, item.meter);
  const auto starts = kn::sys::pace(frames, item.load, 100);
  for (size_t i = 0; i < frames.size(); i++) {
    const bool injected = item.inject_every && i % item.inject_every == item.inject_every - 1;
    model->receive(frames[i], kn::make_tuser(0, false, 0, kn::sys::cycle_ns(starts[i])), injected);
  }
  return model;
}

// Flow state against the engine verifier's own flow table, which keeps flows in a map
void test_flow_table(const std::string &directory) {
  std::printf("flow state against an independent flow table\n");
  for (const auto &item : kn::sys::sys_cases()) {
    if (item.large || item.preload || item.name == "table_full" || item.name == "malformed" ||
        !item.error_sources.empty() || item.watchdog == 1) {
      continue;
    }
    RefModel *model = run_case(item, directory);
    kn::FlowTable table;
    table.auto_insert = item.auto_insert;
    unsigned compared = 0;
    unsigned differ = 0;
    for (const RefPacket &packet : model->packets()) {
      const uint32_t *bank = packet.bank;
      const unsigned protocol = bank[5] & 0xff;
      if (packet.outcome != kn::Outcome::kFirmware || packet.code != 0 || (protocol != 6 && protocol != 17)) continue;

      // The parsed fields as that table takes them
      kn::Packet fields;
      fields.packet_class = (bank[0] >> 4) & 0xf;
      fields.key_type = (bank[0] >> 21) & 3;
      fields.ethertype = bank[1] >> 16;
      fields.proto = uint8_t(protocol);
      fields.tcp_flags = uint8_t(bank[5] >> 8);
      fields.sport = uint16_t(bank[6]);
      fields.dport = uint16_t(bank[6] >> 16);
      fields.fragment = (bank[0] >> 27) & 1;
      fields.timestamp = bank[2] | uint64_t(bank[3] & 0xffff) << 32;
      const unsigned words = fields.key_type == 2 ? 4 : 1;
      for (unsigned i = 0; i < 4 * words; i++) {
        fields.src[i] = uint8_t(bank[8 + i / 4] >> (8 * (i % 4)));
        fields.dst[i] = uint8_t(bank[12 + i / 4] >> (8 * (i % 4)));
      }

      uint32_t other[32];
      const uint32_t status = table.dispatch(fields, other);
      const bool same = status == packet.status && std::memcmp(&other[16], &bank[16], 40) == 0 &&
                        std::memcmp(&other[28], &bank[28], 16) == 0;
      if (!same && differ++ < 3) {
        check(false, item.name + " packet " + std::to_string(packet.index) + ": status " +
                         std::to_string(packet.status) + ", other table says " + std::to_string(status));
      }
      table.retire(packet.retire);
      compared++;
    }
    check(differ == 0 && compared > 0, item.name + ": flow state agrees on " + std::to_string(compared) + " packets");
    delete model;
  }
}

// Model invariants on every small case
void test_invariants(const std::string &directory) {
  std::printf("model invariants on the generated traffic\n");
  for (const auto &item : kn::sys::sys_cases()) {
    if (item.large || item.preload) continue;
    RefModel *model = run_case(item, directory);
    const auto faults = model->check_invariants();
    for (const auto &fault : faults) check(false, item.name + ": " + fault);
    check(faults.empty(), item.name + ": invariants");
    check(model->uncertain_packets() == 0, item.name + ": packets the model cannot decide");
    unsigned outputs = 0;
    unsigned order_free = 0;
    for (const RefPacket &packet : model->packets()) {
      outputs += unsigned(packet.outputs.size());
      order_free += packet.meter_order_free;
    }
    std::printf("  %-20s %5zu packets, %5u outputs, %3llu inserts, %3llu deletes, %u order-free\n",
                item.name.c_str(), model->packets().size(), outputs,
                static_cast<unsigned long long>(model->counters()[kn::kCntInserts]),
                static_cast<unsigned long long>(model->counters()[kn::kCntDeletes]), order_free);
    check(outputs > 0, item.name + ": some outputs");
    delete model;
  }
}

// IPv4 forwarding, with the route table of the firmware typed in again
void test_forwarding(const std::string &directory) {
  std::printf("ipv4_fwd against hand rules\n");
  const std::map<unsigned, unsigned> route = {{10, 1}, {20, 1}, {30, 1}, {100, 2}, {172, 2}, {192, 3},
                                               {198, 3}, {203, 3}, {1, 2}, {8, 2}, {9, 1}};
  RefModel *model = run_case(kn::sys::sys_cases()[0], directory);
  unsigned checked = 0;
  for (const RefPacket &packet : model->packets()) {
    const auto &frame = packet.frame;
    size_t l3 = 14;
    unsigned type = be16(frame, 12);
    if (type == 0x8100) {
      l3 = 18;
      type = be16(frame, 16);
    }
    const std::string name = "fwd packet " + std::to_string(packet.index);
    if (type != 0x0800) {
      check(packet.outputs.size() == 1 && packet.outputs[0].dest == 2 && packet.outputs[0].reason == 1 &&
                packet.outputs[0].frame == frame,
            name + ": not IPv4 punted with reason 1");
      continue;
    }
    const unsigned ttl = frame[l3 + 8];
    auto hop = route.find(frame[l3 + 16]);
    if (ttl <= 1) {
      check(packet.outputs.empty(), name + ": expiring packet dropped");
    } else if (hop == route.end()) {
      check(packet.outputs.size() == 1 && packet.outputs[0].dest == 2 && packet.outputs[0].reason == 2,
            name + ": unrouted packet punted with reason 2");
    } else {
      const uint8_t dst[6] = {0x02, 0, 0, 0, uint8_t(hop->second), uint8_t(hop->second)};
      const uint8_t src[6] = {0x02, 0x4b, 0x4e, 0x00, 0x00, 0x01};
      bool ok = packet.outputs.size() == 1 && packet.outputs[0].dest == 1;
      if (ok) {
        const auto &out = packet.outputs[0].frame;
        ok = out.size() == frame.size() && std::memcmp(out.data(), dst, 6) == 0 &&
             std::memcmp(out.data() + 6, src, 6) == 0 && out[l3 + 8] == ttl - 1 &&
             ipv4_checksum_ok(out, l3) &&
             std::memcmp(out.data() + l3 + 20, frame.data() + l3 + 20, frame.size() - l3 - 20) == 0;
      }
      check(ok, name + ": forwarded with new MACs, TTL less one and a valid header checksum");
    }
    checked++;
  }
  std::printf("  %u IPv4 packets checked\n", checked);
  delete model;
}

// Firewall table rules on one bucket, counted by hand
void test_table_full(const std::string &directory) {
  std::printf("firewall with one bucket\n");
  kn::sys::SysCase item;
  for (const auto &candidate : kn::sys::sys_cases()) {
    if (candidate.name == "table_full") item = candidate;
  }
  RefModel *model = run_case(item, directory);
  const auto &counters = model->counters();
  check(counters[kn::kCntTableFull] == 2, "two SYNs find the bucket full");
  check(counters[kn::kCntInserts] == 9, "nine inserts");
  check(counters[kn::kCntDeletes] == 1, "one delete by RST");
  unsigned sent = 0;
  for (const RefPacket &packet : model->packets()) sent += unsigned(packet.outputs.size());
  check(sent == 19, "19 frames sent, " + std::to_string(sent) + " seen");
  const auto &packets = model->packets();
  check(packets[8].status == 3 && packets[9].status == 3, "ninth and tenth SYN see TABLE_FULL");
  check(packets[18].status == 2 && packets[18].outputs.empty(), "data of a refused flow is NOT_FOUND");
  check(packets[21].status == 1 && packets[21].entry == 0, "a later SYN takes the freed slot 0");

  // The table as DRAM would hold it, and a corrupted copy that must fail
  auto image = [&](uint64_t address) {
    auto found = model->table().find(address);
    return found == model->table().end() ? Line{} : found->second;
  };
  check(model->compare_table(image).empty(), "table compares with itself");
  auto corrupt = [&](uint64_t address) {
    Line line = image(address);
    if (address == model->entry_address(3)) line[50] ^= 1;
    return line;
  };
  check(model->compare_table(corrupt).size() == 1, "a flipped state bit is found");
  delete model;
}

// Firewall NAT of an inside SYN to the outside, computed by hand
void test_firewall_nat(const std::string &directory) {
  std::printf("firewall translation\n");
  kn::sys::SysCase item = kn::sys::sys_cases()[4];
  RefModel *model = run_case(item, directory);
  unsigned translated = 0;
  for (const RefPacket &packet : model->packets()) {
    const auto &frame = packet.frame;
    if (be16(frame, 12) != 0x0800 || frame[23] != 6 || packet.outputs.empty()) continue;
    const uint8_t *src = &frame[26];
    const uint8_t *dst = &frame[30];
    const uint8_t flags = frame[47];
    if (src[0] != 10 || dst[0] == 10 || flags != 0x02 || packet.entry < 0) continue;

    // The translated address and port come from the flow's entry index
    const unsigned index = unsigned(packet.entry);
    const unsigned port = 0x8000 | (index & 0x7fff);
    const auto &out = packet.outputs[0].frame;
    const uint8_t public_address[4] = {198, 51, 100, uint8_t(128 + (index >> 15))};
    check(std::memcmp(&out[26], public_address, 4) == 0 && be16(out, 34) == port &&
              ipv4_checksum_ok(out, 14) && tcp_checksum_ok(out, 14),
          "SYN of packet " + std::to_string(packet.index) + " translated to port " + std::to_string(port));
    translated++;
  }
  check(translated == 8, "8 translated SYNs, " + std::to_string(translated) + " seen");
  delete model;
}

// srTCM colors for one flow, computed by hand
void test_meter() {
  std::printf("srTCM colors and tokens\n");
  RefConfig config;
  config.app = kn::App::kSrtcm;
  RefModel model(config);
  const kn::MeterConfig meter = {8192, 1500, 3000, false};
  for (unsigned index = 0; index < kn::kMeters; index++) model.configure_meter(index, meter);

  // A 1000-byte UDP frame
  std::vector<uint8_t> frame(1000, 0);
  const uint8_t header[] = {0x02, 0x4b, 0x4e, 0, 0, 1, 2, 0, 0, 0, 0x10, 1, 0x08, 0x00,
                            0x45, 0, 0x03, 0xd6, 0, 0, 0, 0, 64, 17, 0, 0, 10, 0, 0, 1, 10, 0, 0, 2,
                            0x12, 0x34, 0x56, 0x78, 0x03, 0xc2, 0, 0};
  std::memcpy(frame.data(), header, sizeof header);
  const uint16_t checksum = uint16_t(~sum16(&frame[14], 20));
  frame[24] = checksum >> 8;
  frame[25] = checksum & 0xff;

  const uint64_t times[] = {1000, 1000, 1000, 1000, 1000, 126000};
  const unsigned want[] = {0, 1, 1, 1, 2, 0};
  for (unsigned i = 0; i < 6; i++) {
    const RefPacket &packet = model.receive(frame, kn::make_tuser(0, false, 0, times[i]), false);
    check(packet.colors.size() == 1 && packet.colors[0] == want[i],
          "packet " + std::to_string(i) + " color " + std::to_string(want[i]));
    const unsigned dscp = want[i] == 0 ? 10 : 12;
    const bool sent = packet.outputs.size() == 1 && (packet.outputs[0].frame[15] >> 2) == dscp;
    check(want[i] == 2 ? packet.outputs.empty() : sent, "packet " + std::to_string(i) + " remarked by color");
  }
  const RefPacket &last = model.packets().back();
  const unsigned index = last.meter_requests.at(0).index;
  const kn::MeterState &state = model.meters().state(index);
  check(state.tc == (500ull << 16) && state.te == (3000ull << 16) && state.last == 126000,
        "tokens after the refill: Tc 500, Te 3000 bytes");
  const uint32_t *words = &last.retire.bank[28];
  check(words[1] == 2 && words[2] == 3 && words[3] == 1, "state counts 2 green, 3 yellow and 1 red");
  check(model.counters()[kn::kCntMeterOps] == 6, "six meter operations");
}

// MAX_FRAME changes within a frame, and the fields of headers that passed before a failed one
void test_receive_limits(const std::string &directory) {
  std::printf("receive limits and fields after a failed header\n");
  const auto longs = load_frames(directory + "/frames_long.pcap");
  const auto ext = load_frames(directory + "/frames_ext.pcap");
  if (longs.size() < 3 || ext.size() < 3) {
    check(false, "frames_long.pcap or frames_ext.pcap missing");
    return;
  }
  const std::vector<uint8_t> &big = longs[0];
  auto oversize = [](const RefPacket &packet) {
    return packet.outcome == kn::Outcome::kRxDrop && packet.rx_counter == kn::kCntRxDropOversize;
  };
  RefConfig config;
  config.entries = kn_dispatch_frames;

  // Raised after the length passed the old limit, or lowered past the length and raised again
  config.max_frame = 1000;
  RefModel raised(config);
  raised.change_max_frame(9216, 1280, 0);
  check(oversize(raised.receive(big, 0, false)), "a frame past 1,000 before the raise is oversize");
  check(!oversize(raised.receive(big, 0, false)), "the next frame meets the raised limit");
  config.max_frame = 9216;
  RefModel lowered(config);
  lowered.change_max_frame(1000, 1280, 0);
  lowered.change_max_frame(9216, 1408, 0);
  check(oversize(lowered.receive(big, 0, false)), "a frame past a lowered limit for two beats is oversize");

  // Lowered before the length passed it, on the inject stream only
  RefModel inject(config);
  inject.change_max_frame(1000, 0, 320);
  check(oversize(inject.receive(longs[2], 0, false)), "a 1,500-byte MAC frame after the change meets 1,000");
  check(oversize(inject.receive(big, 0, true)), "an injected frame lowered at 320 bytes is oversize");
  std::vector<uint8_t> exact(big.begin(), big.begin() + 1000);
  check(!oversize(inject.receive(exact, 0, false)), "a 1,000-byte frame passes a limit of 1,000");

  // Longer than 16,383 bytes whatever MAX_FRAME says
  config.max_frame = 65535;
  RefModel huge(config);
  std::vector<uint8_t> longest = big;
  longest.resize(16384, 0x5a);
  check(oversize(huge.receive(longest, 0, false)), "a 16,384-byte frame is oversize at a MAX_FRAME of 65,535");
  longest.resize(16383);
  check(!oversize(huge.receive(longest, 0, false)), "a 16,383-byte frame is not");

  // Code 12 keeps the Ethernet and IPv6 fields and has no protocol or L4 offset
  config.max_frame = 9216;
  config.malformed_actions = kn::sys::malformed_action(12, 1);
  RefModel fields(config);
  const std::vector<uint8_t> &frame = ext[0];
  const RefPacket &packet = fields.receive(frame, 0, false);
  check(packet.code == 12 && packet.packet_class == 9 && packet.status == 7, "three extension headers give code 12");
  bool addresses = true;
  for (unsigned i = 0; i < 8; i++) {
    const size_t at = 22 + 4 * i;
    const uint32_t word = frame[at] | frame[at + 1] << 8 | frame[at + 2] << 16 | uint32_t(frame[at + 3]) << 24;
    addresses = addresses && packet.bank[8 + i] == word;
  }
  check(addresses, "code 12 keeps the IPv6 addresses in bank words 8 to 15");
  const uint32_t traffic_class = (be16(frame, 14) >> 4) & 0xff;
  check(packet.bank[4] == (uint32_t(frame[21]) << 16 | traffic_class << 24), "code 12 keeps the hop limit and traffic class");
  check(packet.bank[5] == 14u << 16, "code 12 has an L3 offset of 14, no protocol and no L4 offset");
  check(packet.bank[1] >> 16 == 0x86dd, "code 12 keeps the EtherType");
  const RefPacket &control = fields.receive(ext[2], 0, false);
  check(control.code == 0 && control.packet_class == 5 && (control.bank[5] >> 24) == 70 && (control.bank[5] & 0xff) == 6,
        "two extension headers give class 5, protocol 6 and an L4 offset of 70");
}

// Failing bucket reads end the lookup, and the firewall punts with reason 3
void test_lookup_error(const std::string &directory) {
  std::printf("lookup errors and watchdog kills\n");
  for (const auto &item : kn::sys::sys_cases()) {
    if (item.name == "fw_lookup_error") {
      RefModel *model = run_case(item, directory);
      unsigned punted = 0;
      for (const RefPacket &packet : model->packets()) {
        if (packet.status == 4) punted += packet.outputs.size() == 1 && packet.outputs[0].reason == 3;
      }
      check(model->config().read_error_lines.size() == 2, "two failing bucket lines");
      check(model->counters()[kn::kCntLookupError] == 2 && punted == 2, "two lookups fail and are punted with reason 3");
      delete model;
    }
    if (item.name == "watchdog_fwd") {
      RefModel *model = run_case(item, directory);
      bool all = true;
      for (const RefPacket &packet : model->packets()) {
        all = all && packet.outputs.size() == 1 && packet.outputs[0].reason == 0x81 &&
              packet.outputs[0].frame == packet.frame;
      }
      check(all && model->counters()[kn::kCntThreadFaults] == 300, "every packet killed and punted unmodified with 0x81");
      delete model;
    }
  }
}

// The data-integrity rules on the model, with the test program of their cases: an insert after
// LOOKUP_ERROR acts as discard, an insert of a found flow acts as write, and meter calls past
// the fourth are answered 3 without a charge
void test_integrity_rules(const std::string &directory) {
  std::printf("integrity rules\n");
  const auto pool = load_frames(directory + "/recovery_pool.pcap");
  if (pool.size() < 2) {
    check(false, "recovery pool missing");
    return;
  }
  RefConfig config;
  config.app = kn::App::kSrtcm;
  config.entries = kn_dispatch_integrity;
  RefModel model(config);
  for (unsigned index = 0; index < kn::kMeters; index++) model.configure_meter(index, {16, 300, 300, false});
  const std::vector<uint8_t> &ack = pool[1];
  const uint32_t state[4] = {2, 0, 0, 0};
  check(model.preload(ack, state, 2), "flow preloaded");
  RefModel::Key key{};
  uint64_t hash = 0;
  model.key_of(ack, &key, &hash);
  const int entry = model.find_entry(key);
  model.fail_next_lookup(key);
  uint64_t time = 1000;

  const RefPacket &failed_lookup = model.receive(ack, kn::make_tuser(0, false, 0, time += 1000), false);
  check(failed_lookup.status == 4 && failed_lookup.outputs.size() == 1 && failed_lookup.outputs[0].reason == 3 &&
            (failed_lookup.retire.done & 7) == 2 && failed_lookup.uncertain.empty(),
        "LOOKUP_ERROR punted with reason 3 and retired with insert, decided");
  const RefPacket &found = model.receive(ack, kn::make_tuser(0, false, 0, time += 1000), false);
  check(found.status == 0 && found.entry == entry && found.bank[28] == 2, "the insert after LOOKUP_ERROR left the entry");
  const RefPacket &again = model.receive(ack, kn::make_tuser(0, false, 0, time += 1000), false);
  check(again.status == 0 && again.entry == entry && again.bank[28] == 3 && model.counters()[kn::kCntInserts] == 0,
        "an insert of a found flow acts as write and claims no slot");

  // TTL 6 asks for six calls
  std::vector<uint8_t> six = ack;
  six[22] = 6;
  six[24] = six[25] = 0;
  const uint16_t checksum = uint16_t(~sum16(&six[14], 20));
  six[24] = checksum >> 8;
  six[25] = checksum & 0xff;
  const RefPacket &calls = model.receive(six, kn::make_tuser(0, false, 0, time += 1000), false);
  check(calls.colors.size() == 6 && calls.colors[4] == 3 && calls.colors[5] == 3, "meter calls five and six refused");
  check(model.counters()[kn::kCntMeterOps] == 6, "two single calls and four charged calls counted");
  const unsigned echoed = calls.outputs.empty() ? 0 : be16(calls.outputs[0].frame, 4);
  unsigned want = calls.status;
  for (unsigned call = 0; call < 6; call++) want |= (calls.colors[call] & 3u) << (4 + 2 * call);
  check(calls.outputs.size() == 1 && ((echoed >> 8) | (echoed & 0xff) << 8) == want,
        "the six colors echoed in the destination MAC");
}

// Scoreboard on the model's own outputs, then with one fault of each kind
void test_scoreboard(const std::string &directory) {
  std::printf("scoreboard\n");
  for (int fault = 0; fault < 3; fault++) {
    RefModel *model = run_case(kn::sys::sys_cases()[4], directory);
    kn::sys::Scoreboard board;
    kn::sys::FinalState state;
    uint64_t cycle = 1000;
    bool planted = false;
    for (const RefPacket &packet : model->packets()) {
      board.expect(packet, cycle);
      for (const auto &output : packet.outputs) {
        kn::sys::SentFrame seen;
        seen.bytes = output.frame;
        seen.tuser = output.tuser;
        seen.first_cycle = seen.last_cycle = cycle + 300;
        if (fault == 1 && !planted && output.dest == 1 && packet.index > 10) {
          seen.bytes[seen.bytes.size() - 1] ^= 0x40;
          planted = true;
        }
        if (fault == 2 && !planted && output.dest == 1 && packet.index > 10) {
          planted = true;
          continue;
        }
        if (output.dest == 1) board.mac_frame(seen);
        else board.host_frame(seen);
      }
      cycle += 10;
    }
    for (unsigned n = 0; n < kn::kCounters; n++) state.counters[n] = uint32_t(model->counters()[n]);
    state.counters[kn::kCntTxFrames] = uint32_t(board.mac_frames());
    state.drained = true;
    board.finish(*model, state);
    if (fault == 0) check(board.failures() == 0 && board.checks() > 100, "clean outputs pass");
    else check(board.failures() > 0, fault == 1 ? "a changed byte fails" : "a missing frame fails");
    delete model;
  }
}

// DRAM model as an AXI4 slave, driven here as the master
struct Master {
  DramModel dram;
  AxiRequest request;
  uint64_t cycle = 0;
  std::map<unsigned, std::pair<uint64_t, LineBytes>> returned;
  std::vector<unsigned> order;
  std::map<unsigned, uint64_t> issued;
  std::map<unsigned, unsigned> resp;

  explicit Master(const DramConfig &config) : dram(config) {}

  void step() {
    dram.prepare(cycle);
    request.r_ready = true;
    request.b_ready = true;
    const auto response = dram.response();
    if (response.r_valid) {
      returned[response.r_id] = {cycle, response.r_data};
      resp[response.r_id] = response.r_resp;
      order.push_back(response.r_id);
    }
    const bool ar = request.ar_valid && response.ar_ready;
    const bool aw = request.aw_valid && response.aw_ready;
    const bool w = request.w_valid && response.w_ready;
    dram.clock(request, cycle);
    if (ar) {
      issued[request.ar_id] = cycle;
      request.ar_valid = false;
    }
    if (aw) request.aw_valid = false;
    if (w) request.w_valid = false;
    cycle++;
  }

  void read(unsigned id, uint64_t address) {
    request.ar_valid = true;
    request.ar_id = id;
    request.ar_addr = address;
    request.ar_len = 0;
    request.ar_size = 6;
    request.ar_burst = 1;
    while (request.ar_valid) step();
  }

  void write(unsigned id, uint64_t address, uint8_t fill, uint64_t strobe) {
    request.aw_valid = request.w_valid = true;
    request.aw_id = id;
    request.aw_addr = address;
    request.aw_size = 6;
    request.aw_burst = 1;
    request.w_data.fill(fill);
    request.w_strb = strobe;
    request.w_last = true;
    while (request.aw_valid || request.w_valid) step();
  }

  void drain() {
    for (unsigned i = 0; i < 2000 && !dram.idle(); i++) step();
  }
};

void test_dram() {
  std::printf("DRAM model ordering and errors\n");
  DramConfig config;
  config.read_latency = 400;
  config.write_latency = 20;
  config.jitter = 50;
  config.ar_stall = 0.3;
  config.aw_stall = 0.3;
  config.w_stall = 0.3;
  config.entry_base = 0x100000;
  config.entry_bytes = 0x100000;
  config.read_errors[0x8000] = kn::sys::kRespSlverr;
  config.read_errors[0x8040] = kn::sys::kRespDecerr;
  Master master(config);

  // 128 lines, then 128 reads outstanding at once
  for (unsigned i = 0; i < 128; i++) master.write(i % 4, 0x1000 + 64 * i, uint8_t(i), ~0ull);
  master.drain();
  for (unsigned i = 0; i < 128; i++) master.read(i, 0x1000 + 64 * i);
  master.drain();
  bool data = master.returned.size() == 128;
  bool latency = true;
  for (unsigned i = 0; i < 128 && data; i++) {
    data = master.returned[i].second[0] == uint8_t(i) && master.returned[i].second[63] == uint8_t(i);
    latency = latency && master.returned[i].first >= master.issued[i] + 400;
  }
  check(data, "128 reads return the written lines");
  check(latency, "no read returns before its latency");
  check(master.dram.max_outstanding_reads() == 128, "128 reads outstanding at once");
  check(master.dram.reordered_reads() > 10, "reads return out of order across IDs");
  check(master.dram.errors().empty(), "a legal master raises no protocol error");

  // Byte strobes on a bucket line
  master.write(5, 0x1000, 0xee, 0xff00);
  master.drain();
  const LineBytes line = master.dram.read_line(0x1000);
  check(line[0] == 0 && line[8] == 0xee && line[15] == 0xee && line[16] == 0, "strobes write bytes 8 to 15 only");

  // A read keeps the data of its acceptance, and a later write can complete before it
  master.returned.clear();
  master.read(7, 0x1040);
  master.write(9, 0x1040, 0x77, ~0ull);
  master.write(9, 0x2040, 0x55, ~0ull);
  master.drain();
  check(master.returned[7].second[0] == 1, "a read returns the line as it was when accepted");
  check(master.dram.reads_after_writes() > 0, "a write completes before an older read");

  // Error responses by address
  master.read(20, 0x8000);
  master.read(21, 0x8040);
  master.read(22, 0x8080);
  master.drain();
  check(master.resp[20] == kn::sys::kRespSlverr && master.resp[21] == kn::sys::kRespDecerr &&
            master.resp[22] == kn::sys::kRespOkay,
        "SLVERR and DECERR by address");
  check(master.dram.error_responses() == 2, "two error responses counted");

  // Protocol checks that must fire
  master.read(30, 0x3000);
  master.read(30, 0x3040);
  master.write(1, 0x100040, 0x11, 0xff);
  master.request.ar_valid = true;
  master.request.ar_id = 31;
  master.request.ar_addr = 0x3080;
  master.request.ar_len = 3;
  while (master.request.ar_valid) master.step();
  master.drain();
  const auto &errors = master.dram.errors();
  auto has = [&](const char *text) {
    for (const auto &error : errors) {
      if (error.find(text) != std::string::npos) return true;
    }
    return false;
  };
  check(has("reused while outstanding"), "a reused ARID is flagged");
  check(has("without every strobe"), "a partial entry write is flagged");
  check(has("not one 64-byte INCR beat"), "a burst is flagged");

  // Over 128 outstanding
  DramConfig small;
  small.read_latency = 500;
  Master crowded(small);
  for (unsigned i = 0; i < 129; i++) crowded.read(i, 64 * i);
  check(!crowded.dram.errors().empty(), "a 129th outstanding read is flagged");

  // Errors at a rate
  DramConfig rated;
  rated.read_error_rate = 0.25;
  rated.seed = 9;
  Master random_errors(rated);
  for (unsigned i = 0; i < 100; i++) random_errors.read(i, 64 * i);
  random_errors.drain();
  check(random_errors.dram.error_responses() > 10 && random_errors.dram.error_responses() < 45,
        "about a quarter of reads fail at rate 0.25");
}

// Stream source and sink, with backpressure and a bad tkeep
void test_streams() {
  std::printf("stream source and sink\n");
  kn::sys::StreamSource source;
  kn::sys::StreamSink sink("test");
  sink.set_backpressure(0.4, 3, 5);
  std::vector<uint8_t> bytes(130);
  for (size_t i = 0; i < bytes.size(); i++) bytes[i] = uint8_t(i * 7);
  source.push({bytes, 3, false}, 10);
  source.push({std::vector<uint8_t>(64, 1), 3, false}, 10);
  unsigned beats = 0;
  for (uint64_t cycle = 0; cycle < 200; cycle++) {
    source.prepare(cycle);
    sink.prepare(cycle);
    if (source.beat().valid && sink.ready()) beats++;
    kn::sys::SentFrame sent;
    sink.clock(source.beat(), cycle);
    source.clock(sink.ready(), cycle, &sent);
  }
  check(beats == 4, "130 and 64 bytes take three and one beats");
  check(sink.frames().size() == 2 && sink.frames()[0].bytes == bytes, "frames reassembled");
  check(!sink.frames().empty() && kn::tuser_port(sink.frames()[0].tuser) == 3 &&
            kn::tuser_timestamp(sink.frames()[0].tuser) == kn::sys::cycle_ns(10),
        "tuser carries port and first-beat time");
  check(sink.errors().empty(), "no stream protocol error");
  check(source.stall_cycles() > 0, "backpressure stalled the source");

  kn::sys::StreamSink strict("strict");
  kn::sys::Beat beat;
  beat.valid = true;
  beat.last = true;
  beat.keep = 0x5;
  strict.prepare(0);
  strict.clock(beat, 0);
  check(!strict.errors().empty(), "a gap in tkeep is flagged");
}

}  // namespace

// Recovery hooks: model injections, one-shot DRAM errors, aborted outputs
void test_recovery_hooks(const std::string &directory) {
  std::printf("recovery hooks\n");

  // Poison, a failing lookup and a kill on one srTCM flow
  const auto frames = load_frames(directory + "/srtcm_clean.pcap");
  if (frames.empty()) return;
  RefConfig config;
  config.app = kn::App::kSrtcm;
  config.seed = 0x5eed0000c0ffee11ull;
  RefModel model(config);
  RefModel dry(config);
  dry.receive(frames[0], 0, false);
  for (unsigned index : dry.meters_used()) model.configure_meter(index, {8192, 3000, 6000, false});
  RefModel::Key key{};
  uint64_t hash = 0;
  check(model.key_of(frames[0], &key, &hash), "the first frame has a flow key");
  const RefPacket first = model.receive(frames[0], 0, false);
  const RefPacket second = model.receive(frames[0], 1000ull << 16, false);
  check(first.status == 2 && second.status == 0, "a flow is inserted and then found");
  check(model.poison(key, true), "the flow is poisoned");
  const RefPacket poisoned = model.receive(frames[0], 2000ull << 16, false);
  check(poisoned.status == 5, "the next packet is dispatched POISONED");
  const RefPacket relearned = model.receive(frames[0], 3000ull << 16, false);
  check(relearned.status == 0, "srTCM relearns the flow, and the packet after it is found");
  model.fail_next_lookup(key);
  const uint64_t errors = model.counters()[kn::kCntLookupError];
  const RefPacket failing = model.receive(frames[0], 4000ull << 16, false);
  const RefPacket after = model.receive(frames[0], 5000ull << 16, false);
  check(failing.status == 4 && after.status == 0 && model.counters()[kn::kCntLookupError] == errors + 1,
        "one lookup fails and the next is found");
  model.set_fault_rule([](const RefPacket &packet) { return packet.timestamp == 6000 ? 1u : 0u; });
  const RefPacket killed = model.receive(frames[0], 6000ull << 16, false);
  const RefPacket next = model.receive(frames[0], 7000ull << 16, false);
  check(killed.outcome == kn::Outcome::kHardwarePunt && killed.outputs.size() == 1 &&
            killed.outputs[0].reason == 0x81 && next.version == after.version + 1,
        "a killed packet is punted with 0x81 and leaves the state as it was");
  check(model.check_invariants().empty(), "invariants hold across the injections");

  // One-shot DRAM errors
  DramConfig dram;
  dram.read_latency = 10;
  dram.write_latency = 10;
  dram.read_errors_next[0x2000].push_back(kn::sys::kRespDecerr);
  dram.write_errors_next[0x3000].push_back(kn::sys::kRespSlverr);
  Master master(dram);
  master.read(1, 0x2000);
  master.drain();
  master.read(2, 0x2000);
  master.write(0, 0x3000, 0x5a, ~0ull);
  master.drain();
  master.write(0, 0x3000, 0x6b, ~0ull);
  master.drain();
  check(master.resp[1] == kn::sys::kRespDecerr && master.resp[2] == kn::sys::kRespOkay,
        "the first read of a line fails and the second does not");
  const auto &events = master.dram.error_events();
  check(events.size() == 2 && !events[0].write && events[1].write && events[1].address == 0x3000,
        "both error responses are recorded");
  check(master.dram.read_line(0x3000)[0] == 0x6b, "a failed write leaves the line, the next write lands");

  // The error bit of an aborted frame may rise on its last beat, and nothing else may change
  for (uint64_t change : {kn::sys::kUserError, uint64_t{0x100}}) {
    kn::sys::StreamSink sink("abort");
    kn::sys::Beat beat;
    beat.valid = true;
    beat.keep = ~uint64_t{0};
    beat.user = 0x30000;
    sink.prepare(0);
    sink.clock(beat, 0);
    beat.last = true;
    beat.keep = 0xff;
    beat.user |= change;
    sink.prepare(1);
    sink.clock(beat, 1);
    const bool flagged = !sink.frames().empty() && kn::tuser_error(sink.frames()[0].tuser);
    if (change == kn::sys::kUserError) check(sink.errors().empty() && flagged, "an error bit on the last beat is kept");
    else check(!sink.errors().empty(), "another tuser change on the last beat is flagged");
  }

  // An aborted output is matched on the error bit alone
  for (bool flagged : {true, false}) {
    kn::sys::Scoreboard board;
    board.expect(second, 100);
    board.expect_aborted(second.index);
    kn::sys::SentFrame frame;
    frame.bytes = std::vector<uint8_t>(60, 0xee);
    frame.tuser = second.outputs.empty() ? 0 : second.outputs[0].tuser | (flagged ? kn::sys::kUserError : 0);
    board.mac_frame(frame);
    check(second.outputs.size() == 1 && (board.failures() == 0) == flagged,
          flagged ? "an aborted output with the error bit passes" : "an aborted output without it fails");
  }
}

int main(int argc, char **argv) {
  std::string directory = argc > 1 ? argv[1] : "build/sys/cases";
  std::printf("system harness self-test, cases in %s\n", directory.c_str());
  test_streams();
  test_dram();
  test_meter();
  test_forwarding(directory);
  test_firewall_nat(directory);
  test_table_full(directory);
  test_lookup_error(directory);
  test_integrity_rules(directory);
  test_scoreboard(directory);
  test_flow_table(directory);
  test_invariants(directory);
  test_recovery_hooks(directory);
  test_receive_limits(directory);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
