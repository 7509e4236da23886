// Auto-insert and ready-list cases of the system test
#include <algorithm>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <random>
#include <sstream>

#include "kn_regs.h"
#include "kn_sys_perf.h"
#include "kn_sys_recovery.h"

namespace kn {
namespace systb {
namespace recovery {
namespace {

const char *const kStatusNames[8] = {"HIT",          "NEW",      "NOT_FOUND", "TABLE_FULL",
                                     "LOOKUP_ERROR", "POISONED", "ALIAS",     "NO_FLOW"};

// Stage events of the probe that the ready list makes
constexpr unsigned kEventReady = 3;
constexpr unsigned kEventDispatch = 4;

// One frame of a step file, with the status the specification gives it under each setting
struct Step {
  std::string name;
  std::string on;
  std::string off;
};

bool read_steps(const std::string &path, std::vector<Step> *steps) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    Step step;
    if (fields >> step.name >> step.on >> step.off) steps->push_back(step);
  }
  return true;
}

// Status as a step file names it, "-" for a packet that never reached a lookup
std::string status_name(const kn::RefPacket &packet) {
  if (packet.outcome == kn::Outcome::kRxDrop || packet.outcome == kn::Outcome::kMalformedDrop) return "-";
  if (packet.outcome == kn::Outcome::kHardwarePunt && packet.code != 0) return "-";
  return packet.status < 8 ? kStatusNames[packet.status] : "?";
}

// Compare the model's status of every frame with the specification's. A difference is a
// disagreement between the model and the specification, which fails the case whatever the
// block did.
using Report = std::function<void(const std::string &)>;

void check_steps(const kn::RefModel &model, const std::vector<Step> &steps, bool on, const Report &fail,
                 const Report &note) {
  const auto &packets = model.packets();
  unsigned agreed = 0;
  for (size_t i = 0; i < steps.size(); i++) {
    if (i >= packets.size()) {
      fail("the model holds no packet for frame " + std::to_string(i) + " (" + steps[i].name + ")");
      continue;
    }
    const std::string want = on ? steps[i].on : steps[i].off;
    const std::string seen = status_name(packets[i]);
    if (seen == want) {
      agreed++;
      continue;
    }
    fail("frame " + std::to_string(i) + " (" + steps[i].name + "): the model gives " + seen +
         ", the specification gives " + want);
  }
  note(std::to_string(agreed) + " of " + std::to_string(steps.size()) +
       " model statuses agree with the specification, auto-insert " + (on ? "on" : "off"));

  // List the malformed codes, so that you can see each probe met the check it was made for
  std::string codes;
  for (size_t i = 0; i < steps.size() && i < packets.size(); i++) {
    if (packets[i].code) codes += " " + steps[i].name + " " + std::to_string(packets[i].code) + ",";
  }
  if (!codes.empty()) {
    codes.pop_back();
    note("malformed codes:" + codes);
  }
}

void check_steps(Harness &h, const std::vector<Step> &steps, bool on) {
  check_steps(h.model(), steps, on, [&h](const std::string &text) { h.fail(text); },
              [&h](const std::string &text) { h.note(text); });
}

bool load_steps(const Options &options, const std::string &base, Frames *frames, std::vector<Step> *steps,
                std::string *summary) {
  std::string error;
  *frames = read_frames(options.cases + "/" + base + ".pcap", &error);
  if (!read_steps(options.cases + "/" + base + ".steps", steps) || frames->empty() ||
      frames->size() != steps->size()) {
    *summary = base + ": " + std::to_string(frames->size()) + " frames and " + std::to_string(steps->size()) +
               " steps " + error;
    std::printf("  FAIL %s\n", summary->c_str());
    return false;
  }
  return true;
}

// Every probe and witness of a pcap under one setting of CTRL.AUTO_INSERT and one set of
// malformed actions
bool autoinsert(Harness &h, const Options &options, std::string *summary, const std::string &name,
                const std::string &base, bool on, uint64_t actions) {
  Frames frames;
  std::vector<Step> steps;
  if (!load_steps(options, base, &frames, &steps, summary)) return false;
  SysCase item = h.base(name);
  item.pcap = base + ".pcap";
  item.auto_insert = on;
  item.malformed_actions = actions;
  item.load = 0.2;
  h.begin(item, frames);
  h.note(std::string("auto-insert ") + (on ? "on" : "off") + ", " + std::to_string(frames.size()) + " frames");
  h.run().after_traffic = [&h, steps, on](CaseRun &) {
    check_steps(h, steps, on);

    // Wait for the inserts at retire of the last witnesses, which are decided after their outputs
    h.bench().wait(2000);
    const uint32_t inserts = h.read(KN_COUNTER_REG(kn::kCntInserts));
    h.note("INSERTS " + std::to_string(inserts) + ", the model counts " +
           std::to_string(h.model().counters()[kn::kCntInserts]));
  };
  return h.finish(summary);
}

// Auto-insert switched off and on again between rounds, each round drained first
bool autoinsert_toggle(Harness &h, const Options &options, std::string *summary) {
  Frames frames;
  std::vector<Step> steps;
  if (!load_steps(options, "dispatch_toggle", &frames, &steps, summary)) return false;
  const size_t round = frames.size() / 3;
  SysCase item = h.base("dispatch_autoinsert_toggle");
  item.pcap = "dispatch_toggle.pcap";
  item.load = 0.2;
  h.begin(item, Frames(frames.begin(), frames.begin() + round));
  h.run().after_traffic = [&h, frames, steps, round](CaseRun &) {
    const uint32_t rx = KN_BIT(KN_CTRL_RX_ENABLE);
    const uint32_t both = rx | KN_BIT(KN_CTRL_AUTO_INSERT);

    // Clear AUTO_INSERT, then set it again
    h.write(KN_REG_CTRL, rx);
    h.model().set_auto_insert(false);
    if (h.read(KN_REG_CTRL) != rx) h.fail("CTRL does not read back RX_ENABLE alone");
    h.note("auto-insert off");
    h.send(Frames(frames.begin() + round, frames.begin() + 2 * round), 0.2);
    h.write(KN_REG_CTRL, both);
    h.model().set_auto_insert(true);
    if (h.read(KN_REG_CTRL) != both) h.fail("CTRL does not read back RX_ENABLE and AUTO_INSERT");
    h.note("auto-insert on");
    h.send(Frames(frames.begin() + 2 * round, frames.end()), 0.2);
    check_steps(h, steps, true);
  };
  return h.finish(summary);
}

// The firewall application on probes between inside hosts, with the block's own bring-up
bool autoinsert_firewall(const Options &options, int argc, char **argv, std::string *summary,
                         const std::string &name, bool on) {
  Frames frames;
  std::vector<Step> steps;
  if (!load_steps(options, "dispatch_firewall", &frames, &steps, summary)) return false;
  SysCase item;
  item.name = name;
  item.pcap = "dispatch_firewall.pcap";
  item.app = kn::App::kFirewall;
  item.auto_insert = on;
  item.load = 0.2;
  auto context = make_context(argc, argv);
  Bench bench(context.get());
  CaseRun run(bench, options, item, frames, true);
  run.after_traffic = [&steps, on](CaseRun &self) {
    auto note = [&self](const std::string &text) {
      std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(self.bench().cycle()), text.c_str());
    };
    check_steps(self.model(), steps, on, [&self](const std::string &text) { self.fail(text); }, note);
    note("the model counts " + std::to_string(self.model().counters()[kn::kCntInserts]) + " inserts and " +
         std::to_string(self.model().counters()[kn::kCntDeletes]) + " deletes");
  };
  return run.run(summary);
}

// Ready list as pushes and pops of the probe: it must be served in order, and the case
// records how long it grew and how often it emptied after growing long
struct ReadyWatch {
  std::deque<unsigned> list;
  size_t peak = 0;
  size_t round_peak = 0;
  unsigned emptied_after_long = 0;
  bool long_now = false;
  uint64_t pushes = 0;
  uint64_t pops = 0;
  unsigned out_of_order = 0;
  std::vector<std::string> errors;
};

constexpr size_t kLongList = 64;

void watch_ready_list(const std::shared_ptr<ReadyWatch> &watch) {
  PerfProbe::get().watch = [watch](unsigned kind, unsigned, unsigned ctx) {
    ReadyWatch &seen = *watch;
    if (kind == kEventReady) {
      seen.list.push_back(ctx & 255);
      seen.pushes++;
      seen.peak = std::max(seen.peak, seen.list.size());
      seen.round_peak = std::max(seen.round_peak, seen.list.size());
      if (seen.list.size() >= kLongList && !seen.long_now) {
        seen.long_now = true;
        kn_cover("ready_list_long");
      }
    } else if (kind == kEventDispatch) {
      seen.pops++;
      if (seen.list.empty() || seen.list.front() != (ctx & 255)) {
        if (seen.errors.size() < 10) {
          seen.errors.push_back("context " + std::to_string(ctx & 255) + " left the ready list ahead of " +
                                (seen.list.empty() ? std::string("an empty list") : "context " + std::to_string(seen.list.front())));
        }
        seen.out_of_order++;
        auto found = std::find(seen.list.begin(), seen.list.end(), ctx & 255);
        if (found != seen.list.end()) seen.list.erase(found);
      } else {
        seen.list.pop_front();
      }
      if (seen.list.empty() && seen.long_now) {
        seen.long_now = false;
        seen.emptied_after_long++;
        kn_cover("ready_list_emptied_after_long");
      }
    }
  };
}

// Traffic of one stress round: an ACK of every flow in a fixed random order, runs of six ACKs
// of the hot flows back to back so that their followers wait behind the lock owner, runs of a
// SYN and three ACKs of new flows so that followers wait behind an auto-insert, and a frame
// without a flow key after every third frame
Frames stress_round(const Pool &pool, const std::vector<unsigned> &flows, const std::vector<unsigned> &fresh,
                    const Frames &no_flow, unsigned hot, uint32_t seed) {
  std::mt19937 random(seed);
  std::vector<unsigned> order(flows.begin() + hot, flows.end());
  std::shuffle(order.begin(), order.end(), random);
  Frames frames;
  size_t next_hot = 0;
  size_t next_fresh = 0;
  size_t next_plain = 0;
  size_t next_no_flow = seed % no_flow.size();
  while (next_plain < order.size() || next_hot < hot || next_fresh < fresh.size()) {
    const unsigned pick = random() % 8;
    if (next_hot < hot && (pick == 0 || next_plain >= order.size())) {
      for (unsigned k = 0; k < 6; k++) frames.push_back(pool.frame(flows[next_hot], kAck));
      next_hot++;
    } else if (next_fresh < fresh.size() && (pick == 1 || next_plain >= order.size())) {
      frames.push_back(pool.frame(fresh[next_fresh], kSyn));
      for (unsigned k = 0; k < 3; k++) frames.push_back(pool.frame(fresh[next_fresh], kAck));
      next_fresh++;
    } else {
      frames.push_back(pool.frame(order[next_plain++], kAck));
    }
    if (frames.size() % 3 == 0) frames.push_back(no_flow[next_no_flow++ % no_flow.size()]);
  }
  return frames;
}

// Offer frames at a load without waiting for their outputs
void offer(Harness &h, const Frames &frames, double load) {
  h.configure_meters(frames);
  const auto starts = kn::sys::pace(frames, load, h.bench().cycle() + 16);
  for (size_t i = 0; i < frames.size(); i++) h.bench().mac_source().push({frames[i], 0, false}, starts[i]);
}

// Engines 0 and 1 alone in service
constexpr uint32_t kTwoEngines = 0xFFFCu;
constexpr unsigned kParityEngine = 0;
constexpr unsigned kFlows = 192;
constexpr unsigned kHotFlows = 8;
constexpr unsigned kFreshFlows = 8;
constexpr double kStressLoad = 0.5;
constexpr uint64_t kFillLimit = 40000;

struct StressShape {
  bool reissue = false;
  bool reset = false;
  bool batched = false;
};

// Hold the ready list full behind two engines, then release every engine and let it drain
void fill_and_drain(Harness &h, ReadyWatch &seen, const Frames &frames, KnRamBackdoor *imem, uint32_t word,
                    bool *injected) {
  h.write(KN_REG_QUARANTINE, kTwoEngines);
  seen.round_peak = 0;
  offer(h, frames, kStressLoad);
  h.note("engines 0 and 1 alone in service, " + std::to_string(frames.size()) + " frames offered");
  const uint64_t limit = h.bench().cycle() + kFillLimit;
  while (h.bench().cycle() < limit) {
    h.bench().tick();
    h.collect();

    // Flip a bit of an engine's imem while the list is long, so its packets are reissued
    // into the list
    if (imem && !*injected && seen.list.size() >= kLongList / 2) {
      imem->flip(word, 0);
      *injected = true;
      h.note("imem word " + std::to_string(word) + " of engine 0 flipped with " + std::to_string(seen.list.size()) +
             " contexts on the ready list");
    }
    if (seen.list.size() >= 2 * kLongList || (h.bench().mac_source().idle() && seen.list.size() >= kLongList)) break;
    if (h.bench().mac_source().idle() && h.run().board().outstanding() == 0) break;
  }
  h.note("ready list at " + std::to_string(seen.list.size()) + " contexts, " + std::to_string(seen.round_peak) +
         " at most in this round; every engine released");
  h.write(KN_REG_QUARANTINE, *injected ? KN_BIT(kParityEngine) : 0u);
  h.settle();
}

// Parity accounting after the injected error: the failed engine, its log entries and
// interrupt, the meter calls answered from the journal, and the engine reloaded
void recover_engine(Harness &h) {
  const uint32_t failed = h.read(KN_REG_ENG_FAILED);
  if (failed != KN_BIT(kParityEngine)) h.fail("ENG_FAILED is " + std::to_string(failed) + ", expected engine 0 alone");
  unsigned events = 0;
  for (const LogEntry &entry : h.pop_log()) {
    if (entry.code() == KN_EV_PARITY && entry.engine() == kParityEngine) {
      events++;
      continue;
    }
    h.fail("unexpected log entry code " + std::to_string(entry.code()) + " engine " + std::to_string(entry.engine()));
  }
  const uint32_t parity = h.read(KN_COUNTER_REG(kn::kCntParity));
  if (events == 0 || parity != events) {
    h.fail("PARITY is " + std::to_string(parity) + " with " + std::to_string(events) + " parity events logged");
  }
  h.run().board().expect_counter(kn::kCntParity, parity);
  for (uint32_t i = 0; i < parity; i++) h.model().count_event(kn::kCntParity);
  const uint32_t cause = h.read(KN_REG_IRQ_CAUSE);
  if (!(cause & KN_BIT(KN_IRQ_PARITY))) h.fail("IRQ_CAUSE parity bit not set");
  if (!h.irq_seen()) h.fail("irq never rose with parity enabled");
  h.write(KN_REG_IRQ_CAUSE, cause);

  // An engine holds four packets with at most kMeterCalls journaled calls each
  const uint32_t seen = h.read(KN_COUNTER_REG(kn::kCntMeterOps));
  const uint64_t charged = h.model().counters()[kn::kCntMeterOps];
  if (seen < charged || seen - charged > 4 * kMeterCalls) {
    h.fail("METER_OPS is " + std::to_string(seen) + " for " + std::to_string(charged) + " calls");
  } else {
    h.note(std::to_string(seen - charged) + " meter calls answered from the journal");
    for (uint64_t i = charged; i < seen; i++) h.model().count_event(kn::kCntMeterOps);
  }

  // Reload the engine and put it back in service
  for (uint32_t i = 0; i < h.image().imem.size(); i++) h.write(KN_IMEM_ADDR(kParityEngine, 4 * i), h.image().imem[i]);
  h.write(KN_REG_ENG_FAILED, KN_BIT(kParityEngine));
  h.write(KN_REG_QUARANTINE, 0);
  h.note("engine 0 reloaded and back in service");
}

// Bring the block up, fill the ready list behind two engines and reset the block while it
// is long. DRAM holds the inserts of this traffic, but the bring-up of the checked run clears
// the bucket table. Then check the register port in the first cycles after reset.
bool reset_in_fill(Harness &h, ReadyWatch &seen, const Frames &frames) {
  Bench &bench = h.bench();
  kn::sys::BringUpConfig config;
  config.image = h.image();
  config.table = h.model().config();
  config.table_init = true;
  std::string error;
  auto progress = [&h](const std::string &text) { h.note(text); };
  if (!kn::sys::bring_up(bench, config, progress, &error)) {
    h.fail("bring-up before the reset: " + error);
    return false;
  }
  h.write(KN_REG_QUARANTINE, kTwoEngines);
  const auto starts = kn::sys::pace(frames, kStressLoad, bench.cycle() + 16);
  for (size_t i = 0; i < frames.size(); i++) bench.mac_source().push({frames[i], 0, false}, starts[i]);
  const uint64_t limit = bench.cycle() + kFillLimit;
  while (bench.cycle() < limit && seen.list.size() < kLongList) bench.tick();
  if (seen.list.size() < kLongList) {
    h.fail("the ready list reached " + std::to_string(seen.peak) + " contexts before the reset, below " +
           std::to_string(kLongList));
    return false;
  }
  h.note("reset with " + std::to_string(bench.mac_source().frames_sent()) + " frames sent and " +
         std::to_string(seen.list.size()) + " contexts on the ready list");
  bench.assert_reset();
  bench.wait(kResetCycles);
  bench.release_reset();
  seen.list.clear();
  seen.long_now = false;
  check_after_reset(bench, [&h](const std::string &text) { h.fail(text); });
  return true;
}

bool ready_list(Harness &h, const Options &options, std::string *summary, const std::string &name,
                const StressShape &shape) {
  std::string error;
  const Frames no_flow = read_frames(options.cases + "/dispatch_noflow.pcap", &error);
  if (no_flow.empty()) {
    *summary = "dispatch_noflow.pcap: " + error;
    std::printf("  FAIL %s\n", summary->c_str());
    return false;
  }
  const Pool &pool = h.pool();
  std::vector<unsigned> flows;
  for (unsigned flow = 0; flow < kFlows; flow++) flows.push_back(flow);
  Frames syns;
  Frames acks;
  for (unsigned flow : flows) {
    syns.push_back(pool.frame(flow, kSyn));
    acks.push_back(pool.frame(flow, kAck));
  }

  SysCase item = h.base(name);
  item.mac_stall = 0.3;
  item.mac_burst = 50;
  item.load = 0.2;
  h.begin(item, no_flow);
  auto watch = std::make_shared<ReadyWatch>();
  watch_ready_list(watch);

  // Batched DRAM answers: every read accepted before a multiple of the period is answered then
  constexpr uint64_t kPeriod = 512;
  if (shape.batched) {
    kn::sys::DramConfig &dram = h.bench().dram().config();
    h.on_tick = [&h, &dram]() { dram.read_latency = unsigned(kPeriod - h.bench().cycle() % kPeriod); };
    h.note("DRAM answers reads in batches every " + std::to_string(kPeriod) + " cycles");
  }
  if (shape.reset && !reset_in_fill(h, *watch, stress_round(pool, flows, {}, no_flow, kHotFlows, 11))) {
    return h.finish(summary);
  }

  std::unique_ptr<KnRamBackdoor> imem;
  uint32_t word = 0;
  if (shape.reissue) {
    imem = h.ram("g_engine[" + std::to_string(kParityEngine) + "].u_eng.u_imem");
    word = h.meter_word() + 1;
    if (word == 1) h.fail("no meter instruction in the recovery firmware");
  }

  h.run().after_traffic = [&h, &pool, watch, shape, flows, syns, acks, no_flow, word, imem = imem.get()](CaseRun &) {
    ReadyWatch &seen = *watch;

    // Open every flow, or write them into DRAM so that their first lookups miss
    if (shape.batched) {
      h.preload(acks);
      h.note(std::to_string(acks.size()) + " flows preloaded into DRAM");
    } else {
      h.send(syns, 0.1);
    }

    // Two rounds, each filling the list and draining it
    bool injected = false;
    for (uint32_t round = 0; round < 2; round++) {
      std::vector<unsigned> fresh;
      for (unsigned k = 0; k < kFreshFlows; k++) fresh.push_back(kFlows + kFreshFlows * round + k);
      const Frames frames = stress_round(pool, flows, fresh, no_flow, kHotFlows, 1000 + round);
      fill_and_drain(h, seen, frames, round == 0 ? imem : nullptr, word, &injected);
      if (seen.round_peak < kLongList) {
        h.fail("round " + std::to_string(round) + ": the ready list grew to " + std::to_string(seen.round_peak) +
               " contexts, below " + std::to_string(kLongList));
      }
      if (!seen.list.empty()) h.fail(std::to_string(seen.list.size()) + " contexts left on the ready list after the drain");
      if (round == 0 && shape.reissue) {
        if (!injected) h.fail("parity error not injected");
        else recover_engine(h);
      }
    }

    h.note(std::to_string(seen.pushes) + " pushes and " + std::to_string(seen.pops) + " pops of the ready list, at most " +
           std::to_string(seen.peak) + " contexts, emptied " + std::to_string(seen.emptied_after_long) +
           " times after growing long");
    for (const std::string &text : seen.errors) h.fail(text);
    if (seen.out_of_order) h.fail(std::to_string(seen.out_of_order) + " contexts left the ready list out of order");
    if (seen.emptied_after_long < 2) h.fail("the ready list emptied after growing long only " + std::to_string(seen.emptied_after_long) + " times");
  };
  const bool passed = h.finish(summary);
  PerfProbe::get().watch = nullptr;
  return passed;
}

ExtraRun dispatch_case(const std::string &name, const std::function<bool(Harness &, const Options &, std::string *)> &body) {
  return {name, false, [body](const Options &options, int argc, char **argv, std::string *summary) {
            Harness h(options, argc, argv);
            if (!h.load_pool(summary)) return false;
            return body(h, options, summary);
          }};
}

ExtraRun autoinsert_case(const std::string &name, const std::string &base, bool on, uint64_t actions) {
  return dispatch_case(name, [=](Harness &h, const Options &options, std::string *summary) {
    return autoinsert(h, options, summary, name, base, on, actions);
  });
}

ExtraRun ready_case(const std::string &name, const StressShape &shape) {
  return dispatch_case(name, [=](Harness &h, const Options &options, std::string *summary) {
    return ready_list(h, options, summary, name, shape);
  });
}

// Bad L4 checksum without a flow, truncated TCP punted and a bad data offset dropped
const uint64_t kMalformedActions = kn::sys::malformed_action(19, 1) | kn::sys::malformed_action(14, 3) |
                                   kn::sys::malformed_action(15, 2);

const ExtraRunAdder adder({
    autoinsert_case("dispatch_autoinsert", "dispatch_autoinsert", true, 0),
    autoinsert_case("dispatch_autoinsert_off", "dispatch_autoinsert", false, 0),
    autoinsert_case("dispatch_autoinsert_malformed", "dispatch_malformed", true, 0),
    autoinsert_case("dispatch_autoinsert_malformed_off", "dispatch_malformed", false, 0),
    autoinsert_case("dispatch_autoinsert_malformed_actions", "dispatch_malformed_actions", true, kMalformedActions),
    dispatch_case("dispatch_autoinsert_toggle", autoinsert_toggle),
    {"dispatch_autoinsert_firewall", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       return autoinsert_firewall(options, argc, argv, summary, "dispatch_autoinsert_firewall", true);
     }},
    {"dispatch_autoinsert_firewall_off", false,
     [](const Options &options, int argc, char **argv, std::string *summary) {
       return autoinsert_firewall(options, argc, argv, summary, "dispatch_autoinsert_firewall_off", false);
     }},
    ready_case("dispatch_ready_list", StressShape{}),
    ready_case("dispatch_ready_list_reissue", StressShape{true, false, false}),
    ready_case("dispatch_ready_list_reset", StressShape{false, true, false}),
    ready_case("dispatch_ready_list_batched", StressShape{false, false, true}),
});

