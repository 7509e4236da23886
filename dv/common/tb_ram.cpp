// RAM wrapper test, flop and macro builds

#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_ram.h"
#include "kn_coverage.h"
#include "kn_ram_backdoor.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycleLimit = 200000;

using Row = std::array<uint32_t, 4>;

struct Shadow {
  const char* name;
  uint32_t width;
  uint32_t depth;
  std::vector<Row> rows;

  Shadow(const char* name_, uint32_t width_, uint32_t depth_)
      : name(name_), width(width_), depth(depth_), rows(depth_) {}

  Row random_row(std::mt19937_64& random) const {
    Row row{};
    for (uint32_t bit = 0; bit < width; ++bit) {
      if (random() & 1) row[bit / 32] |= 1u << (bit % 32);
    }
    return row;
  }

  void flip(uint32_t address, uint32_t bit) { rows[address][bit / 32] ^= 1u << (bit % 32); }
  bool get(uint32_t address, uint32_t bit) const { return (rows[address][bit / 32] >> (bit % 32)) & 1; }
};

int passed = 0;
int failed = 0;

void compare(const Shadow& shadow, const char* what, uint32_t address, const Row& expected,
             const Row& seen) {
  if (expected == seen) {
    ++passed;
    return;
  }
  ++failed;
  if (failed <= 20) {
    std::printf("FAIL %s %s row %u: expected %08x%08x%08x%08x seen %08x%08x%08x%08x\n", shadow.name,
                what, address, expected[3], expected[2], expected[1], expected[0], seen[3], seen[2],
                seen[1], seen[0]);
  }
}

void check(bool ok, const char* what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what);
  }
}

template <typename Wide>
void put_wide(Wide& port, const Row& row, int words) {
  for (int word = 0; word < words; ++word) port[word] = row[word];
}

template <typename Wide>
Row get_wide(const Wide& port, int words) {
  Row row{};
  for (int word = 0; word < words; ++word) row[word] = port[word];
  return row;
}

Row get_quad(uint64_t value) {
  return Row{static_cast<uint32_t>(value), static_cast<uint32_t>(value >> 32), 0, 0};
}

uint64_t put_quad(const Row& row) { return row[0] | (static_cast<uint64_t>(row[1]) << 32); }

class Bench {
 public:
  explicit Bench(VerilatedContext* context_) : context(context_), top(new Vtb_ram(context_)) {
    top->clk = 0;
    top->eval();
  }
  ~Bench() { kn_coverage_write(context); }

  void cycle() {
    if (++cycles > kCycleLimit) {
      std::printf("FAIL watchdog: more than %" PRIu64 " cycles\n", kCycleLimit);
      std::exit(2);
    }
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
  }

  void idle() {
    top->wide_rd_en = 0;
    top->wide_wr_en = 0;
    top->deep_rd_en = 0;
    top->deep_wr_en = 0;
    top->dual_rd_en = 0;
    top->dual_wr_en = 0;
  }

  VerilatedContext* context;
  std::unique_ptr<Vtb_ram> top;
  uint64_t cycles = 0;
};

struct Pending {
  bool valid = false;
  uint32_t address = 0;
  Row expected{};
};

}  // namespace

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->randReset(2);
  context->randSeed(575);
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  Vtb_ram& top = *bench.top;
  std::mt19937_64 random(0x4a11);

  Shadow wide("wide 100x1024", 100, 1024);
  Shadow deep("deep 39x1500", 39, 1500);
  Shadow dual("1r1w 80x200", 80, 200);
  KnRamBackdoor wide_door(context.get(), "TOP.tb_ram.u_wide");
  KnRamBackdoor deep_door(context.get(), "TOP.tb_ram.u_deep");
  KnRamBackdoor dual_door(context.get(), "TOP.tb_ram.u_dual");
  std::printf("ram: wide %zu tiles of %u x %u, deep %zu tiles of %u x %u, 1r1w %zu tiles of %u x %u\n",
              wide_door.tile_count(), wide_door.tile_depth(), wide_door.tile_width(),
              deep_door.tile_count(), deep_door.tile_depth(), deep_door.tile_width(),
              dual_door.tile_count(), dual_door.tile_depth(), dual_door.tile_width());
#ifdef KN_EXPECT_TILES
  check(wide_door.tile_count() > 1 && dual_door.tile_count() > 1, "macro build has tiled arrays");
