// Block bring-up through the register port
#ifndef KN_BRINGUP_H
#define KN_BRINGUP_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "kn_image.h"
#include "kn_ref_model.h"

namespace kn {
namespace sys {

// Register access as software has it. Each call returns the AXI response code.
class RegisterPort {
 public:
  virtual ~RegisterPort() = default;
  virtual unsigned write(uint32_t address, uint32_t data) = 0;
  virtual unsigned read(uint32_t address, uint32_t *data) = 0;
  virtual void wait(unsigned cycles) = 0;
};

struct BringUpConfig {
  Image image;
  RefConfig table;
  std::vector<std::pair<unsigned, MeterConfig>> meters;
  bool table_init = true;
  unsigned watchdog = 256;
  uint32_t quarantine = 0;
};

using Progress = std::function<void(const std::string &)>;

bool bring_up(RegisterPort &port, const BringUpConfig &config, const Progress &progress,
              std::string *error);

bool read_counters(RegisterPort &port, std::array<uint32_t, kCounters> *counters);

struct MeterReadback {
  uint64_t tc = 0;
  uint64_t te = 0;
  uint64_t last = 0;
};

bool read_meter(RegisterPort &port, unsigned index, MeterReadback *meter);

// Poll a register until (value & mask) == want, at most tries times
bool poll(RegisterPort &port, uint32_t address, uint32_t mask, uint32_t want, unsigned tries,
          unsigned gap);

}  // namespace sys
}  // namespace kn

#endif
