// Native build of the firmware
#pragma once

#include <cstdint>
#include <vector>

#include "kn_iss.h"

extern "C" {
typedef void (*kn_entry_fn)(void);
extern const kn_entry_fn kn_dispatch_ipv4_fwd[16];
extern const kn_entry_fn kn_dispatch_srtcm[16];
extern const kn_entry_fn kn_dispatch_firewall[16];
}

namespace kn {

// Run one packet through an application's C entry for the packet's class
Retire run_native(const kn_entry_fn table[16], const uint32_t bank[kBankWords],
                  const Thread::MeterHandler &meter, std::vector<MeterRequest> *requests);

}  // namespace kn
