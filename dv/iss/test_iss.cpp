// Instruction-set simulator and firmware checks
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "kn_image.h"
#include "kn_iss.h"
#include "kn_native.h"
#include "kn_random_program.h"
#include "kn_traffic.h"

namespace {

struct Tally {
  int passed = 0;
  int failed = 0;

  void record(bool ok, const std::string &name, const std::string &detail) {
    if (ok) {
      ++passed;
      std::printf("  pass  %s%s%s\n", name.c_str(), detail.empty() ? "" : "  ", detail.c_str());
    } else {
      ++failed;
      std::printf("  FAIL  %s  %s\n", name.c_str(), detail.c_str());
    }
    std::fflush(stdout);
  }
};

// Byte j of the bank holds j
void standard_bank(uint32_t bank[kn::kBankWords]) {
  for (uint32_t i = 0; i < kn::kBankWords; ++i) {
    uint32_t j = 4 * i;
    bank[i] = j | ((j + 1) << 8) | ((j + 2) << 16) | ((j + 3) << 24);
  }
}

uint32_t case_meter(const kn::MeterRequest &request) {
  return (request.index + request.bytes + request.color + (request.timestamp & 0xff)) % 3;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

bool check_expectation(const kn::Expectation &e, const kn::Retire &r, std::string *why) {
  if (r.fault != e.fault) {
    *why = std::string("fault ") + kn::fault_name(r.fault) + ", expected " + kn::fault_name(e.fault);
    return false;
  }
  if (r.results != e.results) {
    *why = "results " + std::to_string(r.results) + ", expected " + std::to_string(e.results);
    return false;
  }
  for (uint32_t i = 0; i < e.results; ++i) {
    if (r.result[i] != e.result[i]) {
      *why = "result" + std::to_string(i) + " " + hex(r.result[i]) + ", expected " + hex(e.result[i]);
      return false;
    }
  }
  if (e.fault == kn::kFaultNone && r.done != e.done) {
    *why = "done " + hex(r.done) + ", expected " + hex(e.done);
    return false;
  }
  if (e.instructions != 0 && r.instructions != e.instructions) {
    *why = "instructions " + std::to_string(r.instructions) + ", expected " +
           std::to_string(e.instructions);
    return false;
  }
  for (const auto &pair : e.bank) {
    if (r.bank[pair.first] != pair.second) {
      *why = "bank word " + std::to_string(pair.first) + " " + hex(r.bank[pair.first]) +
             ", expected " + hex(pair.second);
      return false;
    }
  }
  return true;
}

// Run every directed case twice on one thread, so the second run starts from dirty registers
void run_cases(const std::string &directory, Tally *tally) {
  std::printf("Directed cases in %s\n", directory.c_str());
  std::vector<std::string> stems = kn::list_stems(directory, ".imem.bin");
  tally->record(!stems.empty(), "cases found", std::to_string(stems.size()) + " images");

  for (const std::string &stem : stems) {
    kn::Image image;
    std::string error;
    if (!kn::load_image(stem, &image, &error) || !image.has_expectation) {
      tally->record(false, stem, error.empty() ? "no expectation" : error);
      continue;
    }
    kn::Engine engine;
    engine.imem().load(image.imem);
    engine.set_meter_handler(case_meter);
    kn::Thread &thread = engine.thread(1);
    thread.load_dmem(image.dmem);

    bool ok = true;
    std::string why;
    for (int run = 0; run < 2 && ok; ++run) {
      uint32_t bank[kn::kBankWords];
      standard_bank(bank);
      thread.dispatch(bank, 0);
      thread.run(nullptr);
      ok = thread.state() == kn::ThreadState::kRetiring &&
           check_expectation(image.expect, thread.retire(), &why);
      if (!ok && why.empty()) why = "thread did not finish";
      if (!ok) why = "run " + std::to_string(run + 1) + ": " + why;
      thread.release();
    }
    tally->record(ok, image.name, why);
  }

  // A lower watchdog limit on the watchdog case
  kn::Image image;
  std::string error;
  if (kn::load_image(directory + "/fault_watchdog", &image, &error)) {
    kn::Engine engine;
    engine.imem().load(image.imem);
    engine.set_watchdog(10);
    uint32_t bank[kn::kBankWords];
    standard_bank(bank);
    engine.thread(0).dispatch(bank, 0);
    engine.thread(0).run(nullptr);
    kn::Retire r = engine.thread(0).retire();
    tally->record(r.fault == kn::kFaultWatchdog && r.instructions == 10 && r.bank[16] == 3,
                  "watchdog limit 10", "bank16=" + hex(r.bank[16]));
  } else {
    tally->record(false, "watchdog limit 10", error);
  }
}

// Random streams: legal ones end in done, planted faults are the ones reported
void run_random(Tally *tally) {
  std::printf("Random instruction streams\n");
  static const uint32_t faults[] = {kn::kFaultNone,   kn::kFaultIllegal, kn::kFaultMisaligned,
                                    kn::kFaultAccess, kn::kFaultEcall,   kn::kFaultEbreak,
                                    kn::kFaultEmit,   kn::kFaultWatchdog};
  for (uint32_t fault : faults) {
    int good = 0;
    int runs = fault == kn::kFaultNone ? 200 : 40;
    std::string first_bad;
    for (int seed = 1; seed <= runs; ++seed) {
      kn::RandomProgram program = kn::random_program(seed * 1000 + fault, 300, fault);
      kn::Engine engine;
      engine.imem().load(program.imem);
      engine.set_meter_handler(kn::app_meter_color);
      engine.set_watchdog(fault == kn::kFaultWatchdog ? 400 : 65535);
      kn::Thread &thread = engine.thread(seed % 4);
      thread.load_dmem(program.dmem);
      uint32_t bank[kn::kBankWords];
      standard_bank(bank);
      thread.dispatch(bank, 0);
      thread.run(nullptr, 100000);
      bool ok = thread.state() == kn::ThreadState::kRetiring && thread.fault() == fault;
      if (ok) ++good;
      else if (first_bad.empty())
        first_bad = "seed " + std::to_string(seed) + " fault " + kn::fault_name(thread.fault());
    }
    tally->record(good == runs, std::string("random ") + kn::fault_name(fault),
                  std::to_string(good) + "/" + std::to_string(runs) + " " + first_bad);
  }
}

bool same_retire(const kn::Retire &a, const kn::Retire &b, std::string *why) {
  if (a.fault != b.fault) *why = "fault";
  else if (a.results != b.results) *why = "result count";
  else if (a.results > 0 && a.result[0] != b.result[0]) *why = "result0";
  else if (a.results > 1 && a.result[1] != b.result[1]) *why = "result1";
  else if (a.done != b.done) *why = "done";
  else if (std::memcmp(a.bank, b.bank, sizeof a.bank) != 0) *why = "bank";
  else return true;
  return false;
}

// Native C against the RV32IM build on the same banks
void run_app(kn::App app, const kn_entry_fn *table, const std::string &fw_dir, Tally *tally) {
  const char *name = kn::app_name(app);
  std::printf("Application %s\n", name);
  kn::Image image;
  std::string error;
  if (!kn::load_image(fw_dir + "/" + name, &image, &error) || image.dispatch.size() != 16) {
    tally->record(false, std::string(name) + " image", error);
    return;
  }

  kn::Engine engine;
  engine.imem().load(image.imem);
  std::vector<kn::MeterRequest> iss_requests;
  engine.set_meter_handler([&](const kn::MeterRequest &request) {
    iss_requests.push_back(request);
    return kn::app_meter_color(request);
  });
  kn::Thread::MeterHandler native_meter = kn::app_meter_color;
  for (uint32_t t = 0; t < 4; ++t) engine.thread(t).load_dmem(image.dmem);

  kn::FlowTable flows;
  flows.auto_insert = app == kn::App::kFirewall;
  std::vector<kn::Packet> packets = kn::app_traffic(app, 11, 4000);
  uint64_t instructions = 0;
  uint32_t mismatches = 0;
  uint32_t faults = 0;
  uint32_t outcome[4] = {};
  std::string first;

  for (size_t i = 0; i < packets.size(); ++i) {
    uint32_t bank[kn::kBankWords];
    flows.dispatch(packets[i], bank);
    uint32_t packet_class = (bank[0] >> 4) & 0xf;

    kn::Thread &thread = engine.thread(i % 4);
    iss_requests.clear();
    thread.dispatch(bank, image.dispatch[packet_class]);
    thread.run(nullptr);
    kn::Retire iss = thread.retire();
    thread.release();

    std::vector<kn::MeterRequest> native_requests;
    kn::Retire native = kn::run_native(table, bank, native_meter, &native_requests);

    // Compare outcome and meter calls
    std::string why;
    bool ok = same_retire(iss, native, &why);
    if (ok && native_requests.size() != iss_requests.size()) {
      ok = false;
      why = "meter calls";
    }
    for (size_t m = 0; ok && m < iss_requests.size(); ++m) {
      const kn::MeterRequest &a = iss_requests[m];
      const kn::MeterRequest &b = native_requests[m];
      if (a.index != b.index || a.bytes != b.bytes || a.color != b.color ||
          a.timestamp != b.timestamp) {
        ok = false;
        why = "meter request";
      }
    }
    if (!ok && mismatches++ == 0) first = "packet " + std::to_string(i) + " " + why;
    if (iss.fault != kn::kFaultNone) ++faults;

    instructions += iss.instructions;
    outcome[iss.results == 0 ? 0 : (iss.result[0] & 3)]++;
    flows.retire(iss);
  }

  double average = double(instructions) / packets.size();
  tally->record(mismatches == 0, std::string(name) + " native vs ISS",
                std::to_string(packets.size()) + " packets " + first);
  tally->record(faults == 0, std::string(name) + " no thread faults", std::to_string(faults));
  char detail[160];
  std::snprintf(detail, sizeof detail,
                "%.1f instructions per packet, %u to MAC, %u to host, %u dropped, %zu flows", average,
                outcome[1], outcome[2], outcome[0] + outcome[3], flows.size());
  std::printf("  info  %s %s\n", name, detail);
}

}  // namespace

int main(int argc, char **argv) {
  std::string cases_dir = "build/engtb/cases";
  std::string fw_dir = "build/fw";
  for (int i = 1; i + 1 < argc; i += 2) {
    if (std::strcmp(argv[i], "--cases") == 0) cases_dir = argv[i + 1];
    if (std::strcmp(argv[i], "--fw") == 0) fw_dir = argv[i + 1];
  }

  Tally tally;
  run_cases(cases_dir, &tally);
  run_random(&tally);
  run_app(kn::App::kIpv4Forward, kn_dispatch_ipv4_fwd, fw_dir, &tally);
  run_app(kn::App::kSrtcm, kn_dispatch_srtcm, fw_dir, &tally);
  run_app(kn::App::kFirewall, kn_dispatch_firewall, fw_dir, &tally);

  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
