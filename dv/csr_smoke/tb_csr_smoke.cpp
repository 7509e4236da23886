// Register file smoke test
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <array>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vkn_csr_smoke_top.h"
#include "kn_coverage.h"
#include "kn_regs.h"
#include "verilated.h"

namespace {

// Expected values, from the register map of the interface specification and the field
// widths of the control user guide
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;
constexpr uint64_t kCycleLimit = 400000;
constexpr int kTimeoutCycles = 1024;

struct Reg {
  const char *name;
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;
};

const Reg kRwRegs[] = {
    {"QUARANTINE", 0x0000C, 0xFFFF, 0x0000FFFF},
    {"WATCHDOG", 0x00010, 256, 0x0000FFFF},
    {"SEED_LO", 0x00014, 0, 0xFFFFFFFF},
    {"SEED_HI", 0x00018, 0, 0xFFFFFFFF},
    {"BUCKET_BASE_LO", 0x0001C, 0, 0xFFFFFFC0},
    {"BUCKET_BASE_HI", 0x00020, 0, 0x000000FF},
    {"ENTRY_BASE_LO", 0x00024, 0, 0xFFFFFFC0},
    {"ENTRY_BASE_HI", 0x00028, 0, 0x000000FF},
    {"BUCKET_LOG2", 0x0002C, 0, 0x0000001F},
    {"MIN_FRAME", 0x00030, 60, 0x0000FFFF},
    {"MAX_FRAME", 0x00034, 9216, 0x0000FFFF},
    {"AGE_CTRL", 0x00038, 0, 0x80FFFFFF},
    {"AGE_TIMEOUT0", 0x00040, 0, 0xFFFFFFFF},
    {"AGE_TIMEOUT7", 0x0005C, 0, 0xFFFFFFFF},
    {"SCRUB_CTRL", 0x00060, 0x00000100, 0x80FFFFFF},
    {"DISPATCH0", 0x00080, 0, 0x00001FFF},
    {"DISPATCH15", 0x000BC, 0, 0x00001FFF},
    {"MAL_ACTION_LO", 0x000C0, 0, 0xFFFFFFFC},
    {"MAL_ACTION_HI", 0x000C4, 0, 0xFFFFFFFF},
    {"MTR_INDEX", 0x00100, 0, 0x00003FFF},
    {"MTR_CIR", 0x00104, 0, 0x00FFFFFF},
    {"MTR_CBS", 0x00108, 0, 0x00FFFFFF},
    {"MTR_EBS", 0x0010C, 0, 0x00FFFFFF},
    {"MTR_TC_LO", 0x00114, 0, 0xFFFFFFFF},
    {"MTR_TC_HI", 0x00118, 0, 0x000000FF},
    {"MTR_TE_LO", 0x0011C, 0, 0xFFFFFFFF},
    {"MTR_TE_HI", 0x00120, 0, 0x000000FF},
    {"MTR_LAST_LO", 0x00124, 0, 0xFFFFFFFF},
    {"MTR_LAST_HI", 0x00128, 0, 0x0000FFFF},
    {"IRQ_ENABLE", 0x02004, 0, 0x0000007F},
};

const Reg kOtherResets[] = {
    {"ID", 0x00000, 0x4B4E0100, 0},       {"CTRL", 0x00004, 0, 0},
    {"STATUS", 0x00008, 0, 0},            {"ENG_FAILED", 0x0003C, 0, 0},
    {"HOST_QUEUE", 0x000C8, 0, 0},        {"MTR_CMD", 0x00110, 0, 0},
    {"IRQ_CAUSE", 0x02000, 0, 0},         {"LOG_COUNT", 0x02008, 0, 0},
    {"LOG_DATA0", 0x0200C, 0, 0},         {"LOG_DATA1", 0x02010, 0, 0},
    {"LOG_DATA2", 0x02014, 0, 0},         {"LOG_DATA3", 0x02018, 0, 0},
    {"LOG_POP (write only)", 0x0201C, 0, 0},
    {"FREE_CELLS", 0x00064, 2048, 0},     {"FREE_CONTEXTS", 0x00068, 256, 0},
    {"FREE_LOCKS", 0x0006C, 256, 0},      {"FREE_READ_SLOTS", 0x00070, 128, 0},
    {"FREE_THREADS", 0x00074, 64, 0},     {"FREE_ORDER_SLOTS", 0x00078, 512, 0},
};

// Free-count inputs, their register and their width, in the order of the register map
struct FreeCount {
  const char *name;
  uint32_t addr;
  unsigned width;
  uint32_t full;
};

const FreeCount kFreeCounts[] = {
    {"FREE_CELLS", KN_REG_FREE_CELLS, 12, 2048},         {"FREE_CONTEXTS", KN_REG_FREE_CONTEXTS, 9, 256},
    {"FREE_LOCKS", KN_REG_FREE_LOCKS, 9, 256},           {"FREE_READ_SLOTS", KN_REG_FREE_READ_SLOTS, 8, 128},
    {"FREE_THREADS", KN_REG_FREE_THREADS, 7, 64},        {"FREE_ORDER_SLOTS", KN_REG_FREE_ORDER_SLOTS, 10, 512},
};

const uint32_t kUnmapped[] = {0x0007C, 0x000CC, 0x000FC, 0x0012C, 0x00FFC,
                              0x01080, 0x01FFC, 0x02020, 0x03FFC, 0x04100, 0x1FFFC,
                              0x42000, 0x7FFFC, 0xA0800, 0xFFFFC};

struct WindowWrite {
  unsigned engine;
  bool all;
  unsigned addr;
  uint32_t data;
};

struct MeterCommand {
  bool write;
  bool aware;
  unsigned index;
  uint32_t cir, cbs, ebs;
};

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vkn_csr_smoke_top> dut;
uint64_t cycle = 0;
int passed = 0;
int failed = 0;

// Unit models behind the windows
bool fex_answers = true;
bool cluster_answers = true;
int meter_answer_delay = 20;
std::map<unsigned, uint32_t> ucode_store;
std::map<unsigned, uint32_t> imem_store;
std::map<unsigned, uint32_t> dmem_store;
std::vector<WindowWrite> ucode_writes, imem_writes, dmem_writes;
std::vector<MeterCommand> meter_commands;
int fex_countdown = -1;
uint32_t fex_data = 0;
int cluster_countdown = -1;
uint32_t cluster_data = 0;
int meter_countdown = -1;
int meter_ready_countdown = -1;
std::map<unsigned, uint64_t> meter_tc, meter_te, meter_last;
unsigned meter_index_pending = 0;
int table_init_pulses = 0;

// Error sources and counter sources of the register file
constexpr unsigned kErrSources = 9;
constexpr unsigned kCounters = 32;
constexpr unsigned kCounterVectors = 11;

// Drive every idle input of the drained status at once
void set_drained(bool drained) {
  dut->rx_idle = drained;
  dut->fex_idle = drained;
  dut->dsp_drained = drained;
  dut->flk_idle = drained;
  dut->ord_idle = drained;
  dut->tx_idle = drained;
}

// Counter event vectors in the order of the ports
uint32_t *counter_vector(unsigned source) {
  uint32_t *vectors[kCounterVectors] = {
      &dut->rx_cnt_event,  &dut->pbuf_cnt_event, &dut->fex_cnt_event, &dut->dsp_cnt_event,
      &dut->fsc_cnt_event, &dut->flk_cnt_event,  &dut->cl_cnt_event,  &dut->fmo_cnt_event,
      &dut->tx_cnt_event,  &dut->hif_cnt_event,  &dut->age_cnt_event};
  return vectors[source];
}

void clear_counter_events() {
  for (unsigned source = 0; source < kCounterVectors; source++) *counter_vector(source) = 0;
  dut->mtr_cnt_ops = 0;
  dut->mtr_cnt_corrected = 0;
  dut->mtr_cnt_uncorrected = 0;
  dut->mtr_cnt_refused = 0;
}

void check(bool ok, const char *what, uint64_t seen = 0, uint64_t expected = 0) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL at cycle %llu: %s (seen 0x%llx, expected 0x%llx)\n",
                static_cast<unsigned long long>(cycle), what,
                static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
  }
}

