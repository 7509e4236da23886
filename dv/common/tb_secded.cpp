// SECDED encoder and decoder test

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_secded.h"
#include "kn_coverage.h"
#include "verilated.h"

namespace {

constexpr int kDataBits = 64;
constexpr int kCodeBits = 72;
constexpr uint64_t kEvalLimit = 5000000;

// Reference (72,64) Hsiao code, built from its definition
struct Reference {
  uint8_t column[kCodeBits];

  Reference() {
    int next = 0;
    for (int value = 0; value < 256 && next < 56; ++value) {
      if (__builtin_popcount(value) == 3) column[next++] = static_cast<uint8_t>(value);
    }
    for (int rotation = 0; rotation < 8; ++rotation) {
      column[56 + rotation] = static_cast<uint8_t>((0x1f << rotation) | (0x1f >> (8 - rotation)));
    }
    for (int check = 0; check < 8; ++check) column[kDataBits + check] = static_cast<uint8_t>(1u << check);
  }

  uint8_t encode(uint64_t data) const {
    uint8_t check = 0;
    for (int bit = 0; bit < kDataBits; ++bit) {
      if ((data >> bit) & 1) check ^= column[bit];
    }
    return check;
  }
};

struct Codeword {
  uint64_t data;
  uint8_t check;

  void flip(int position) {
    if (position < kDataBits) {
      data ^= 1ull << position;
    } else {
      check ^= static_cast<uint8_t>(1u << (position - kDataBits));
    }
  }
};

class Bench {
 public:
  Bench() : context_(new VerilatedContext), top_(new Vtb_secded(context_.get())) {}
  ~Bench() { kn_coverage_write(context_.get()); }

  uint8_t encode(uint64_t data) {
    top_->enc_data = data;
    eval();
    return top_->enc_check;
  }

  void decode(const Codeword& word) {
    top_->dec_data = word.data;
    top_->dec_check = word.check;
    eval();
  }

  const Vtb_secded& out() const { return *top_; }

 private:
  void eval() {
    if (++evals_ > kEvalLimit) {
      std::printf("FAIL watchdog: more than %" PRIu64 " evaluations\n", kEvalLimit);
      std::exit(2);
    }
    top_->eval();
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_secded> top_;
  uint64_t evals_ = 0;
};

int passed = 0;
int failed = 0;

void report(bool ok, const char* what, const Codeword& word, const char* detail) {
  if (ok) {
    ++passed;
    return;
  }
  ++failed;
  if (failed <= 20) {
    std::printf("FAIL %s: data %016" PRIx64 " check %02x: %s\n", what, word.data, word.check, detail);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Reference reference;
  Bench bench;
  std::mt19937_64 random(0x5ecded);
  char detail[256];

  // Check the reference columns form a SECDED code
  bool columns_ok = true;
  for (int a = 0; a < kCodeBits; ++a) {
    if (__builtin_popcount(reference.column[a]) % 2 == 0) columns_ok = false;
    for (int b = a + 1; b < kCodeBits; ++b) {
      if (reference.column[a] == reference.column[b]) columns_ok = false;
    }
  }
  report(columns_ok, "reference columns", Codeword{0, 0}, "columns not distinct and odd");

  // Build the data word set
  std::vector<uint64_t> words = {0, ~0ull, 0xa5a5a5a5a5a5a5a5ull, 0x0123456789abcdefull};
  for (int bit = 0; bit < kDataBits; ++bit) words.push_back(1ull << bit);
  while (words.size() < 2000) words.push_back(random());

  // Encode and decode clean words
  std::printf("secded: clean words\n");
  for (uint64_t data : words) {
    Codeword word{data, reference.encode(data)};
    uint8_t check = bench.encode(data);
    std::snprintf(detail, sizeof detail, "encoder gave %02x", check);
    report(check == word.check, "encode", word, detail);

    bench.decode(word);
    const Vtb_secded& out = bench.out();
    bool ok = out.dec_corrected == data && out.dec_syndrome == 0 && !out.dec_correctable &&
              !out.dec_uncorrectable;
    std::snprintf(detail, sizeof detail, "corrected %016" PRIx64 " syndrome %02x ce %d ue %d",
                  static_cast<uint64_t>(out.dec_corrected), out.dec_syndrome, out.dec_correctable,
                  out.dec_uncorrectable);
    report(ok, "clean decode", word, detail);
  }
  std::printf("secded: %d passed, %d failed so far\n", passed, failed);

  // Flip every single bit of every word
  std::printf("secded: single-bit errors\n");
  for (uint64_t data : words) {
    for (int position = 0; position < kCodeBits; ++position) {
      Codeword word{data, reference.encode(data)};
      word.flip(position);
      bench.decode(word);
      const Vtb_secded& out = bench.out();
      bool ok = out.dec_corrected == data && out.dec_syndrome == reference.column[position] &&
                out.dec_correctable && !out.dec_uncorrectable;
      std::snprintf(detail, sizeof detail,
                    "bit %d: expected %016" PRIx64 " syndrome %02x ce 1, seen %016" PRIx64
                    " syndrome %02x ce %d ue %d",
                    position, data, reference.column[position],
                    static_cast<uint64_t>(out.dec_corrected), out.dec_syndrome,
                    out.dec_correctable, out.dec_uncorrectable);
      report(ok, "single error", word, detail);
    }
  }
  std::printf("secded: %d passed, %d failed so far\n", passed, failed);

  // Flip every pair of bits for a few words, then random pairs
  std::printf("secded: double-bit errors\n");
  auto check_pair = [&](uint64_t data, int first, int second) {
    Codeword word{data, reference.encode(data)};
    word.flip(first);
    word.flip(second);
    bench.decode(word);
    const Vtb_secded& out = bench.out();
    uint8_t syndrome = reference.column[first] ^ reference.column[second];
    bool ok = out.dec_syndrome == syndrome && !out.dec_correctable && out.dec_uncorrectable;
    std::snprintf(detail, sizeof detail,
                  "bits %d and %d: expected syndrome %02x ue 1, seen syndrome %02x ce %d ue %d",
                  first, second, syndrome, out.dec_syndrome, out.dec_correctable,
                  out.dec_uncorrectable);
    report(ok, "double error", word, detail);
  };
  int pairs = 0;
  for (int index = 0; index < 4; ++index) {
    for (int first = 0; first < kCodeBits; ++first) {
      for (int second = first + 1; second < kCodeBits; ++second) {
        check_pair(words[index], first, second);
        ++pairs;
      }
    }
  }
  std::printf("secded: %d exhaustive pairs over 4 words\n", pairs);
  for (int trial = 0; trial < 50000; ++trial) {
    int first = static_cast<int>(random() % kCodeBits);
    int second = static_cast<int>(random() % (kCodeBits - 1));
    if (second >= first) ++second;
    check_pair(random(), first, second);
  }
  std::printf("secded: 50000 random pairs\n");

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
