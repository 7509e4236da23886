// Host path smoke test
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vkn_hif.h"
#include "kn_coverage.h"
#include "kn_regs.h"
#include "verilated.h"

namespace {

// Queue sizes and rules from the control user guide
constexpr unsigned kPuntBeats = 64;
constexpr unsigned kBeatBytes = 64;
constexpr unsigned kHostPort = 15;
constexpr uint64_t kCycleLimit = 2000000;

struct Frame {
  unsigned id;
  unsigned length;
  uint64_t user;
};

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vkn_hif> dut;
std::mt19937 random_engine(20261);
uint64_t cycle = 0;
int passed = 0;
int failed = 0;

void check(bool ok, const char *what, uint64_t seen = 0, uint64_t expected = 0) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed < 20) {
      std::printf("FAIL at cycle %llu: %s (seen 0x%llx, expected 0x%llx)\n",
                  static_cast<unsigned long long>(cycle), what,
                  static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
    }
  }
}

uint8_t frame_byte(unsigned id, unsigned index) {
  return static_cast<uint8_t>((id * 131u + index * 7u + (index >> 8)) & 0xFF);
}

unsigned beats_of(unsigned length) { return (length + kBeatBytes - 1) / kBeatBytes; }

// Beat index of a frame on a 512-bit stream
void fill_beat(const Frame &frame, unsigned beat, uint32_t *data, uint64_t *keep, bool *last) {
  for (unsigned word = 0; word < 16; word++) data[word] = 0;
  *keep = 0;
  for (unsigned byte = 0; byte < kBeatBytes; byte++) {
    unsigned index = beat * kBeatBytes + byte;
    if (index < frame.length) {
      data[byte / 4] |= static_cast<uint32_t>(frame_byte(frame.id, index)) << (8 * (byte % 4));
      *keep |= 1ull << byte;
    }
  }
  *last = beat + 1 == beats_of(frame.length);
}

bool beat_matches(const Frame &frame, unsigned beat, const uint32_t *data, uint64_t keep,
                  bool last) {
  uint32_t expected[16];
  uint64_t expected_keep = 0;
  bool expected_last = false;
  fill_beat(frame, beat, expected, &expected_keep, &expected_last);
  if (keep != expected_keep || last != expected_last) return false;
  for (unsigned byte = 0; byte < kBeatBytes; byte++) {
    if (!((keep >> byte) & 1)) continue;
    uint32_t mask = 0xFFu << (8 * (byte % 4));
    if ((data[byte / 4] & mask) != (expected[byte / 4] & mask)) return false;
  }
  return true;
}

void tick() {
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  cycle++;
  if (cycle > kCycleLimit) {
    std::printf("FAIL: cycle watchdog expired\n%d passed, %d failed\n", passed, failed + 1);
    std::_Exit(1);
  }
}

unsigned random_length(unsigned jumbo_percent) {
  unsigned pick = random_engine() % 100;
  if (pick < jumbo_percent) return 4097 + random_engine() % 5000;
  if (pick < 40) return 60 + random_engine() % 64;
  return 60 + random_engine() % 1459;
}

// Punt frames under host backpressure, with a model of the admission rule
void test_punt(unsigned frame_count, unsigned jumbo_percent, unsigned host_ready_percent,
               const char *name) {
  std::printf("-- punt: %s\n", name);
  std::deque<Frame> expected;
  std::vector<Frame> sent;
  unsigned next_frame = 0;
  unsigned send_beat = 0;
  bool send_active = false;
  Frame current{};
  unsigned occupancy = 0;
  unsigned model_drops = 0;
  unsigned seen_drops = 0;
  unsigned seen_frames = 0;
  unsigned receive_beat = 0;
  unsigned received = 0;
  bool stalled_while_admitted = false;
  bool current_admitted = false;

  while (received + model_drops < frame_count || !expected.empty() || send_active) {
    // Offer the next beat
    if (!send_active && next_frame < frame_count && random_engine() % 4 != 0) {
      current = Frame{1000 + next_frame, random_length(jumbo_percent),
                      (static_cast<uint64_t>(next_frame) << 16) | (next_frame & 0xFF) << 8 | 3};
      next_frame++;
      send_active = true;
      send_beat = 0;
    }
    dut->tx_hif_tvalid = send_active;
    if (send_active) {
      bool last = false;
      uint64_t keep = 0;
      fill_beat(current, send_beat, dut->tx_hif_tdata.data(), &keep, &last);
      dut->tx_hif_tkeep = keep;
      dut->tx_hif_tlast = last;
      dut->tx_hif_tuser = current.user;
      dut->tx_hif_tlen = current.length;
    }
    dut->m_host_tready = (random_engine() % 100) < host_ready_percent;
    dut->eval();

    // Sample handshakes ahead of the edge
    bool punt_fire = dut->tx_hif_tvalid && dut->tx_hif_tready;
    bool host_fire = dut->m_host_tvalid && dut->m_host_tready;
    if (send_active && send_beat == 0 && punt_fire) {
      unsigned beats = beats_of(current.length);
      current_admitted = beats <= kPuntBeats - occupancy || occupancy == 0;
      if (current_admitted) {
        expected.push_back(current);
      } else {
        model_drops++;
      }
    }
    if (send_active && !dut->tx_hif_tready && send_beat != 0 && current_admitted &&
        beats_of(current.length) <= kPuntBeats) {
      stalled_while_admitted = true;
    }
    if (host_fire) {
      if (expected.empty()) {
        check(false, "host beat without an admitted frame");
      } else {
        const Frame &head = expected.front();
        check(beat_matches(head, receive_beat, dut->m_host_tdata.data(), dut->m_host_tkeep,
                           dut->m_host_tlast),
              "host beat data", head.id, receive_beat);
        check(dut->m_host_tuser == head.user, "host tuser", dut->m_host_tuser, head.user);
        receive_beat++;
        if (dut->m_host_tlast) {
          check(receive_beat == beats_of(head.length), "whole frame on the host stream",
                receive_beat, beats_of(head.length));
          expected.pop_front();
          receive_beat = 0;
          received++;
        }
      }
    }
    if ((dut->cnt_event >> KN_CNT_PUNT_DROPS) & 1u) seen_drops++;
    if ((dut->cnt_event >> KN_CNT_PUNT_FRAMES) & 1u) seen_frames++;
    if (punt_fire && current_admitted) occupancy++;
    if (host_fire) occupancy--;
    tick();
    if (punt_fire) {
      send_beat++;
      if (send_beat == beats_of(current.length)) send_active = false;
    }
  }
  dut->tx_hif_tvalid = 0;
  for (int index = 0; index < 4; index++) {
    if ((dut->cnt_event >> KN_CNT_PUNT_DROPS) & 1u) seen_drops++;
    if ((dut->cnt_event >> KN_CNT_PUNT_FRAMES) & 1u) seen_frames++;
    tick();
  }
  std::printf("   %u frames, %u delivered, %u dropped\n", frame_count, received, model_drops);
  check(received + model_drops == frame_count, "every frame delivered or dropped",
        received + model_drops, frame_count);
  check(seen_drops == model_drops, "PUNT_DROPS events", seen_drops, model_drops);
  check(seen_frames == received, "PUNT_FRAMES events", seen_frames, received);
  check(!stalled_while_admitted, "no hold-off for a frame that fit");
}