void section(const char *name) { std::printf("-- %s (cycle %llu)\n", name,
                                             static_cast<unsigned long long>(cycle)); }

uint32_t wide_bits(const uint32_t *words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    value |= static_cast<uint64_t>((words[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return static_cast<uint32_t>(value);
}

unsigned store_key(unsigned engine, unsigned addr) { return (engine << 11) | addr; }

// Sample the window outputs ahead of a rising edge
void sample_models() {
  if (dut->csr_ucode_we) {
    ucode_writes.push_back({0, false, dut->csr_ucode_addr, dut->csr_ucode_wdata});
    ucode_store[dut->csr_ucode_addr] = dut->csr_ucode_wdata;
  }
  if (dut->csr_ucode_re && fex_answers) {
    fex_countdown = 3;
    fex_data = ucode_store.count(dut->csr_ucode_addr) ? ucode_store[dut->csr_ucode_addr] : 0;
  }
  if (dut->csr_imem_we) {
    imem_writes.push_back({dut->csr_imem_engine, dut->csr_imem_all != 0, dut->csr_imem_addr,
                           dut->csr_imem_wdata});
    for (unsigned engine = 0; engine < 16; engine++) {
      bool target = dut->csr_imem_all ? ((dut->cfg_quarantine >> engine) & 1u)
                                      : engine == dut->csr_imem_engine;
      if (target) imem_store[store_key(engine, dut->csr_imem_addr)] = dut->csr_imem_wdata;
    }
  }
  if (dut->csr_imem_re && cluster_answers) {
    cluster_countdown = 4;
    unsigned key = store_key(dut->csr_imem_engine, dut->csr_imem_addr);
    cluster_data = imem_store.count(key) ? imem_store[key] : 0;
  }
  if (dut->csr_dmem_we) {
    dmem_writes.push_back({dut->csr_dmem_engine, dut->csr_dmem_all != 0, dut->csr_dmem_addr,
                           dut->csr_dmem_wdata});
    for (unsigned engine = 0; engine < 16; engine++) {
      bool target = dut->csr_dmem_all ? ((dut->cfg_quarantine >> engine) & 1u)
                                      : engine == dut->csr_dmem_engine;
      if (target) dmem_store[store_key(engine, dut->csr_dmem_addr)] = dut->csr_dmem_wdata;
    }
  }
  if (dut->csr_dmem_re && cluster_answers) {
    cluster_countdown = 4;
    unsigned key = store_key(dut->csr_dmem_engine, dut->csr_dmem_addr);
    cluster_data = dmem_store.count(key) ? dmem_store[key] : 0;
  }
  if (dut->csr_mtr_valid && dut->csr_mtr_ready) {
    MeterCommand command{dut->csr_mtr_write != 0, dut->csr_mtr_aware != 0, dut->csr_mtr_index,
                         dut->csr_mtr_cir, dut->csr_mtr_cbs, dut->csr_mtr_ebs};
    meter_commands.push_back(command);
    if (command.write) {
      meter_tc[command.index] = static_cast<uint64_t>(command.cbs) << 16;
      meter_te[command.index] = static_cast<uint64_t>(command.ebs) << 16;
      meter_last[command.index] = 0;
    }
    meter_index_pending = command.index;
    meter_countdown = meter_answer_delay;
  }
  if (dut->csr_mtr_valid && !dut->csr_mtr_ready && meter_ready_countdown < 0) {
    meter_ready_countdown = 2;
  }
  if (dut->cfg_table_init_start) table_init_pulses++;
}

// Drive the model answers after a rising edge
void drive_models() {
  dut->fex_csr_rvalid = 0;
  dut->cl_csr_rvalid = 0;
  dut->mtr_csr_rvalid = 0;
  dut->csr_mtr_ready = 0;
  if (fex_countdown >= 0 && fex_countdown-- == 0) {
    dut->fex_csr_rvalid = 1;
    dut->fex_csr_rdata = fex_data;
  }
  if (cluster_countdown >= 0 && cluster_countdown-- == 0) {
    dut->cl_csr_rvalid = 1;
    dut->cl_csr_rdata = cluster_data;
  }
  if (meter_ready_countdown >= 0 && meter_ready_countdown-- == 0) {
    dut->csr_mtr_ready = 1;
  }
  if (meter_countdown >= 0 && meter_countdown-- == 0) {
    dut->mtr_csr_rvalid = 1;
    dut->mtr_csr_tc = meter_tc[meter_index_pending];
    dut->mtr_csr_te = meter_te[meter_index_pending];
    dut->mtr_csr_last = meter_last[meter_index_pending];
  }
}

void tick() {
  dut->clk = 0;
  dut->eval();
  sample_models();
  dut->clk = 1;
  dut->eval();
  drive_models();
  dut->clk = 0;
  dut->eval();
  cycle++;
  if (cycle > kCycleLimit) {
    std::printf("FAIL: cycle watchdog expired at %llu\n", static_cast<unsigned long long>(cycle));
    std::printf("%d passed, %d failed\n", passed, failed + 1);
    std::_Exit(1);
  }
}

void ticks(int count) {
  for (int index = 0; index < count; index++) tick();
}

uint32_t axi_write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF) {
  dut->s_axil_awaddr = addr;
  dut->s_axil_awvalid = 1;
  dut->s_axil_wdata = data;
  dut->s_axil_wstrb = strobe;
  dut->s_axil_wvalid = 1;
  dut->s_axil_bready = 1;
  for (;;) {
    dut->eval();
    bool aw_fire = dut->s_axil_awvalid && dut->s_axil_awready;
    bool w_fire = dut->s_axil_wvalid && dut->s_axil_wready;
    bool b_fire = dut->s_axil_bvalid && dut->s_axil_bready;
    uint32_t response = dut->s_axil_bresp;
    tick();
    if (aw_fire) dut->s_axil_awvalid = 0;
    if (w_fire) dut->s_axil_wvalid = 0;
    if (b_fire) {
      dut->s_axil_bready = 0;
      return response;
    }
  }
}

uint32_t axi_read(uint32_t addr, uint32_t *response = nullptr) {
  dut->s_axil_araddr = addr;
  dut->s_axil_arvalid = 1;
  dut->s_axil_rready = 1;
  for (;;) {
    dut->eval();
    bool ar_fire = dut->s_axil_arvalid && dut->s_axil_arready;
    bool r_fire = dut->s_axil_rvalid && dut->s_axil_rready;
    uint32_t data = dut->s_axil_rdata;
    uint32_t resp = dut->s_axil_rresp;
    tick();
    if (ar_fire) dut->s_axil_arvalid = 0;
    if (r_fire) {
      dut->s_axil_rready = 0;
      if (response) *response = resp;
      return data;
    }
  }
}

void expect_read(uint32_t addr, uint32_t expected, const char *what) {
  uint32_t response = 0;
  uint32_t data = axi_read(addr, &response);
  check(response == kOkay, what, response, kOkay);
  check(data == expected, what, data, expected);
}

void expect_write(uint32_t addr, uint32_t data, uint32_t expected_response, const char *what,
                  uint32_t strobe = 0xF) {
  uint32_t response = axi_write(addr, data, strobe);
  check(response == expected_response, what, response, expected_response);
}

// Raise one event on one source for a cycle
void pulse_event(unsigned source, unsigned code, unsigned unit, unsigned engine, unsigned thread,
                 unsigned seq, uint32_t addr, uint32_t syndrome) {
  dut->ev_valid = 1u << source;
  dut->ev_code = static_cast<uint64_t>(code) << (5 * source);
  dut->ev_unit = static_cast<uint64_t>(unit) << (4 * source);
  dut->ev_engine = static_cast<uint64_t>(engine) << (4 * source);
  dut->ev_thread = thread << (2 * source);
  for (int word = 0; word < 3; word++) dut->ev_seq[word] = 0;
  for (unsigned word = 0; word < kErrSources; word++) {
    dut->ev_addr[word] = 0;
    dut->ev_syndrome[word] = 0;
  }
  unsigned seq_lsb = 9 * source;
  dut->ev_seq[seq_lsb / 32] |= seq << (seq_lsb % 32);
  if (seq_lsb % 32 > 23) dut->ev_seq[seq_lsb / 32 + 1] |= seq >> (32 - seq_lsb % 32);
  dut->ev_addr[source] = addr;
  dut->ev_syndrome[source] = syndrome;
  tick();
  dut->ev_valid = 0;
}

void test_reset_access() {
  section("access in the first cycle after reset");
  dut->rst_n = 0;
  dut->s_axil_araddr = 0x00000;
  dut->s_axil_arvalid = 1;
  dut->s_axil_rready = 1;
  bool quiet = true;
  for (int index = 0; index < 6; index++) {
    dut->eval();
    quiet = quiet && !dut->s_axil_arready && !dut->s_axil_awready && !dut->s_axil_wready &&
            !dut->s_axil_rvalid && !dut->s_axil_bvalid && !dut->irq;
    tick();
  }
  check(quiet, "ready and valid low in reset");

  // Check that every load-window request is idle and cleared in reset
  const bool windows_clear = !dut->csr_ucode_we && !dut->csr_ucode_re && !dut->csr_imem_we &&
                             !dut->csr_imem_re && !dut->csr_imem_all && dut->csr_imem_engine == 0 &&
                             dut->csr_imem_addr == 0 && dut->csr_imem_wdata == 0 &&
                             !dut->csr_dmem_we && !dut->csr_dmem_re && !dut->csr_dmem_all &&
                             dut->csr_dmem_engine == 0 && dut->csr_dmem_addr == 0 &&
                             dut->csr_dmem_wdata == 0;
  check(windows_clear, "load-window outputs zero in reset");
  dut->rst_n = 1;
  dut->eval();
  check(dut->s_axil_arready, "arready in the first cycle after reset");
  tick();
  dut->s_axil_arvalid = 0;
  int waited = 0;
  while (!dut->s_axil_rvalid && waited < 20) {
    tick();
    waited++;
  }
  check(dut->s_axil_rvalid && dut->s_axil_rdata == 0x4B4E0100, "ID read from reset",
        dut->s_axil_rdata, 0x4B4E0100);
  tick();
  dut->s_axil_rready = 0;
}

void test_reset_values() {
  section("reset values");
  for (const Reg &reg : kRwRegs) expect_read(reg.addr, reg.reset, reg.name);
  for (const Reg &reg : kOtherResets) expect_read(reg.addr, reg.reset, reg.name);
  for (unsigned index = 0; index < 32; index++) expect_read(0x01000 + 4 * index, 0, "COUNTER");
  for (unsigned index = 0; index < 8; index++) expect_read(0x00040 + 4 * index, 0, "AGE_TIMEOUT");
  for (unsigned index = 0; index < 16; index++) expect_read(0x00080 + 4 * index, 0, "DISPATCH");
  check(!dut->cfg_rx_enable && dut->cfg_quarantine == 0xFFFF && dut->cfg_watchdog == 256 &&
            dut->cfg_min_frame == 60 && dut->cfg_max_frame == 9216 &&
            dut->cfg_scrub_ctrl == 0x00000100 && dut->cfg_age_ctrl == 0,
        "configuration outputs at reset");
}

void test_read_write() {
  section("read and write");
  const uint32_t patterns[] = {0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A};
  for (const Reg &reg : kRwRegs) {
    for (uint32_t pattern : patterns) {
      expect_write(reg.addr, pattern, kOkay, reg.name);
      expect_read(reg.addr, pattern & reg.mask, reg.name);
    }
  }
  for (const Reg &reg : kRwRegs) expect_write(reg.addr, reg.reset, kOkay, reg.name);

  // Check the configuration wires against the registers
  expect_write(0x00014, 0x89ABCDEF, kOkay, "SEED_LO");
  expect_write(0x00018, 0x01234567, kOkay, "SEED_HI");
  expect_write(0x0001C, 0x12345678, kOkay, "BUCKET_BASE_LO");
  expect_write(0x00020, 0x000000AB, kOkay, "BUCKET_BASE_HI");
  expect_write(0x00024, 0xFEDCBA98, kOkay, "ENTRY_BASE_LO");
  expect_write(0x00028, 0x000000CD, kOkay, "ENTRY_BASE_HI");
  expect_write(0x0002C, 19, kOkay, "BUCKET_LOG2");
  expect_write(0x00038, 0x80001234, kOkay, "AGE_CTRL");
  expect_write(0x00040 + 4 * 3, 0xCAFEF00D, kOkay, "AGE_TIMEOUT3");
  expect_write(0x00080 + 4 * 9, 0x1FFC, kOkay, "DISPATCH9");
  expect_write(0x000C0, 0xFFFFFFFF, kOkay, "MAL_ACTION_LO");
  expect_write(0x000C4, 0x12345678, kOkay, "MAL_ACTION_HI");
  expect_write(0x00004, 0x3, kOkay, "CTRL");
  expect_read(0x00004, 0x3, "CTRL reads back enables");
  ticks(2);
  check(dut->cfg_seed == 0x0123456789ABCDEFull, "cfg_seed", dut->cfg_seed, 0x0123456789ABCDEFull);
  check(dut->cfg_bucket_base == 0xAB12345640ull, "cfg_bucket_base", dut->cfg_bucket_base,
        0xAB12345640ull);
  check(dut->cfg_entry_base == 0xCDFEDCBA80ull, "cfg_entry_base", dut->cfg_entry_base,
        0xCDFEDCBA80ull);
  check(dut->cfg_bucket_log2 == 19, "cfg_bucket_log2", dut->cfg_bucket_log2, 19);
  check(dut->cfg_age_ctrl == 0x80001234, "cfg_age_ctrl", dut->cfg_age_ctrl, 0x80001234);
  check(wide_bits(dut->cfg_age_timeout.data(), 96, 32) == 0xCAFEF00D, "cfg_age_timeout[3]",
        wide_bits(dut->cfg_age_timeout.data(), 96, 32), 0xCAFEF00D);
  check(wide_bits(dut->cfg_dispatch.data(), 9 * 13, 13) == 0x1FFC, "cfg_dispatch[9]",
        wide_bits(dut->cfg_dispatch.data(), 9 * 13, 13), 0x1FFC);
  check(dut->cfg_mal_action == 0x12345678FFFFFFFCull, "cfg_mal_action (code 0 stays 0)",
        dut->cfg_mal_action, 0x12345678FFFFFFFCull);
  check(dut->cfg_rx_enable && dut->cfg_auto_insert, "cfg_rx_enable and cfg_auto_insert");
  expect_write(KN_REG_SCRUB_CTRL, 0x7F00ABCD, kOkay, "SCRUB_CTRL");
  ticks(2);
  check(dut->cfg_scrub_ctrl == 0x0000ABCD, "cfg_scrub_ctrl", dut->cfg_scrub_ctrl, 0x0000ABCD);
  expect_write(KN_REG_SCRUB_CTRL, KN_SCRUB_CTRL_RESET, kOkay, "SCRUB_CTRL back to reset");
  expect_write(0x00004, 0x0, kOkay, "CTRL");

  // Writes to read-only registers are ignored
  expect_write(0x00000, 0x12345678, kOkay, "write to ID");
  expect_read(0x00000, 0x4B4E0100, "ID unchanged");
  expect_write(0x01000, 0x12345678, kOkay, "write to COUNTER0");
  expect_read(0x01000, 0, "COUNTER0 unchanged");
  expect_write(0x02008, 0x12345678, kOkay, "write to LOG_COUNT");
  expect_read(0x02008, 0, "LOG_COUNT unchanged");
}

// Drive the free-count inputs, with the thread count taken from the idle vector
void set_free_counts(const uint32_t *values, uint64_t idle) {
  dut->pbuf_free_count = values[0];
  dut->dsp_free_contexts = values[1];
  dut->dsp_free_locks = values[2];
  dut->flk_free_slots = values[3];
  dut->cl_dsp_idle = idle;
  dut->ord_free_slots = values[5];
}

void set_full_counts() {
  uint32_t full[6];
  for (unsigned index = 0; index < 6; index++) full[index] = kFreeCounts[index].full;
  set_free_counts(full, ~uint64_t{0});
}

void test_free_counts() {
  section("free counts");
  std::mt19937_64 random(2026);

  // Random counts and idle vectors, read back after the sampling stages
  for (unsigned round = 0; round < 40; round++) {
    uint32_t values[6];
    for (unsigned index = 0; index < 6; index++) {
      const uint32_t limit = kFreeCounts[index].full;
      values[index] = round == 0 ? 0 : round == 1 ? limit : static_cast<uint32_t>(random() % (limit + 1));
    }
    uint64_t idle = round == 0 ? 0 : round == 1 ? ~uint64_t{0} : random() & random();
    if (round == 2) idle = uint64_t{1} << 63;
    if (round == 3) idle = 0x00000000000000FFull;
    values[4] = static_cast<uint32_t>(__builtin_popcountll(idle));
    set_free_counts(values, idle);
    ticks(4);
    for (unsigned index = 0; index < 6; index++) expect_read(kFreeCounts[index].addr, values[index], kFreeCounts[index].name);
  }

  // The registers follow the inputs between reads, and ignore writes
  uint32_t values[6] = {1000, 17, 250, 3, 0, 400};
  const uint64_t idle = 0x0F0F00000000F0F1ull;
  values[4] = static_cast<uint32_t>(__builtin_popcountll(idle));
  set_free_counts(values, idle);
  ticks(4);
  for (unsigned index = 0; index < 6; index++) {
    expect_write(kFreeCounts[index].addr, 0xFFFFFFFF, kOkay, "write to a free count");
    expect_read(kFreeCounts[index].addr, values[index], kFreeCounts[index].name);
  }

  // A count changes every cycle, and a read returns a value from the last few cycles
  unsigned recent = 0;
  for (unsigned read = 0; read < 20; read++) {
    std::vector<uint32_t> history;
    uint32_t data = 0;
    dut->s_axil_araddr = KN_REG_FREE_CELLS;
    dut->s_axil_arvalid = 1;
    dut->s_axil_rready = 1;
    for (unsigned wait = 0; wait < 20; wait++) {
      const uint32_t value = static_cast<uint32_t>(random() % 2049);
      dut->pbuf_free_count = value;
      history.push_back(value);
      dut->eval();
      const bool ar_fire = dut->s_axil_arvalid && dut->s_axil_arready;
      const bool r_fire = dut->s_axil_rvalid && dut->s_axil_rready;
      data = dut->s_axil_rdata;
      tick();
      if (ar_fire) dut->s_axil_arvalid = 0;
      if (r_fire) break;
    }
    dut->s_axil_rready = 0;
    bool found = false;
    for (size_t back = 1; back <= 5 && back <= history.size(); back++) found |= history[history.size() - back] == data;
    recent += found;
  }
  check(recent == 20, "FREE_CELLS reads a value of the last five cycles", recent, 20);
  set_full_counts();
  ticks(4);
}

void test_slverr() {
  section("SLVERR cases");
  for (uint32_t addr : kUnmapped) {
    uint32_t response = 0;
    uint32_t data = axi_read(addr, &response);
    check(response == kSlverr, "unmapped read", addr, kSlverr);
    check(data == 0, "unmapped read data", data, 0);
    expect_write(addr, 0xFFFFFFFF, kSlverr, "unmapped write");
  }
  const uint32_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0x8, 0xE};
  for (uint32_t strobe : strobes) {
    expect_write(0x00010, 0x1234, kSlverr, "partial strobe", strobe);
    expect_read(0x00010, 256, "WATCHDOG unchanged after partial strobe");
  }
}

// Offer a write and a read together, with the write data delayed by some cycles
void write_read_together(uint32_t value, int data_delay) {
  dut->s_axil_awaddr = 0x00014;
  dut->s_axil_wdata = value;
  dut->s_axil_wstrb = 0xF;
  dut->s_axil_araddr = 0x00014;
  dut->s_axil_awvalid = 1;
  dut->s_axil_wvalid = data_delay == 0;
  dut->s_axil_arvalid = 1;
  dut->s_axil_bready = 1;
  dut->s_axil_rready = 1;
  uint64_t start = cycle;
  uint64_t b_cycle = 0;
  uint64_t r_cycle = 0;
  uint32_t read_data = 0;
  bool data_sent = false;
  while (!b_cycle || !r_cycle) {
    if (!data_sent && cycle - start >= static_cast<uint64_t>(data_delay)) dut->s_axil_wvalid = 1;
    dut->eval();
    bool aw_fire = dut->s_axil_awvalid && dut->s_axil_awready;
    bool w_fire = dut->s_axil_wvalid && dut->s_axil_wready;
    bool ar_fire = dut->s_axil_arvalid && dut->s_axil_arready;
    if (dut->s_axil_bvalid && !b_cycle) b_cycle = cycle;
    if (dut->s_axil_rvalid && !r_cycle) {
      r_cycle = cycle;
      read_data = dut->s_axil_rdata;
    }
    tick();
    if (aw_fire) dut->s_axil_awvalid = 0;
    if (w_fire) {
      dut->s_axil_wvalid = 0;
      data_sent = true;
    }
    if (ar_fire) dut->s_axil_arvalid = 0;
  }
  dut->s_axil_bready = 0;
  dut->s_axil_rready = 0;
  check(b_cycle < r_cycle, "write answered before read", b_cycle, r_cycle);
  check(read_data == value, "read sees the write", read_data, value);
}

void test_write_first() {
  section("write first when both arrive together");
  write_read_together(0x600DF00D, 0);
  write_read_together(0x0BADCAFE, 1);
  write_read_together(0x12345678, 5);
  expect_write(0x00014, 0, kOkay, "SEED_LO");
}

// Count every raised bit of every source, as the counter list of the interface specification
// defines them. PUNT_FRAMES counts frames that reach the host, so transmit's own punt bit is
// not counted.
std::array<uint64_t, kCounters> expected_counts{};

void raise_counter_events(std::mt19937 &random, unsigned density) {
  for (unsigned source = 0; source < kCounterVectors; source++) {
    uint32_t vector = 0;
    for (unsigned bit = 0; bit < kCounters; bit++) {
      if (random() % 100 < density) vector |= 1u << bit;
    }
    *counter_vector(source) = vector;
    for (unsigned bit = 0; bit < kCounters; bit++) {
      bool punt_from_tx = source == 8 && bit == KN_CNT_PUNT_FRAMES;
      if (((vector >> bit) & 1u) && !punt_from_tx) expected_counts[bit]++;
    }
  }
  dut->mtr_cnt_ops = random() % 100 < density;
  dut->mtr_cnt_corrected = random() % 100 < density;
  dut->mtr_cnt_uncorrected = random() % 100 < density;
  dut->mtr_cnt_refused = random() % 100 < density;
  expected_counts[KN_CNT_METER_OPS] += dut->mtr_cnt_ops;
  expected_counts[KN_CNT_ECC_CORRECTED] += dut->mtr_cnt_corrected;
  expected_counts[KN_CNT_ECC_UNCORRECTED] += dut->mtr_cnt_uncorrected;
  expected_counts[KN_CNT_METER_REFUSED] += dut->mtr_cnt_refused;
}

void expect_counters(const char *what) {
  for (unsigned index = 0; index < kCounters; index++) {
    expect_read(KN_REG_COUNTERS + 4 * index, static_cast<uint32_t>(expected_counts[index]), what);
  }
}

void test_counters() {
  section("counters, one source at a time");
  clear_counter_events();
  for (unsigned index = 0; index < kCounters; index++) {
    for (unsigned repeat = 0; repeat <= index % 5; repeat++) {
      dut->rx_cnt_event = 1u << index;
      expected_counts[index]++;
      tick();
    }
  }
  dut->rx_cnt_event = 0xFFFFFFFF;
  ticks(3);
  for (unsigned index = 0; index < kCounters; index++) expected_counts[index] += 3;
  dut->rx_cnt_event = 0;
  ticks(4);
  expect_counters("COUNTER value");

  section("counters, every source raising every counter in one cycle");
  for (unsigned source = 0; source < kCounterVectors; source++) *counter_vector(source) = 0xFFFFFFFF;
  dut->mtr_cnt_ops = 1;
  dut->mtr_cnt_corrected = 1;
  dut->mtr_cnt_uncorrected = 1;
  dut->mtr_cnt_refused = 1;
  const unsigned burst = 200;
  ticks(burst);
  for (unsigned index = 0; index < kCounters; index++) {
    unsigned sources = kCounterVectors;
    if (index == KN_CNT_PUNT_FRAMES) sources--;
    if (index == KN_CNT_METER_OPS || index == KN_CNT_ECC_CORRECTED ||
        index == KN_CNT_ECC_UNCORRECTED || index == KN_CNT_METER_REFUSED) {
      sources++;
    }
    expected_counts[index] += uint64_t(sources) * burst;
  }
  clear_counter_events();
  ticks(4);
  expect_counters("COUNTER after a burst from every source");

  section("counters, random events from every source");
  std::mt19937 random(4242);
  const unsigned densities[] = {5, 50, 95};
  for (unsigned density : densities) {
    for (unsigned cycle_index = 0; cycle_index < 3000; cycle_index++) {
      raise_counter_events(random, density);
      tick();
    }
    clear_counter_events();
    ticks(4);
    expect_counters("COUNTER after random events");
  }

  // Hold events on every source while the bus reads, so each cycle of the read counts
  for (unsigned read_index = 0; read_index < 20; read_index++) {
    std::array<uint64_t, kCounters> before = expected_counts;
    raise_counter_events(random, 50);
    std::array<uint64_t, kCounters> per_cycle{};
    for (unsigned index = 0; index < kCounters; index++) {
      per_cycle[index] = expected_counts[index] - before[index];
    }
    uint64_t start = cycle;
    axi_read(KN_REG_COUNTERS + 4 * (read_index % kCounters));
    uint64_t held = cycle - start;
    for (unsigned index = 0; index < kCounters; index++) {
      expected_counts[index] = before[index] + per_cycle[index] * held;
    }
  }
  clear_counter_events();
  ticks(4);
  expect_counters("COUNTER after events under reads");
}

void test_status_and_table_init() {
  section("status and table initialization");
  dut->status_init_done = 1;
  dut->status_rx_enable = 1;
  ticks(3);
  expect_read(0x00008, 0x9, "STATUS follows its inputs");

  // Refused while receive is enabled or the block is not drained
  table_init_pulses = 0;
  dut->status_rx_enable = 0;
  set_drained(false);
  ticks(3);
  expect_write(0x00004, 0x4, kOkay, "TABLE_INIT while not drained");

  // Each idle input alone holds DRAINED low
  uint8_t *idles[] = {&dut->rx_idle,  &dut->fex_idle, &dut->dsp_drained,
                      &dut->flk_idle, &dut->ord_idle, &dut->tx_idle};
  for (uint8_t *idle : idles) {
    set_drained(true);
    *idle = 0;
    ticks(3);
    expect_read(0x00008, 0x1, "DRAINED low while one unit is busy");
  }
  set_drained(true);
  dut->age_busy = 1;
  ticks(3);
  expect_read(0x00008, 0x11, "AGE_BUSY set and DRAINED low during an age check");
  dut->age_busy = 0;
  ticks(3);
  expect_read(0x00008, 0x3, "DRAINED once every unit is idle");
  expect_write(0x00004, 0x5, kOkay, "TABLE_INIT with RX_ENABLE");
  expect_write(0x00004, 0x1, kOkay, "RX_ENABLE");
  expect_write(0x00004, 0x4, kOkay, "TABLE_INIT while receive enabled");
  ticks(4);
  check(table_init_pulses == 0, "no start while refused", table_init_pulses, 0);
  expect_write(0x00004, 0x0, kOkay, "RX_ENABLE off");
  dut->status_rx_enable = 1;
  ticks(3);
  expect_write(0x00004, 0x4, kOkay, "TABLE_INIT while receive still sees enable");
  ticks(4);
  check(table_init_pulses == 0, "no start while receive still enabled", table_init_pulses, 0);
  dut->status_rx_enable = 0;
  ticks(3);

  // Refused while an age check is in flight
  dut->age_busy = 1;
  ticks(3);
  expect_write(0x00004, 0x4, kOkay, "TABLE_INIT during an age check");
  ticks(4);
  check(table_init_pulses == 0, "no start during an age check", table_init_pulses, 0);
  dut->age_busy = 0;
  ticks(3);

  // Accepted
  expect_write(0x00004, 0x4, kOkay, "TABLE_INIT accepted");
  ticks(2);
  check(table_init_pulses == 1, "one start pulse", table_init_pulses, 1);
  expect_read(0x00004, 0x0, "TABLE_INIT reads as 0");
  expect_read(0x00008, 0x7, "TABLE_INIT_BUSY before the unit reports");
  check(dut->csr_table_init_busy, "csr_table_init_busy with the start");
  dut->flk_init_busy = 1;
  ticks(10);
  dut->mtr_init_busy = 1;
  ticks(10);
  dut->flk_init_busy = 0;
  ticks(10);
  expect_read(0x00008, 0x7, "TABLE_INIT_BUSY while running");
  check(dut->csr_table_init_busy, "csr_table_init_busy while running");
  expect_read(0x02000, 0x0, "no cause while running");
  dut->mtr_init_busy = 0;
  ticks(5);
  expect_read(0x00008, 0x3, "TABLE_INIT_BUSY clear");
  check(!dut->csr_table_init_busy, "csr_table_init_busy clear");
  expect_read(0x02000, 0x20, "cause bit 5 when done");
  expect_write(0x02000, 0x20, kOkay, "clear cause bit 5");
  expect_read(0x02000, 0x0, "cause bit 5 cleared");
}

void test_ucode_window() {
  section("microcode window");
  ucode_writes.clear();
  expect_write(0x04000 + 4 * 5, 0xDEADBEEF, kOkay, "ucode write while disabled");
  ticks(2);
  check(ucode_writes.size() == 1 && ucode_writes[0].addr == 5 &&
            ucode_writes[0].data == 0xDEADBEEF,
        "ucode write pulse", ucode_writes.size(), 1);
  expect_read(0x04000 + 4 * 5, 0xDEADBEEF, "ucode read back");
  expect_write(0x04000 + 4 * 63, 0x13579BDF, kOkay, "last ucode word");
  expect_read(0x04000 + 4 * 63, 0x13579BDF, "last ucode word read back");
  expect_write(0x00004, 0x1, kOkay, "RX_ENABLE");
  ucode_writes.clear();
  expect_write(0x04000 + 4 * 6, 0x1, kSlverr, "ucode write while enabled");
  ticks(2);
  check(ucode_writes.empty(), "no ucode write while enabled", ucode_writes.size(), 0);
  expect_read(0x04000 + 4 * 5, 0xDEADBEEF, "ucode read while enabled");
  expect_write(0x00004, 0x0, kOkay, "RX_ENABLE off");
}

void test_imem_dmem_windows() {
  section("imem and dmem windows");
  expect_write(0x0000C, 0xFFF7, kOkay, "engine 3 in service");
  imem_writes.clear();
  expect_write(0x20000 + 0x2000 * 3 + 0x40, 0x11111111, kSlverr, "imem write to engine in service");
  expect_write(0x20000 + 0x2000 * 4 + 0x1FFC, 0x22222222, kOkay, "imem write to quarantined");
  expect_write(0x40000 + 0x10, 0x33333333, kSlverr, "imem broadcast with engine in service");
  ticks(2);
  check(imem_writes.size() == 1, "one imem write", imem_writes.size(), 1);
  if (imem_writes.size() == 1) {
    check(imem_writes[0].engine == 4 && !imem_writes[0].all && imem_writes[0].addr == 0x7FF &&
              imem_writes[0].data == 0x22222222,
          "imem write fields", imem_writes[0].addr, 0x7FF);
  }
  expect_read(0x20000 + 0x2000 * 4 + 0x1FFC, 0x22222222, "imem read back");
  imem_store[store_key(3, 0x10)] = 0x44444444;
  expect_read(0x20000 + 0x2000 * 3 + 0x40, 0x44444444, "imem read of engine in service");

  dmem_writes.clear();
  expect_write(0x80000 + 0x2000 * 3 + 0x800 * 1 + 0x10, 0x1, kSlverr, "dmem write in service");
  expect_write(0xA0000 + 0x20, 0x2, kSlverr, "dmem broadcast with engine in service");
  expect_write(0x80000 + 0x2000 * 2 + 0x800 * 1 + 0x10, 0x55555555, kOkay, "dmem write");
  ticks(2);
  check(dmem_writes.size() == 1, "one dmem write", dmem_writes.size(), 1);
  if (dmem_writes.size() == 1) {
    check(dmem_writes[0].engine == 2 && !dmem_writes[0].all &&
              dmem_writes[0].addr == ((1u << 9) | 4u) && dmem_writes[0].data == 0x55555555,
          "dmem write fields", dmem_writes[0].addr, (1u << 9) | 4u);
  }
  expect_read(0x80000 + 0x2000 * 2 + 0x800 * 1 + 0x10, 0x55555555, "dmem read back");

  // Broadcasts once every engine is quarantined
  expect_write(0x0000C, 0xFFFF, kOkay, "all quarantined");
  imem_writes.clear();
  dmem_writes.clear();
  expect_write(0x40000 + 0x1FFC, 0x66666666, kOkay, "imem broadcast");
  expect_write(0xA0000 + 0x7FC, 0x77777777, kOkay, "dmem broadcast");
  ticks(2);
  check(imem_writes.size() == 1 && imem_writes[0].all && imem_writes[0].addr == 0x7FF,
        "imem broadcast pulse", imem_writes.size(), 1);
  check(dmem_writes.size() == 4, "dmem broadcast reaches four threads", dmem_writes.size(), 4);
  for (unsigned thread = 0; thread < dmem_writes.size() && thread < 4; thread++) {
    check(dmem_writes[thread].all && dmem_writes[thread].addr == ((thread << 9) | 0x1FFu) &&
              dmem_writes[thread].data == 0x77777777,
          "dmem broadcast thread", dmem_writes[thread].addr, (thread << 9) | 0x1FFu);
  }
  expect_read(0x80000 + 0x2000 * 15 + 0x800 * 3 + 0x7FC, 0x77777777, "dmem broadcast read back");
  expect_read(0x20000 + 0x2000 * 9 + 0x1FFC, 0x66666666, "imem broadcast read back");
}

void test_timeout() {
  section("window read timeout");
  cluster_answers = false;
  uint64_t start = cycle;
  uint32_t response = 0;
  uint32_t data = axi_read(0x20000 + 0x10, &response);
  uint64_t taken = cycle - start;
  check(response == kSlverr, "timed-out read answers SLVERR", response, kSlverr);
  check(data == 0, "timed-out read data", data, 0);
  check(taken >= kTimeoutCycles && taken < kTimeoutCycles + 20, "timeout length", taken,
        kTimeoutCycles);
  cluster_answers = true;
  expect_read(0x00000, 0x4B4E0100, "bus usable after timeout");
}

void test_meter_window() {
  section("meter window");
  meter_commands.clear();
  expect_write(0x00100, 0x1234, kOkay, "MTR_INDEX");
  expect_write(0x00104, 8192, kOkay, "MTR_CIR");
  expect_write(0x00108, 1500, kOkay, "MTR_CBS");
  expect_write(0x0010C, 3000, kOkay, "MTR_EBS");
  expect_write(0x00114, 0x00012345, kOkay, "MTR_TC_LO before configure");
  meter_answer_delay = 40;
  expect_write(0x00110, 0x5, kOkay, "configure color-aware");
  uint32_t command = axi_read(0x00110);
  check((command >> 31) == 1, "MTR_CMD busy after a command", command, 0x80000005);
  expect_write(0x00100, 0x1, kSlverr, "MTR_INDEX while busy");
  expect_write(0x00110, 0x2, kSlverr, "MTR_CMD while busy");
  int polls = 0;
  while ((axi_read(0x00110) >> 31) && polls < 100) polls++;
  check(polls < 100, "MTR_CMD busy clears", polls, 0);
  check(meter_commands.size() == 1, "one meter command", meter_commands.size(), 1);
  if (meter_commands.size() == 1) {
    const MeterCommand &first = meter_commands[0];
    check(first.write && first.aware && first.index == 0x1234 && first.cir == 8192 &&
              first.cbs == 1500 && first.ebs == 3000,
          "meter configure fields", first.index, 0x1234);
  }
  expect_read(0x00100, 0x1234, "MTR_INDEX kept");
  expect_read(0x00114, 0x00012345, "configure leaves MTR_TC_LO");
  meter_answer_delay = 3;
  expect_write(0x00110, 0x2, kOkay, "read meter");
  polls = 0;
  while ((axi_read(0x00110) >> 31) && polls < 100) polls++;
  check(meter_commands.size() == 2 && !meter_commands[1].write, "meter read command",
        meter_commands.size(), 2);
  uint64_t tc = 1500ull << 16;
  uint64_t te = 3000ull << 16;
  expect_read(0x00114, static_cast<uint32_t>(tc), "MTR_TC_LO");
  expect_read(0x00118, static_cast<uint32_t>(tc >> 32), "MTR_TC_HI");
  expect_read(0x0011C, static_cast<uint32_t>(te), "MTR_TE_LO");
  expect_read(0x00120, static_cast<uint32_t>(te >> 32), "MTR_TE_HI");
  expect_read(0x00124, 0, "MTR_LAST_LO");
  expect_read(0x00128, 0, "MTR_LAST_HI");
  expect_read(0x00110, 0x2, "MTR_CMD idle");
}

void test_errors_and_interrupt() {
  section("quarantine, ENG_FAILED, causes and log");
  expect_write(0x0000C, 0x0000, kOkay, "release every engine");
  expect_write(0x02004, 0x04, kOkay, "enable parity interrupt");
  check(!dut->irq, "irq low");
  pulse_event(3, 2, 6, 5, 2, 0x1AB, 0x00001234, 0x00000001);
  ticks(4);
  expect_read(0x0000C, 0x0020, "QUARANTINE bit 5 set by parity");
  expect_read(0x0003C, 0x0020, "ENG_FAILED bit 5 set by parity");
  expect_read(0x02000, 0x05, "causes log and parity");
  check(dut->irq, "irq high");
  expect_read(0x02008, 1, "LOG_COUNT");
  expect_read(0x0200C, 2u | (6u << 8) | (5u << 16) | (2u << 20), "LOG_DATA word 0");
  expect_read(0x02010, 0x1AB, "LOG_DATA word 1");
  expect_read(0x02014, 0x00001234, "LOG_DATA word 2");
  expect_read(0x02018, 0x00000001, "LOG_DATA word 3");

  // Write one to clear
  expect_write(0x02000, 0x04, kOkay, "clear parity cause");
  ticks(2);
  expect_read(0x02000, 0x01, "parity cause cleared, log cause kept");
  check(!dut->irq, "irq low after clear");
  expect_write(0x0003C, 0x0020, kOkay, "clear ENG_FAILED bit 5");
  expect_read(0x0003C, 0, "ENG_FAILED cleared");
  expect_read(0x0000C, 0x0020, "QUARANTINE kept");
  expect_write(0x02000, 0x01, kOkay, "clear log cause while not empty");
  expect_read(0x02000, 0x01, "log cause stays while the log holds entries");
  expect_write(0x0201C, 0, kOkay, "LOG_POP");
  expect_read(0x02008, 0, "LOG_COUNT after pop");
  expect_read(0x0200C, 0, "LOG_DATA of empty log");
  expect_write(0x02000, 0x01, kOkay, "clear log cause");
  expect_read(0x02000, 0x00, "log cause cleared once empty");
  expect_write(0x0201C, 0, kOkay, "LOG_POP of empty log");
  expect_read(0x02008, 0, "LOG_COUNT stays 0");

  // A clear that meets a new event leaves the bit set
  dut->ev_valid = 0;
  dut->ev_code = 0;
  for (unsigned source = 0; source < kErrSources; source++) dut->ev_code |= 3ull << (5 * source);
  dut->ev_valid = 0x01;
  uint32_t response = axi_write(0x02000, 0x08);
  dut->ev_valid = 0;
  check(response == kOkay, "clear under events", response, kOkay);
  ticks(2);
  uint32_t causes = axi_read(0x02000);
  check(causes & 0x08, "thread fault cause stays set", causes, 0x08);
  expect_write(0x02000, 0x7F, kOkay, "clear all causes");
  while (axi_read(0x02008) != 0) axi_write(0x0201C, 0);
  expect_write(0x02000, 0x7F, kOkay, "clear all causes");
  expect_read(0x02000, 0x00, "no causes");

  // One event on every source in one cycle
  dut->ev_valid = (1u << kErrSources) - 1;
  dut->ev_code = 0;
  tick();
  dut->ev_valid = 0;
  ticks(12);
  expect_read(0x02008, kErrSources, "burst of one event per source logged");
  expect_read(0x02000, 0x01, "burst lost nothing");
  while (axi_read(0x02008) != 0) axi_write(0x0201C, 0);

  // Overflow
  for (unsigned index = 0; index < 40; index++) {
    pulse_event(index % kErrSources, 0, 4, 0, 0, index, index, 0);
    ticks(1);
  }
  ticks(8);
  expect_read(0x02008, 32, "log holds 32 entries");
  uint32_t overflow = axi_read(0x02000);
  check(overflow & 0x40, "overflow cause", overflow, 0x41);
  expect_read(0x02014, 0, "oldest entry kept");
  unsigned pops = 0;
  while (axi_read(0x02008) != 0 && pops < 40) {
    axi_write(0x0201C, 0);
    pops++;
  }
  check(pops == 32, "32 entries popped", pops, 32);
  expect_write(0x0000C, 0xFFFF, kOkay, "quarantine every engine");
}

void test_log_every_source() {
  section("every field of every source reaches the log");
  expect_write(KN_REG_IRQ_CAUSE, 0x7F, kOkay, "clear all causes");
  for (unsigned source = 0; source < kErrSources; source++) {
    const unsigned code = KN_EV_TX_ABORT + source % 3;
    const unsigned unit = (source * 5 + 1) & 0xF;
    const unsigned engine = (source * 7 + 3) & 0xF;
    const unsigned thread = (source + 1) & 0x3;
    const unsigned seq = (0x155 + source * 37) & 0x1FF;
    const uint32_t addr = 0xA5000000u | (source << 8) | source;
    const uint32_t syndrome = 0x3C000000u | (source << 12);
    pulse_event(source, code, unit, engine, thread, seq, addr, syndrome);
    ticks(4);
    expect_read(KN_REG_LOG_COUNT, 1, "one entry");
    expect_read(KN_REG_LOG_DATA, code | (unit << 8) | (engine << 16) | (thread << 20),
                "word 0 of the source");
    expect_read(KN_REG_LOG_DATA + 4, seq, "sequence number of the source");
    expect_read(KN_REG_LOG_DATA + 8, addr, "address of the source");
    expect_read(KN_REG_LOG_DATA + 12, syndrome, "syndrome of the source");
    expect_write(KN_REG_LOG_POP, 0, kOkay, "LOG_POP");
  }
  expect_read(KN_REG_LOG_COUNT, 0, "log empty");
  expect_read(KN_REG_IRQ_CAUSE, 0x01, "only the log cause from codes 8 to 10");
  expect_write(KN_REG_IRQ_CAUSE, 0x7F, kOkay, "clear all causes");
}

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(11);
  context->commandArgs(argc, argv);
  dut = std::make_unique<Vkn_csr_smoke_top>(context.get());
  // Start from random state and give reset a falling edge
  dut->s_axil_awvalid = 0;
  dut->s_axil_wvalid = 0;
  dut->s_axil_arvalid = 0;
  dut->s_axil_bready = 0;
  dut->s_axil_rready = 0;
  dut->status_init_done = 0;
  set_drained(false);
  dut->age_busy = 0;
  dut->flk_init_busy = 0;
  dut->mtr_init_busy = 0;
  dut->status_rx_enable = 0;
  clear_counter_events();
  dut->hif_queue_status = 0;
  dut->fex_csr_rvalid = 0;
  dut->cl_csr_rvalid = 0;
  dut->csr_mtr_ready = 0;
  dut->mtr_csr_rvalid = 0;
  dut->ev_valid = 0;
  set_full_counts();
  dut->clk = 0;
  dut->rst_n = 1;
  dut->eval();
  dut->rst_n = 0;
  dut->eval();

  test_reset_access();
  test_reset_values();
  test_read_write();
  test_slverr();
  test_write_first();
  test_counters();
  test_status_and_table_init();
  test_ucode_window();
  test_imem_dmem_windows();
  test_timeout();
  test_meter_window();
  test_errors_and_interrupt();
  test_log_every_source();
  test_free_counts();

  dut->final();
  kn_coverage_write(context.get());
  dut.reset();
  context.reset();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
