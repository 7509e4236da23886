// Random instruction streams
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "kn_iss.h"

namespace kn {

struct RandomProgram {
  std::vector<uint32_t> imem;
  std::vector<uint32_t> dmem;
  uint32_t planted_fault = kFaultNone;
};

// A loop-free stream of LENGTH body instructions that ends in done. With a fault kind other
// than none, one instruction that no branch can skip raises that fault part way through.
RandomProgram random_program(uint32_t seed, uint32_t length, uint32_t fault);

}  // namespace kn