#endif

  // Fill every row through the write ports
  std::printf("ram: filling\n");
  bench.idle();
  uint32_t longest = std::max(wide.depth, std::max(deep.depth, dual.depth));
  for (uint32_t address = 0; address < longest; ++address) {
    bench.idle();
    if (address < wide.depth) {
      wide.rows[address] = wide.random_row(random);
      top.wide_wr_en = 1;
      top.wide_addr = address;
      put_wide(top.wide_wr_data, wide.rows[address], 4);
    }
    if (address < deep.depth) {
      deep.rows[address] = deep.random_row(random);
      top.deep_wr_en = 1;
      top.deep_addr = address;
      top.deep_wr_data = put_quad(deep.rows[address]);
    }
    if (address < dual.depth) {
      dual.rows[address] = dual.random_row(random);
      top.dual_wr_en = 1;
      top.dual_wr_addr = address;
      put_wide(top.dual_wr_data, dual.rows[address], 3);
    }
    bench.cycle();
  }

  // Check the backdoor sees what the ports wrote
  std::printf("ram: backdoor reads\n");
  for (int trial = 0; trial < 3000; ++trial) {
    uint32_t address = random() % wide.depth;
    uint32_t bit = random() % wide.width;
    check(wide_door.get(address, bit) == wide.get(address, bit), "wide backdoor bit");
    address = random() % deep.depth;
    bit = random() % deep.width;
    check(deep_door.get(address, bit) == deep.get(address, bit), "deep backdoor bit");
    address = random() % dual.depth;
    bit = random() % dual.width;
    check(dual_door.get(address, bit) == dual.get(address, bit), "1r1w backdoor bit");
  }

  // Random traffic with bit flips planted through the backdoor
  std::printf("ram: random traffic\n");
  Pending wide_read;
  Pending deep_read;
  Pending dual_read;
  int collisions = 0;
  int flips = 0;
  for (int step = 0; step < 40000; ++step) {
    bench.idle();

    if (random() % 16 == 0) {
      uint32_t address = random() % wide.depth;
      uint32_t bit = random() % wide.width;
      wide_door.flip(address, bit);
      wide.flip(address, bit);
      address = random() % deep.depth;
      bit = random() % deep.width;
      deep_door.flip(address, bit);
      deep.flip(address, bit);
      address = random() % dual.depth;
      bit = random() % dual.width;
      dual_door.flip(address, bit);
      dual.flip(address, bit);
      ++flips;
    }

    Pending wide_next;
    switch (random() % 3) {
      case 0: {
        uint32_t address = random() % wide.depth;
        top.wide_rd_en = 1;
        top.wide_addr = address;
        wide_next = Pending{true, address, wide.rows[address]};
        break;
      }
      case 1: {
        uint32_t address = random() % wide.depth;
        wide.rows[address] = wide.random_row(random);
        top.wide_wr_en = 1;
        top.wide_addr = address;
        put_wide(top.wide_wr_data, wide.rows[address], 4);
        break;
      }
      default:
        break;
    }

    Pending deep_next;
    switch (random() % 3) {
      case 0: {
        uint32_t address = random() % deep.depth;
        top.deep_rd_en = 1;
        top.deep_addr = address;
        deep_next = Pending{true, address, deep.rows[address]};
        break;
      }
      case 1: {
        uint32_t address = random() % deep.depth;
        deep.rows[address] = deep.random_row(random);
        top.deep_wr_en = 1;
        top.deep_addr = address;
        top.deep_wr_data = put_quad(deep.rows[address]);
        break;
      }
      default:
        break;
    }

    // Read before the write, so a same-row read expects the old data
    Pending dual_next;
    uint32_t dual_write_address = random() % dual.depth;
    if (random() % 2) {
      uint32_t address = (random() % 4 == 0) ? dual_write_address : random() % dual.depth;
      top.dual_rd_en = 1;
      top.dual_rd_addr = address;
      dual_next = Pending{true, address, dual.rows[address]};
    }
    if (random() % 2) {
      dual.rows[dual_write_address] = dual.random_row(random);
      top.dual_wr_en = 1;
      top.dual_wr_addr = dual_write_address;
      put_wide(top.dual_wr_data, dual.rows[dual_write_address], 3);
      if (dual_next.valid && dual_next.address == dual_write_address) ++collisions;
    }

    bench.cycle();

    if (wide_next.valid) compare(wide, "read", wide_next.address, wide_next.expected, get_wide(top.wide_rd_data, 4));
    if (deep_next.valid) compare(deep, "read", deep_next.address, deep_next.expected, get_quad(top.deep_rd_data));
    if (dual_next.valid) compare(dual, "read", dual_next.address, dual_next.expected, get_wide(top.dual_rd_data, 3));

    if (step % 10000 == 9999) {
      std::printf("ram: %d steps, %d passed, %d failed so far\n", step + 1, passed, failed);
    }
  }
  std::printf("ram: %d read-during-write collisions, %d flip rounds\n", collisions, flips);
  check(collisions > 100, "enough read-during-write collisions");

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
