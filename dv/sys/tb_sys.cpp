// System testbench for kn_top
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "kn_bringup.h"
#include "kn_image.h"
#include "kn_known.h"
#include "kn_sys_bench.h"

using namespace kn::systb;

namespace {

struct Tally {
  unsigned passed = 0;
  unsigned failed = 0;
  std::vector<std::string> lines;
};

// Reset in mid-traffic, an access in the first cycle after it, then clean traffic again
bool reset_case(VerilatedContext *context, const Options &options, std::string *summary) {
  SysCase item = kn::sys::sys_cases()[0];
  item.name = "reset_mid_traffic";
  std::printf("case %s\n", item.name.c_str());
  unsigned failures = 0;
  auto failure = [&](const std::string &text) {
    std::printf("  FAIL %s\n", text.c_str());
    failures++;
  };

  // Traffic, then rst_n low while frames are in flight
  Bench bench(context);
  std::string error;
  const auto frames = read_frames(options.cases + "/" + item.pcap, &error);
  kn::sys::BringUpConfig config;
  if (!kn::load_image(options.fw + "/ipv4_fwd", &config.image, &error)) {
    failure(error);
    return false;
  }
  config.table = kn::sys::case_config(item, frames);
  bench.reset(kResetCycles);
  auto progress = [&](const std::string &text) { std::printf("  %s\n", text.c_str()); };
  if (!kn::sys::bring_up(bench, config, progress, &error)) {
    failure("bring-up: " + error);
    return false;
  }
  const auto starts = kn::sys::pace(frames, 0.8, bench.cycle() + 8);
  for (size_t i = 0; i < frames.size(); i++) bench.mac_source().push({frames[i], 0, false}, starts[i]);
  bench.wait(600);
  std::printf("  cycle %llu: reset with %llu frames sent\n", static_cast<unsigned long long>(bench.cycle()),
              static_cast<unsigned long long>(bench.mac_source().frames_sent()));
  bench.assert_reset();
  bench.wait(kResetCycles);

  // The register port answers right after reset, with receive disabled and every engine
  // quarantined again
  bench.release_reset();
  check_after_reset(bench, failure);
  for (const auto &message : bench.reset_errors()) failure(message);

  // A clean run on the same block must pass in full
  CaseRun run(bench, options, item, frames, false);
  if (!run.run(summary)) failures++;
  std::printf("case %s: %s\n", item.name.c_str(), failures ? "FAIL" : "pass");
  return failures == 0;
}

// Each case with the events at the ports, in the scoreboard or in the port models that show
// its situation happened
void declare_cover_points() {
  KN_COVER_DECLARE("kn_sys_bench", {
      {"fwd_clean", "punt_reason_1", "punt_reason_2"},
      {"fwd_backpressure", "mac_stall", "host_stall", "dram_read_reordered"},
      {"srtcm_aware", "output_meter_color_1", "output_precolored_meter_call"},
      {"fw_tcp", "output_status_new", "counter_DELETES"},
      {"fw_tcp_backpressure", "mac_stall", "output_status_new"},
      {"fw_lookup_error", "dram_read_slverr", "punt_reason_3"},
      {"fw_inject", "injected_output", "counter_INJECT_FRAMES"},
      {"watchdog_fwd", "punt_reason_129", "counter_THREAD_FAULTS"},
      {"malformed", "punt_malformed", "model_malformed_drop", "counter_RX_DROP_RUNT", "counter_RX_DROP_OVERSIZE"},
      {"table_full", "model_firmware_drop_table_full", "counter_TABLE_FULL"},
      {"reset_mid_traffic", "reset_in_traffic"},
      {"rec_watchdog_dirty", "punt_reason_129", "log_thread_fault"},
      {"rec_data_uncorrectable", "punt_reason_5", "log_fsc_ecc_uncorrected"},
      {"rec_data_uncorrectable_key", "punt_reason_5", "log_fsc_ecc_uncorrected"},
      {"rec_tag_uncorrectable", "punt_reason_5", "log_fsc_ecc_uncorrected"},
      {"rec_full_pool_reissue", "log_parity"},
      {"rec_pinned_set", "punt_reason_129", "output_status_new"},
      {"rec_dram_read_error", "dram_read_slverr", "dram_read_decerr", "log_read_error", "punt_reason_3"},
      {"rec_dram_write_error", "dram_write_slverr", "log_write_error", "punt_reason_5"},
      {"rec_ecc_pbuf", "log_pbuf_ecc_corrected"},
      {"rec_ecc_cache", "log_fsc_ecc_corrected"},
      {"rec_ecc_meter", "log_mtr_ecc_corrected"},
      {"rec_pbuf_uncorrectable", "aborted_output", "counter_TX_ABORTED"},
      {"rec_random_mix", "punt_reason_129", "dram_read_slverr", "dram_read_decerr"},
      {"rec_evict_in_flight", "flow_packet_meets_write_back"},
      {"rec_bucket_full", "output_status_table_full"},
      {"rec_two_outputs_backpressure", "second_output", "mac_stall"},
      {"nat_sessions", "reply_translated_back", "counter_DELETES"},
      {"nat_full_bucket", "log_dsp_pair_failed", "counter_TABLE_FULL"},
      {"nat_full_bucket_min", "slot_choice_taken", "reply_translated_back"},
      {"nat_poisoned_reply", "log_fsc_ecc_uncorrected", "output_status_poisoned", "reply_translated_back"},
      {"nat_fin_outside_first", "counter_AGED", "reply_translated_back"},
      {"nat_half_close", "reply_translated_back", "model_firmware_drop_not_found"},
      {"nat_simultaneous_close", "reply_translated_back", "output_status_hit"},
      {"nat_simultaneous_close_plain", "counter_DELETES", "output_status_hit"},
      {"nat_reuse", "reply_translated_back", "counter_DELETES"},
      {"nat_watchdog", "punt_reason_129", "reply_translated_back"},
      {"nat_parity", "log_parity", "reply_translated_back"},
      {"int_insert_evicted", "output_status_hit"},
      {"int_insert_lookup_error", "dram_read_slverr", "punt_reason_3"},
      {"int_insert_full_bucket", "output_status_table_full"},
      {"int_insert_pinned", "punt_reason_129"},
      {"int_journal_reuse", "log_parity"},
      {"int_meter_six_calls", "output_meter_color_3", "log_parity"},
      {"int_tag_three_sets", "punt_reason_5", "log_fsc_ecc_uncorrected"},
      {"int_tag_three_sets_scrub", "punt_reason_5", "log_fsc_ecc_uncorrected"},
      {"int_relearn_64", "dram_write_slverr", "punt_reason_5"},
      {"int_write_errors_100", "dram_write_slverr", "punt_reason_5"},
      {"age_tcp_states", "counter_AGED", "model_firmware_drop_not_found"},
      {"age_discard_evicted", "walk_visits_flow_bucket"},
      {"age_race", "check_before_packet", "packet_before_check"},
      {"age_disable", "table_init_refused_while_age_busy"},
      {"scrub_fresh", "log_pbuf_ecc_corrected", "log_fsc_ecc_corrected", "log_mtr_ecc_corrected"},
      {"scrub_cache_rows", "log_fsc_ecc_corrected"},
  });
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg == "--cases" && i + 1 < argc) options.cases = argv[++i];
    else if (arg == "--fw" && i + 1 < argc) options.fw = argv[++i];
    else if (arg == "--out" && i + 1 < argc) options.out = argv[++i];
    else if (arg == "--case" && i + 1 < argc) options.only = argv[++i];
    else if (arg.rfind("--known=", 0) == 0) options.known = arg.substr(8);
    else if (arg == "--targets") options.targets = true;
    else if (arg == "--print-limit" && i + 1 < argc) options.print_limit = unsigned(std::stoul(argv[++i]));
    else if (arg == "--load" && i + 1 < argc) options.load = std::stod(argv[++i]);
  }
  declare_cover_points();
  std::string mkdir = "mkdir -p " + options.out;
  if (std::system(mkdir.c_str()) != 0) return 2;
  const std::string target_name = options.targets ? "test-sys-targets" : "test-sys";

  // The regular run takes every case without a target, the target run only the targets
  std::vector<std::pair<std::string, std::function<bool(std::string *)>>> runs;
  for (const SysCase &item : kn::sys::sys_cases()) {
    if (!options.only.empty() && item.name != options.only) continue;
    if (options.only.empty() && options.targets != (item.target != Target::kNone)) continue;
    runs.push_back({item.name, [&, item](std::string *summary) {
                      std::string error;
                      const auto frames = read_frames(options.cases + "/" + item.pcap, &error);
                      auto context = make_context(argc, argv);
                      Bench bench(context.get());
                      CaseRun run(bench, options, item, frames, true);
                      return run.run(summary);
                    }});
  }
  for (const ExtraRun &extra : extra_runs()) {
    if (!options.only.empty() && extra.name != options.only) continue;
    if (options.only.empty() && options.targets != extra.target) continue;
    runs.push_back({extra.name, [&, extra](std::string *summary) { return extra.body(options, argc, argv, summary); }});
  }
  if (options.only == "reset_mid_traffic" || (options.only.empty() && !options.targets)) {
    runs.push_back({"reset_mid_traffic", [&](std::string *summary) {
                      auto context = make_context(argc, argv);
                      return reset_case(context.get(), options, summary);
                    }});
  }

  // Count a listed case that fails as known, and a listed case that passes as a failure
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned known = 0;
  std::vector<std::string> lines;
  std::vector<std::function<bool(std::string *)>> bodies;
  for (const auto &run : runs) {
    const std::string name = run.first;
    const auto body = run.second;
    bodies.push_back([name, body](std::string *summary) {
      kn_cover_case(name);
      return body(summary);
    });
  }
  std::vector<std::string> summaries;
  const std::vector<bool> results = run_isolated_all(bodies, &summaries);
  for (size_t index = 0; index < runs.size(); index++) {
    const std::string &name = runs[index].first;
    const std::string &summary = summaries[index];
    const bool ok = results[index];
    std::string reason;
    const bool listed = kn_known_failure(options.known, target_name, name, &reason);
    std::string verdict;
    if (ok && listed) {
      failed++;
      verdict = "FAIL (passes but is listed as a known failure)";
    } else if (listed) {
      known++;
      verdict = "known failure (" + reason + ")";
    } else if (ok) {
      passed++;
      verdict = "pass";
    } else {
      failed++;
      verdict = "FAIL";
    }
    std::printf("case %s result: %s\n", name.c_str(), verdict.c_str());
    lines.push_back(name + ": " + verdict + (summary.empty() ? "" : ", " + summary));
  }
  if (runs.empty()) {
    std::printf("no case named %s\n", options.only.c_str());
    failed++;
  }

  std::printf("system test summary:\n");
  for (const auto &line : lines) std::printf("  %s\n", line.c_str());
  if (known) std::printf("%u known failures, listed in the known-failure list\n", known);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
