// Native build of the firmware
#include "kn_native.h"

#include <cstdio>
#include <cstdlib>

extern "C" {
uint32_t kn_host_bank[32];
}

namespace {

struct NativeThread {
  const kn::Thread::MeterHandler *meter = nullptr;
  std::vector<kn::MeterRequest> *requests = nullptr;
  uint64_t timestamp = 0;
  kn::Retire retire;
  bool finished = false;
};

NativeThread native;

}  // namespace

extern "C" uint32_t kn_host_meter(uint32_t index, uint32_t operand) {
  kn::MeterRequest request;
  request.index = index & 0x3fffu;
  request.bytes = operand & 0xffffu;
  request.color = (operand >> 16) & 3u;
  request.timestamp = native.timestamp;
  if (native.requests) native.requests->push_back(request);
  return (*native.meter)(request) & 3u;
}

extern "C" void kn_host_emit(uint32_t word) {
  if (native.retire.results == 2) {
    native.retire.fault = kn::kFaultEmit;
    return;
  }
  native.retire.result[native.retire.results++] = word;
}

extern "C" void kn_host_done(uint32_t operand) {
  native.retire.done = operand;
  native.finished = true;
}

// Same behaviour as the start-up code's default entry
extern "C" void kn_entry_default(void) {
  kn_host_emit(0xfe);
  kn_host_done(1);
}

namespace kn {

Retire run_native(const kn_entry_fn table[16], const uint32_t bank[kBankWords],
                  const Thread::MeterHandler &meter, std::vector<MeterRequest> *requests) {
  for (uint32_t i = 0; i < kBankWords; ++i) kn_host_bank[i] = bank[i];
  native = NativeThread();
  native.meter = &meter;
  native.requests = requests;
  native.timestamp = bank[2] | (uint64_t(bank[3] & 0xffffu) << 32);

  table[(bank[0] >> 4) & 0xf]();

  // An entry that returns without done would hang a thread
  if (!native.finished && native.retire.fault == kFaultNone) {
    std::fprintf(stderr, "native entry returned without done\n");
    std::abort();
  }
  for (uint32_t i = 0; i < kBankWords; ++i) native.retire.bank[i] = kn_host_bank[i];
  return native.retire;
}

}  // namespace kn
