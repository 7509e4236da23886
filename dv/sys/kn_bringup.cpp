// Block bring-up through the register port
#include "kn_bringup.h"

#include "kn_regs.h"
#include "kn_ucode.h"

namespace kn {
namespace sys {

namespace {

constexpr unsigned kOkay = 0;

bool write_all(RegisterPort &port, uint32_t address, uint32_t data, std::string *error) {
  const unsigned resp = port.write(address, data);
  if (resp == kOkay) return true;
  char text[80];
  std::snprintf(text, sizeof text, "write of 0x%05x answered with response %u", address, resp);
  *error = text;
  return false;
}

}  // namespace

bool poll(RegisterPort &port, uint32_t address, uint32_t mask, uint32_t want, unsigned tries,
          unsigned gap) {
  for (unsigned i = 0; i < tries; i++) {
    uint32_t value = 0;
    if (port.read(address, &value) == kOkay && (value & mask) == want) return true;
    port.wait(gap);
  }
  return false;
}

bool bring_up(RegisterPort &port, const BringUpConfig &config, const Progress &progress,
              std::string *error) {
  const RefConfig &table = config.table;

  // The register port answers from the first cycle after reset, then initialization ends
  uint32_t id = 0;
  if (port.read(KN_REG_ID, &id) != kOkay || id != KN_ID_VALUE) {
    char text[64];
    std::snprintf(text, sizeof text, "ID reads 0x%08x", id);
    *error = text;
    return false;
  }
  if (!poll(port, KN_REG_STATUS, KN_BIT(KN_STATUS_INIT_DONE), KN_BIT(KN_STATUS_INIT_DONE), 600, 16)) {
    *error = "STATUS.INIT_DONE not set";
    return false;
  }
  progress("initialized");

  // Load microcode, imem, dmem and the dispatch table
  for (unsigned i = 0; i < KN_UCODE_WORDS; i++) {
    const uint32_t word = i < KN_UC_PROGRAM_LEN ? kn_ucode_program[i] : 0;
    if (!write_all(port, KN_UCODE_ADDR(i), word, error)) return false;
  }
  for (size_t i = 0; i < config.image.imem.size(); i++) {
    if (!write_all(port, KN_WIN_IMEM_ALL + 4 * uint32_t(i), config.image.imem[i], error)) return false;
  }
  for (size_t i = 0; i < config.image.dmem.size(); i++) {
    if (!write_all(port, KN_WIN_DMEM_ALL + 4 * uint32_t(i), config.image.dmem[i], error)) return false;
  }
  for (unsigned k = 0; k < KN_CLASSES; k++) {
    const uint32_t entry = k < config.image.dispatch.size() ? config.image.dispatch[k] : 0;
    if (!write_all(port, KN_DISPATCH_REG(k), entry, error)) return false;
  }
  progress("loaded " + config.image.name + ": " + std::to_string(config.image.imem.size()) +
           " imem words, " + std::to_string(config.image.dmem.size()) + " dmem words");

  // Table registers
  const uint32_t writes[][2] = {
      {KN_REG_WATCHDOG, config.watchdog},
      {KN_REG_SEED_LO, uint32_t(table.seed)},
      {KN_REG_SEED_HI, uint32_t(table.seed >> 32)},
      {KN_REG_BUCKET_BASE_LO, uint32_t(table.bucket_base)},
      {KN_REG_BUCKET_BASE_HI, uint32_t(table.bucket_base >> 32)},
      {KN_REG_ENTRY_BASE_LO, uint32_t(table.entry_base)},
      {KN_REG_ENTRY_BASE_HI, uint32_t(table.entry_base >> 32)},
      {KN_REG_BUCKET_LOG2, table.bucket_log2},
      {KN_REG_MIN_FRAME, table.min_frame},
      {KN_REG_MAX_FRAME, table.max_frame},
      {KN_REG_MAL_ACTION_LO, uint32_t(table.malformed_actions)},
      {KN_REG_MAL_ACTION_HI, uint32_t(table.malformed_actions >> 32)},
  };
  for (const auto &write : writes) {
    if (!write_all(port, write[0], write[1], error)) return false;
  }

  // Clear the table, then configure the meters
  if (config.table_init) {
    if (!write_all(port, KN_REG_CTRL, KN_BIT(KN_CTRL_TABLE_INIT), error)) return false;
    if (!poll(port, KN_REG_STATUS, KN_BIT(KN_STATUS_TABLE_INIT_BUSY), 0, 100000, 64)) {
      *error = "table initialization did not finish";
      return false;
    }
    progress("table initialized");
  }
  for (const auto &[index, meter] : config.meters) {
    const uint32_t command = KN_BIT(KN_MTR_CMD_WRITE) | (meter.aware ? KN_BIT(KN_MTR_CMD_AWARE) : 0);
    if (!write_all(port, KN_REG_MTR_INDEX, index, error) ||
        !write_all(port, KN_REG_MTR_CIR, meter.cir, error) ||
        !write_all(port, KN_REG_MTR_CBS, meter.cbs, error) ||
        !write_all(port, KN_REG_MTR_EBS, meter.ebs, error) ||
        !write_all(port, KN_REG_MTR_CMD, command, error)) {
      return false;
    }
    if (!poll(port, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) {
      *error = "meter command " + std::to_string(index) + " stayed busy";
      return false;
    }
  }
  if (!config.meters.empty()) progress(std::to_string(config.meters.size()) + " meters configured");

  // Release the engines, then enable receive
  if (!write_all(port, KN_REG_QUARANTINE, config.quarantine, error)) return false;
  const uint32_t control = (table.rx_enable ? KN_BIT(KN_CTRL_RX_ENABLE) : 0) |
                           (table.auto_insert ? KN_BIT(KN_CTRL_AUTO_INSERT) : 0);
  if (!write_all(port, KN_REG_CTRL, control, error)) return false;
  progress("engines released, receive enabled");
  return true;
}

bool read_counters(RegisterPort &port, std::array<uint32_t, kCounters> *counters) {
  for (unsigned n = 0; n < kCounters; n++) {
    if (port.read(KN_COUNTER_REG(n), &(*counters)[n]) != kOkay && n <= kCntMeterOps) return false;
  }
  return true;
}

bool read_meter(RegisterPort &port, unsigned index, MeterReadback *meter) {
  if (port.write(KN_REG_MTR_INDEX, index) != kOkay) return false;
  if (port.write(KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_READ)) != kOkay) return false;
  if (!poll(port, KN_REG_MTR_CMD, KN_BIT(KN_MTR_CMD_BUSY), 0, 1000, 4)) return false;
  uint32_t words[6] = {};
  const uint32_t addresses[6] = {KN_REG_MTR_TC_LO, KN_REG_MTR_TC_HI,   KN_REG_MTR_TE_LO,
                                 KN_REG_MTR_TE_HI, KN_REG_MTR_LAST_LO, KN_REG_MTR_LAST_HI};
  for (unsigned i = 0; i < 6; i++) {
    if (port.read(addresses[i], &words[i]) != kOkay) return false;
  }
  meter->tc = words[0] | uint64_t(words[1]) << 32;
  meter->te = words[2] | uint64_t(words[3]) << 32;
  meter->last = words[4] | uint64_t(words[5]) << 32;
  return true;
}

}  // namespace sys
}  // namespace kn
