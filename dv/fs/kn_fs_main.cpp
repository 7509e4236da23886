// Flow-state testbench main
#include "kn_known.h"
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vkn_fs_tb.h"
#include "kn_coverage.h"
#include "kn_fs_cases.h"
#include "verilated.h"

int main(int argc, char **argv) {
  std::string only;
  std::string known_list;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--case=", 7) == 0) only = argv[i] + 7;
    if (std::strncmp(argv[i], "--known=", 8) == 0) known_list = argv[i] + 8;

    // Move the insert-rate traffic to another flow set
    if (std::strncmp(argv[i], "--flow-base=", 12) == 0) {
      char *end = nullptr;
      const unsigned long base = std::strtoul(argv[i] + 12, &end, 0);
      if (end == argv[i] + 12 || *end != '\0' || base > 0xfffff000ul) {
        std::fprintf(stderr, "bad flow base: %s\n", argv[i] + 12);
        return 1;
      }
      kn::fs::set_insert_flow_base(uint32_t(base));
      std::printf("insert-rate flows numbered from %lu\n", base);
    }
  }

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(5);
  const char *verilator_args[] = {argv[0]};
  context->commandArgs(1, verilator_args);
  auto top = std::make_unique<Vkn_fs_tb>(context.get());
  kn::fs::FsBench bench(context.get(), top.get());

  // Declare the cover points, each case with the events that show its situation happened
  KN_COVER_DECLARE("kn_fs_bench", {
      {"smoke", "dispatch_new", "dispatch_behind_retire"},
      {"dr1_adjacent_retire", "arrival_near_retire", "dispatch_behind_retire"},
      {"dr2_write_discard_read", "retire_discard", "retire_killed"},
      {"dr3_delete_waiters", "retire_delete", "dispatch_not_found", "dispatch_new"},
      {"dr4_evicted_reinstall", "dispatch_hit_entry_write_open"},
      {"dr4_search_order", "retire_delete", "dispatch_hit_bucket_write_open"},
      {"dr4_buffer_by_key", "retire_delete", "dispatch_not_found_bucket_write_open"},
      {"dr7_bucket_inserts", "dispatch_new", "dispatch_table_full"},
      {"dr7_delete_read", "retire_delete", "dispatch_not_found"},
      {"dr9_reissue", "retire_engine_failed", "reissue_offered", "dispatch_reissued"},
      {"claimed_slot_visible", "retire_killed", "dispatch_hit_entry_write_open"},
      {"delete_full_bucket", "retire_delete", "dispatch_bucket_write_open"},
      {"delete_races", "retire_delete", "dispatch_bucket_write_open"},
      {"insert_retire_order", "retire_insert", "count_inserts"},
      {"full_set_install", "install_issued", "count_cache_hits"},
      {"r5_lock_twins", "dispatch_alias"},
      {"table_full", "dispatch_table_full", "count_table_full"},
      {"fault_retire", "retire_killed", "fault_punt_record"},
      {"lookup_error", "dram_read_slverr", "dispatch_lookup_error"},
      {"malformed_no_flow", "dispatch_no_flow", "malformed_drop_record", "malformed_punt_record"},
      {"poison_relearn", "dispatch_poisoned", "retire_relearn"},
      {"table_init", "table_init_busy"},
      {"counters", "count_inserts", "count_deletes", "count_table_full", "count_lookup_error", "count_axi_errors"},
      {"random_few_flows", "retire_killed", "dram_read_reordered", "dispatch_behind_retire"},
      {"random_many_flows", "sequence_numbers_all_in_flight", "install_issued"},
      {"reset_mid_traffic", "reset_with_packets_in_flight"},
      {"perf_all_miss", "count_cache_misses", "dispatch_hit"},
      {"write_error_poison", "dram_write_slverr", "dispatch_poisoned", "retire_relearn"},
      {"poison_write_lost_tag", "poison_write_taken", "poison_done", "dispatch_poisoned"},
      {"insert_rate", "dispatch_new", "count_inserts"},
      {"insert_rate_stated", "dispatch_new", "count_inserts"},
      {"insert_rate_fast_writes", "dispatch_new", "count_inserts"},
      {"read_error_seq", "flk_log_read_error", "dispatch_lookup_error"},
      {"age_read_rate", "age_reads_overlap", "age_answer_among_dispatches"},
      {"cache_hit_rate_working_set", "count_cache_hits", "dispatch_new"},
      {"cache_rate_new_5", "install_issued", "dispatch_new"},
      {"cache_tag_error_dirty", "fsc_log_uncorrected", "dispatch_poisoned", "retire_relearn"},
      {"cache_tag_error_three_sets", "fsc_log_uncorrected", "scrub_read_taken", "dispatch_poisoned"},
      {"cache_scrub_corrects", "scrub_read_taken", "fsc_log_corrected"},
      {"cache_scrub_poisons", "scrub_read_taken", "fsc_log_uncorrected", "dispatch_poisoned"},
      {"cache_entry_index_seq", "dispatch_hit", "dispatch_new", "dispatch_behind_retire"},
      {"cache_log_seq", "fsc_log_corrected", "scrub_read_taken"},
      {"cache_reply_marker", "dispatch_hit_reply_marker"},
      {"cache_scrub_rows", "scrub_read_taken", "fsc_log_corrected", "fsc_log_uncorrected"},
      {"age_expire", "age_kept", "age_expired"},
      {"age_keep", "age_kept"},
      {"age_skip_locked", "age_skipped"},
      {"age_waiter", "age_kept", "age_expired", "dispatch_new"},
      {"age_dram_only", "age_kept", "age_expired", "age_gone"},
      {"age_lock_twin", "age_gone"},
      {"age_discard_evicted", "retire_discard", "age_kept", "age_expired"},
      {"age_in_traffic", "age_check_among_dispatches"},
      {"age_newer_stamp", "age_kept", "age_expired"},
      {"partner_pair_replace", "retire_pair", "dispatch_hit_reply_marker"},
      {"partner_pair_full", "pair_failed_logged"},
      {"partner_pair_original", "pair_failed_logged"},
      {"partner_unpair", "retire_unpair"},
      {"partner_after_record", "retire_pair", "dispatch_hit_reply_marker"},
      {"partner_relearn_pair", "retire_relearn", "retire_pair"},
      {"t9_pair_poisoned", "retire_pair", "dispatch_poisoned", "dispatch_hit_reply_marker"},
      {"partner_reissue_kill", "reissue_offered", "retire_killed", "pair_failed_logged"},
      {"partner_lock_table_full", "free_locks_zero"},
      {"t8_reply_marker", "dispatch_hit_reply_marker"},
      {"t8_reply_marker_pinned", "dispatch_hit_reply_marker"},
      {"partner_pair_own_full", "pair_failed_logged"},
      {"partner_pair_race_full", "pair_failed_logged"},
      {"insert_full_bucket", "retire_insert", "dispatch_not_found"},
      {"insert_recent_full_bucket", "dispatch_table_full", "dispatch_not_found"},
      {"insert_existing_entry", "retire_insert", "dispatch_hit"},
      {"insert_dram_only", "retire_insert", "dispatch_lookup_error"},
      {"relearn_many_poisoned", "retire_relearn", "dispatch_poisoned"},
      {"write_errors_free_entries", "dram_write_slverr", "dram_write_decerr", "count_axi_errors"},
      {"insert_write_refused_twice", "entry_write_refused_again", "dispatch_hit"},
      {"t10_reply_same_cycle", "retire_pair", "dispatch_hit_reply_marker"},
      {"t6_context_reuse", "retire_pair", "dispatch_new"},
      {"t2_partner_lock_twin", "pair_failed_logged", "dispatch_alias"},
      {"partner_meets_reply_traffic", "retire_pair", "dispatch_hit_reply_marker"},
      {"partner_meets_eviction", "retire_pair", "dispatch_hit_reply_marker"},
      {"partner_age_check", "age_skipped", "age_expired"},
      {"partner_random", "retire_pair", "retire_unpair", "pair_failed_logged"},
      {"dram_one_read", "read_taken_ar_held", "dispatch_not_found", "dispatch_new"},
      {"dram_four_reads", "read_taken_ar_held", "dispatch_not_found", "dram_read_reordered"},
      {"dram_batch_reads", "read_taken_ar_held", "dispatch_hit"},
      {"dram_error_log_address", "flk_log_read_error", "flk_log_write_error"},
      {"writes_held_responses", "line_write_taken_after_refusal", "delete_write_taken_after_refusal",
       "insert_write_taken_after_refusal", "poison_write_taken_after_refusal", "miss_beside_write"},
      {"writes_beside_refused_miss", "line_write_beside_miss", "insert_write_beside_miss", "delete_write_beside_miss",
       "poison_write_beside_miss", "insert_write_taken_after_refusal"},
      {"writes_after_reset", "poison_write_taken", "poison_write_offered_in_init"},
      {"poison_races_lookup", "scrub_before_lookup", "lookup_before_scrub", "lookup_near_scrub", "poison_done"},
  });

  // Run each case on a fresh reset and count it by its own errors
  unsigned passed = 0;
  unsigned failed = 0;
  unsigned known = 0;
  for (const auto &test : kn::fs::all_cases()) {
    if (!only.empty() && only != test.name) continue;
    kn_cover_case(test.name);
    std::printf("case %s: started\n", test.name);
    std::fflush(stdout);
    const unsigned errors_before = bench.errors();
    const unsigned checks_before = bench.checks();
    test.run(bench);
    const unsigned errors = bench.errors() - errors_before;
    const unsigned checks = bench.checks() - checks_before;
    std::string reason;
    const bool listed = kn_known_failure(known_list, "test-fs", test.name, &reason);
    if (errors == 0 && checks > 0 && listed) {
      failed++;
      std::printf("case %s: FAIL (passes but is listed as a known failure)\n", test.name);
    } else if (listed) {
      known++;
      std::printf("case %s: known failure (%u errors in %u checks: %s)\n", test.name, errors,
                  checks, reason.c_str());
    } else if (errors == 0 && checks > 0) {
      passed++;
      std::printf("case %s: pass (%u checks, %llu cycles)\n", test.name, checks,
                  (unsigned long long)bench.cycle());
    } else {
      failed++;
      std::printf("case %s: FAIL (%u errors in %u checks)\n", test.name, errors, checks);
    }
    std::fflush(stdout);
  }
  top->final();
  kn_coverage_write(context.get());
  if (known) std::printf("%u known failures, listed in the known-failure list\n", known);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed || passed == 0 ? 1 : 0;
}