// Cover points of the cases above
const struct CoverPoints {
  CoverPoints() {
    KN_COVER_DECLARE("kn_sys_bench", {
        {"dispatch_autoinsert", "output_status_new", "output_status_not_found", "output_status_hit"},
        {"dispatch_autoinsert_off", "output_status_not_found", "output_status_hit"},
        {"dispatch_autoinsert_malformed", "model_firmware_drop_new", "model_firmware_drop_not_found"},
        {"dispatch_autoinsert_malformed_off", "model_firmware_drop_not_found", "output_status_not_found"},
        {"dispatch_autoinsert_malformed_actions", "punt_malformed", "model_malformed_drop", "output_status_not_found"},
        {"dispatch_autoinsert_toggle", "output_status_new", "output_status_not_found", "output_status_hit"},
        {"dispatch_autoinsert_firewall", "output_status_new", "model_firmware_drop_new", "counter_DELETES"},
        {"dispatch_autoinsert_firewall_off", "output_status_not_found", "model_firmware_drop_not_found"},
        {"dispatch_ready_list", "ready_list_long", "ready_list_emptied_after_long", "output_status_no_flow", "mac_stall"},
        {"dispatch_ready_list_reissue", "ready_list_long", "ready_list_emptied_after_long", "log_parity"},
        {"dispatch_ready_list_reset", "reset_in_traffic", "ready_list_long", "ready_list_emptied_after_long"},
        {"dispatch_ready_list_batched", "ready_list_long", "ready_list_emptied_after_long", "output_status_hit"},
    });
  }
} cover_points;

}  // namespace
}  // namespace recovery
}  // namespace systb
}  // namespace kn