// Injected frames keep their data and get the host port
void test_inject(unsigned frame_count) {
  std::printf("-- inject\n");
  std::deque<Frame> expected;
  unsigned next_frame = 0;
  unsigned send_beat = 0;
  bool send_active = false;
  Frame current{};
  unsigned receive_beat = 0;
  unsigned received = 0;
  while (received < frame_count) {
    if (!send_active && next_frame < frame_count) {
      current = Frame{5000 + next_frame, random_length(5), 0xABCDull << 16 | 0x10 | next_frame % 15};
      next_frame++;
      send_active = true;
      send_beat = 0;
    }
    dut->s_host_tvalid = send_active && random_engine() % 5 != 0;
    if (send_active) {
      bool last = false;
      uint64_t keep = 0;
      fill_beat(current, send_beat, dut->s_host_tdata.data(), &keep, &last);
      dut->s_host_tkeep = keep;
      dut->s_host_tlast = last;
      dut->s_host_tuser = current.user;
    }
    dut->s_inj_tready = random_engine() % 3 != 0;
    dut->eval();
    bool host_fire = dut->s_host_tvalid && dut->s_host_tready;
    bool inject_fire = dut->s_inj_tvalid && dut->s_inj_tready;
    if (host_fire && send_beat == 0) expected.push_back(current);
    if (inject_fire) {
      if (expected.empty()) {
        check(false, "inject beat without a frame");
      } else {
        const Frame &head = expected.front();
        uint64_t user = (head.user & ~0xFull) | kHostPort;
        check(beat_matches(head, receive_beat, dut->s_inj_tdata.data(), dut->s_inj_tkeep,
                           dut->s_inj_tlast),
              "inject beat data", head.id, receive_beat);
        check(dut->s_inj_tuser == user, "inject tuser with port 15", dut->s_inj_tuser, user);
        receive_beat++;
        if (dut->s_inj_tlast) {
          expected.pop_front();
          receive_beat = 0;
          received++;
        }
      }
    }
    tick();
    if (host_fire) {
      send_beat++;
      if (send_beat == beats_of(current.length)) send_active = false;
    }
  }
  std::printf("   %u frames\n", received);
  dut->s_host_tvalid = 0;
}

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(7);
  context->commandArgs(argc, argv);
  dut = std::make_unique<Vkn_hif>(context.get());

  // Quiet inputs, then reset with a falling edge
  dut->tx_hif_tvalid = 0;
  dut->s_host_tvalid = 0;
  dut->m_host_tready = 0;
  dut->s_inj_tready = 0;
  dut->init_done = 0;
  dut->clk = 0;
  dut->rst_n = 1;
  dut->eval();
  dut->rst_n = 0;
  dut->eval();

  std::printf("-- reset and initialization\n");
  dut->tx_hif_tvalid = 1;
  dut->s_host_tvalid = 1;
  bool quiet = true;
  for (int index = 0; index < 5; index++) {
    dut->eval();
    quiet = quiet && !dut->tx_hif_tready && !dut->s_host_tready && !dut->m_host_tvalid &&
            !dut->s_inj_tvalid;
    tick();
  }
  check(quiet, "no ready or valid in reset");
  dut->tx_hif_tvalid = 0;
  dut->rst_n = 1;
  bool held = true;
  for (int index = 0; index < 6; index++) {
    dut->eval();
    held = held && !dut->s_host_tready;
    tick();
  }
  check(held, "inject held until initialization is done");
  dut->init_done = 1;
  dut->eval();
  check(dut->s_host_tready, "inject ready once initialization is done");
  dut->s_host_tvalid = 0;

  test_punt(300, 0, 100, "host always ready");
  test_punt(100, 40, 90, "jumbo frames");
  test_punt(400, 3, 30, "slow host");
  test_punt(300, 10, 5, "stalling host");
  test_inject(200);

  dut->final();
  kn_coverage_write(context.get());
  dut.reset();
  context.reset();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
