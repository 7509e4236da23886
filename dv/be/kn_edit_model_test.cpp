// Edit model against scapy's checksums
#include <cstdio>
#include <string>
#include <vector>

#include "kn_edit_cases.h"
#include "kn_edit_model.h"

namespace {

unsigned passed = 0;
unsigned failed = 0;

void check(bool condition, const std::string& name, const std::string& detail) {
  if (condition) {
    passed++;
    return;
  }
  failed++;
  std::printf("FAIL %s: %s\n", name.c_str(), detail.c_str());
}

unsigned get16(const kn::Bytes& frame, unsigned offset) { return (frame[offset] << 8) | frame[offset + 1]; }

// stored - correct in one's complement, with both zeros folded together
unsigned checksum_error(unsigned stored, unsigned correct) {
  const unsigned value = kn::ones_fold(stored + (~correct & 0xffff));
  return value == 0xffff ? 0 : value;
}

// RFC 1071 worked example and the two zeros
void arithmetic() {
  std::printf("case ones_complement_arithmetic\n");
  const uint8_t example[] = {0x00, 0x01, 0xf2, 0x03, 0xf4, 0xf5, 0xf6, 0xf7};
  check(kn::ones_fold(kn::ones_sum(example, sizeof example)) == 0xddf2, "rfc1071_sum", "sum is not 0xddf2");
  const uint8_t odd[] = {0x12, 0x34, 0x56};
  check(kn::ones_fold(kn::ones_sum(odd, sizeof odd)) == 0x6834, "odd_length", "odd byte not padded");
  check(kn::ones_fold(0x1fffe) == 0xffff, "fold_carry", "end-around carry");
}

void run_case(const kn::EditCase& item) {
  const kn::EditedFrame out = kn::edit_frame(item.input, item.result, item.edit);
  const unsigned dest = item.result & 3;
  const unsigned expected_dest = (dest == 1 || dest == 2) ? dest : 0;
  check(out.dest == expected_dest, item.name, "destination " + std::to_string(out.dest));
  if (expected_dest == 0) {
    check(out.frame.empty(), item.name, "a dropped output has a frame");
    return;
  }
  if (expected_dest == 2) check(out.reason == ((item.result >> 2) & 0x3f), item.name, "punt reason");

  // Bytes other than the wrong checksums must be scapy's
  kn::Bytes seen = out.frame;
  kn::Bytes reference = item.expected;
  if (seen.size() != reference.size()) {
    check(false, item.name, "length " + std::to_string(seen.size()) + ", scapy " + std::to_string(reference.size()));
    return;
  }
  for (const kn::WrongChecksum& wrong : item.wrong) {
    const unsigned stored_in = get16(item.input, wrong.input_offset);
    const unsigned error_in = checksum_error(stored_in, wrong.input_correct);
    const unsigned error_out = checksum_error(get16(seen, wrong.output_offset), get16(reference, wrong.output_offset));
    char text[96];
    std::snprintf(text, sizeof text, "checksum error 0x%04x became 0x%04x", error_in, error_out);
    check(error_in != 0 && error_in == error_out, item.name, text);
    for (unsigned i = 0; i < 2; i++) seen[wrong.output_offset + i] = reference[wrong.output_offset + i];
  }
  unsigned first = 0;
  while (first < seen.size() && seen[first] == reference[first]) first++;
  char text[96];
  std::snprintf(text, sizeof text, "byte %u differs from scapy", first);
  check(first == seen.size(), item.name, text);

  // The model's own verdict on the output agrees with how the input was built
  const kn::ChecksumView view = kn::check_frame(out.frame);
  const bool bad = view.ip == kn::kChecksumBad || view.l4 == kn::kChecksumBad;
  check(bad == !item.wrong.empty(), item.name, "checksum verdict");
  check(out.well_formed == item.wrong.empty(), item.name, "well-formed flag");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string path = argc > 1 ? argv[1] : "edit_cases.txt";
  arithmetic();
  std::vector<kn::EditCase> cases;
  if (!kn::load_edit_cases(path, &cases)) {
    std::printf("FAIL cannot read %s\n", path.c_str());
    std::printf("%u passed, %u failed\n", passed, failed + 1);
    return 1;
  }
  for (const kn::EditCase& item : cases) {
    std::printf("case %s\n", item.name.c_str());
    run_case(item);
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
