// Editor model behind the reference model
#include "kn_edit_model.h"
#include "kn_ref_model.h"

namespace kn {

namespace {

RefOutput from_edited(const EditedFrame &edited) {
  RefOutput output;
  output.dest = edited.dest;
  output.reason = edited.reason;
  output.frame = edited.frame;
  output.either_zero = edited.either_zero;
  return output;
}

}  // namespace

RefOutput edit_output(const std::vector<uint8_t> &frame, uint32_t result, const uint32_t edit[16]) {
  EditWords words;
  for (unsigned i = 0; i < 16; i++) words[i] = edit[i];
  return from_edited(edit_frame(frame, result, words));
}

RefOutput punt_output(const std::vector<uint8_t> &frame, unsigned reason) {
  return from_edited(punt_frame(frame, reason));
}

bool output_matches(const RefOutput &expected, const std::vector<uint8_t> &seen,
                    std::string *difference) {
  EditedFrame edited;
  edited.dest = expected.dest;
  edited.reason = expected.reason;
  edited.frame = expected.frame;
  edited.either_zero = expected.either_zero;
  return edit_matches(edited, seen, difference);
}

}  // namespace kn
