// Meter row backdoor across the row banks
#ifndef KN_MTR_ROWS_H
#define KN_MTR_ROWS_H

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "kn_ram_backdoor.h"

class KnMeterRows {
 public:
  static constexpr unsigned kBanks = 8;
  static constexpr unsigned kBankRows = 2048;

  // instance is the kn_mtr scope, for example TOP.kn_mtr
  KnMeterRows(VerilatedContext* context, const std::string& instance) {
    for (unsigned bank = 0; bank < kBanks; bank++) {
      banks_.emplace_back(new KnRamBackdoor(context, instance + ".g_bank[" + std::to_string(bank) + "].u_rows"));
    }
  }

  bool get(uint32_t meter, uint32_t bit) const { return banks_[meter / kBankRows]->get(meter % kBankRows, bit); }
  void flip(uint32_t meter, uint32_t bit) { banks_[meter / kBankRows]->flip(meter % kBankRows, bit); }

 private:
  std::vector<std::unique_ptr<KnRamBackdoor>> banks_;
};

#endif
