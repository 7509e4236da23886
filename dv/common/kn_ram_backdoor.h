// RAM model backdoor for error injection
#ifndef KN_RAM_BACKDOOR_H
#define KN_RAM_BACKDOOR_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

// Reaches the `mem` array of a kn_ram_sp or kn_ram_1r1w instance, whether it is the flop model
// (<instance>.g_flop.mem) or a grid of macro models
// (<instance>.g_macro.g_row[R].g_column[C].u_macro.g_<macro>.u_<fakeram|fakeregfile>.mem).
class KnRamBackdoor {
 public:
  KnRamBackdoor(VerilatedContext* context, const std::string& instance) : name_(instance) {
    const std::string flop = instance + ".g_flop";
    const std::string macro = instance + ".g_macro.g_row[";
    for (const auto& entry : *context->scopeNameMap()) {
      const std::string scope_name = entry.first;
      VerilatedVar* var = entry.second->varFind("mem");
      if (!var) continue;
      if (scope_name == flop) {
        add_tile(0, 0, var);
      } else if (scope_name.compare(0, macro.size(), macro) == 0) {
        unsigned row = 0;
        unsigned column = 0;
        if (std::sscanf(scope_name.c_str() + macro.size(), "%u].g_column[%u]", &row, &column) == 2) {
          add_tile(row, column, var);
        }
      }
    }
    if (tiles_.empty()) {
      std::printf("FAIL backdoor: no RAM model under %s\n", instance.c_str());
      std::exit(2);
    }
  }

  bool get(uint32_t row, uint32_t bit) const {
    const Place place = locate(row, bit);
    return (place.byte[0] >> place.shift) & 1;
  }

  void set(uint32_t row, uint32_t bit, bool value) {
    const Place place = locate(row, bit);
    place.byte[0] = static_cast<uint8_t>((place.byte[0] & ~(1u << place.shift)) |
                                         (static_cast<unsigned>(value) << place.shift));
  }

  void flip(uint32_t row, uint32_t bit) { set(row, bit, !get(row, bit)); }

  // Whole rows, for saving a row before an injection and checking its rewrite
  std::vector<bool> row(uint32_t row_index, uint32_t width) const {
    std::vector<bool> bits(width);
    for (uint32_t bit = 0; bit < width; bit++) bits[bit] = get(row_index, bit);
    return bits;
  }

  // Instance whose scope name ends with the given path, for example "u_fsc.u_data"
  static std::string find(VerilatedContext* context, const std::string& path) {
    const std::string flop = path + ".g_flop";
    for (const auto& entry : *context->scopeNameMap()) {
      const std::string name = entry.first;
      if (name.size() >= flop.size() && name.compare(name.size() - flop.size(), flop.size(), flop) == 0 &&
          (name.size() == flop.size() || name[name.size() - flop.size() - 1] == '.')) {
        return name.substr(0, name.size() - 7);
      }
    }
    return std::string();
  }

  uint32_t tile_width() const { return tile_width_; }
  uint32_t tile_depth() const { return tile_depth_; }
  size_t tile_count() const { return tiles_.size(); }

 private:
  struct Tile {
    uint32_t row;
    uint32_t column;
    VerilatedVar* var;
  };

  struct Place {
    uint8_t* byte;
    unsigned shift;
  };

  void add_tile(uint32_t row, uint32_t column, VerilatedVar* var) {
    tile_width_ = var->entBits();
    tile_depth_ = static_cast<uint32_t>(var->elements(1));
    tiles_.push_back(Tile{row, column, var});
  }

  // Elements are little-endian words of entSize() bytes, so a bit sits at byte bit / 8
  Place locate(uint32_t row, uint32_t bit) const {
    const uint32_t tile_row = row / tile_depth_;
    const uint32_t tile_column = bit / tile_width_;
    for (const Tile& tile : tiles_) {
      if (tile.row != tile_row || tile.column != tile_column) continue;
      const uint32_t local_row = row % tile_depth_;
      const uint32_t local_bit = bit % tile_width_;
      uint8_t* base = static_cast<uint8_t*>(tile.var->datap());
      return Place{base + local_row * tile.var->entSize() + local_bit / 8, local_bit % 8};
    }
    std::printf("FAIL backdoor: %s has no row %u bit %u\n", name_.c_str(), row, bit);
    std::exit(2);
  }

  std::string name_;
  std::vector<Tile> tiles_;
  uint32_t tile_width_ = 0;
  uint32_t tile_depth_ = 0;
};

#endif
