// Random test frames for the back end
#include "kn_be_frames.h"

#include <algorithm>

namespace kn {

namespace {

void put16(Bytes& frame, size_t offset, unsigned value) {
  frame[offset] = static_cast<uint8_t>(value >> 8);
  frame[offset + 1] = static_cast<uint8_t>(value);
}

void append16(Bytes& frame, unsigned value) {
  frame.push_back(static_cast<uint8_t>(value >> 8));
  frame.push_back(static_cast<uint8_t>(value));
}

void append_random(Bytes& frame, std::mt19937_64& random, unsigned count) {
  for (unsigned i = 0; i < count; i++) frame.push_back(static_cast<uint8_t>(random()));
}

unsigned pick(std::mt19937_64& random, unsigned percent) { return random() % 100 < percent; }

// L4 header of the chosen protocol, with its checksum left zero
void append_l4(Bytes& frame, std::mt19937_64& random, unsigned protocol) {
  switch (protocol) {
    case 6:
      append16(frame, random() & 0xffff);
      append16(frame, random() & 0xffff);
      append_random(frame, random, 8);
      frame.push_back(0x50);
      frame.push_back(static_cast<uint8_t>(random() & 0x3f));
      append16(frame, random() & 0xffff);
      append16(frame, 0);
      append16(frame, 0);
      break;
    case 17:
      append16(frame, random() & 0xffff);
      append16(frame, random() & 0xffff);
      append16(frame, 0);
      append16(frame, 0);
      break;
    case 1:
    case 58:
      frame.push_back(protocol == 1 ? 8 : 128);
      frame.push_back(0);
      append16(frame, 0);
      append_random(frame, random, 4);
      break;
    default:
      break;
  }
}

}  // namespace

Bytes plain_frame(std::mt19937_64& random, unsigned length) {
  Bytes frame;
  append_random(frame, random, 12);
  frame[0] &= 0xfe;
  append16(frame, 0x0800);
  const unsigned protocol = random() % 2 ? 6 : 17;
  const unsigned header = protocol == 6 ? 20 : 8;
  const unsigned total = std::max(length, 34 + header) - 14;
  frame.push_back(0x45);
  frame.push_back(0);
  append16(frame, total);
  append16(frame, random() & 0xffff);
  append16(frame, 0x4000);
  frame.push_back(64);
  frame.push_back(static_cast<uint8_t>(protocol));
  append16(frame, 0);
  append_random(frame, random, 8);
  append_l4(frame, random, protocol);
  append_random(frame, random, total - 20 - header);
  if (protocol == 17) put16(frame, 38, total - 20);
  const HeaderInfo info = parse_headers(frame);
  put16(frame, info.l4_offset + l4_checksum_offset(info), l4_checksum(frame, info));
  put16(frame, 24, ipv4_header_checksum(frame, info));
  return frame;
}

Bytes random_frame(std::mt19937_64& random, unsigned length, const FrameMix& mix) {
  if (mix.plain) return plain_frame(random, length);
  Bytes frame;
  append_random(frame, random, 12);
  frame[0] &= 0xfe;

  // Tags
  const unsigned tags = pick(random, 60) ? 0 : (pick(random, 60) ? 1 : 2);
  for (unsigned i = 0; i < tags; i++) {
    append16(frame, (i == 0 && tags == 2 && pick(random, 50)) ? 0x88a8 : 0x8100);
    append16(frame, random() & 0xffff);
  }

  // Non-IP frames
  const unsigned kind = random() % 100;
  if (kind < 8) {
    append16(frame, kind < 4 ? 0x0806 : 0x88b5);
    append_random(frame, random, length > frame.size() ? length - static_cast<unsigned>(frame.size()) : 28);
    if (frame.size() < 60) frame.resize(60, 0);
    return frame;
  }

  const bool ipv4 = kind < 54;
  append16(frame, ipv4 ? 0x0800 : 0x86dd);
  const unsigned l3 = static_cast<unsigned>(frame.size());
  const unsigned protocols4[] = {6, 6, 6, 17, 17, 17, 1, 47};
  const unsigned protocols6[] = {6, 6, 6, 17, 17, 17, 58, 59};
  const unsigned protocol = ipv4 ? protocols4[random() % 8] : protocols6[random() % 8];
  const bool fragment = pick(random, mix.fragment_percent);
  const bool later_fragment = fragment && pick(random, 50);

  // Network header
  if (ipv4) {
    const unsigned option_words = pick(random, 12) ? 1 + random() % 3 : 0;
    frame.push_back(static_cast<uint8_t>(0x45 + option_words));
    frame.push_back(static_cast<uint8_t>(random()));
    append16(frame, 0);
    append16(frame, random() & 0xffff);
    append16(frame, fragment ? (later_fragment ? 0x2000 | (1 + random() % 100) : 0x2000) : (pick(random, 50) ? 0x4000 : 0));
    frame.push_back(static_cast<uint8_t>(random() % 4 == 0 ? random() % 3 : random()));
    frame.push_back(static_cast<uint8_t>(protocol));
    append16(frame, 0);
    append_random(frame, random, 8);
    for (unsigned i = 0; i < option_words; i++) {
      frame.push_back(1);
      frame.push_back(1);
      frame.push_back(1);
      frame.push_back(1);
    }
  } else {
    frame.push_back(static_cast<uint8_t>(0x60 | (random() & 0xf)));
    append_random(frame, random, 3);
    append16(frame, 0);
    frame.push_back(0);
    frame.push_back(static_cast<uint8_t>(random() % 4 == 0 ? random() % 3 : random()));
    append_random(frame, random, 32);
    const unsigned extensions = std::max<unsigned>(fragment ? 1 : 0, pick(random, 70) ? 0 : 1 + random() % 2);
    unsigned next_offset = l3 + 6;
    for (unsigned i = 0; i < extensions; i++) {
      const bool fragment_header = fragment && i == extensions - 1;
      const unsigned type = fragment_header ? 44 : (i == 0 && random() % 2 ? 0 : 60);
      frame[next_offset] = static_cast<uint8_t>(type);
      next_offset = static_cast<unsigned>(frame.size());
      frame.push_back(0);
      if (fragment_header) {
        frame.push_back(0);
        append16(frame, later_fragment ? ((1 + random() % 100) << 3) | 1 : 1);
        append_random(frame, random, 4);
      } else {
        const unsigned units = random() % 2;
        frame.push_back(static_cast<uint8_t>(units));
        frame.push_back(1);
        frame.push_back(static_cast<uint8_t>(4 + units * 8));
        frame.resize(frame.size() + 4 + units * 8, 0);
      }
    }
    frame[next_offset] = static_cast<uint8_t>(protocol);
  }

  // Transport header and payload
  const unsigned l4 = static_cast<unsigned>(frame.size());
  if (!later_fragment) append_l4(frame, random, protocol);
  const unsigned used = static_cast<unsigned>(frame.size());
  unsigned payload = length > used ? length - used : random() % 8;
  const bool padded = pick(random, 10);
  if (padded) payload = random() % 6;
  append_random(frame, random, payload);

  // Lengths
  const unsigned l3_end = static_cast<unsigned>(frame.size());
  if (ipv4) {
    put16(frame, l3 + 2, l3_end - l3);
  } else {
    put16(frame, l3 + 4, l3_end - l3 - 40);
  }
  if (protocol == 17 && !later_fragment) put16(frame, l4 + 4, l3_end - l4);
  if (frame.size() < 60) frame.resize(60, 0);

  // Checksums, computed from scratch and then spoiled on purpose
  const HeaderInfo info = parse_headers(frame);
  if (info.has_l4) {
    const unsigned field = info.l4_offset + l4_checksum_offset(info);
    const bool zero_udp = protocol == 17 && ipv4 && pick(random, 15);
    const bool icmp4 = protocol == 1;
    uint16_t value = 0;
    if (icmp4) {
      value = static_cast<uint16_t>(~ones_fold(ones_sum(&frame[info.l4_offset], info.l3_end - info.l4_offset)));
    } else if (!zero_udp) {
      value = l4_checksum(frame, info);
    }
    if (!zero_udp && pick(random, mix.bad_l4_percent)) value = static_cast<uint16_t>(value + 1 + random() % 0xfffe);
    put16(frame, field, value);
  }
  if (ipv4) {
    uint16_t value = ipv4_header_checksum(frame, info);
    if (pick(random, mix.bad_ip_percent)) value = static_cast<uint16_t>(value ^ (1 + random() % 0xfffe));
    put16(frame, l3 + 10, value);
  }
  return frame;
}

EditWords random_edit_words(std::mt19937_64& random) {
  EditWords words{};
  for (auto& word : words) word = static_cast<uint32_t>(random());
  return words;
}

uint32_t random_result(std::mt19937_64& random) {
  const unsigned roll = random() % 100;
  const unsigned dest = roll < 62 ? 1 : (roll < 85 ? 2 : (roll < 93 ? 0 : 3));
  uint32_t word = dest | ((random() & 0x3f) << 2);
  for (unsigned bit = 8; bit <= 15; bit++) {
    if (random() % 100 < 35) word |= 1u << bit;
  }
  word |= (random() & 0x3f) << 16;
  if (random() % 100 < 20) word |= 1u << 22;
  if (random() % 100 < 20) word |= 1u << 23;
  if (random() % 100 < 15) word |= static_cast<uint32_t>(random() & 0xff) << 24;
  return word;
}

PcapWriter::PcapWriter(const std::string& path) : file_(std::fopen(path.c_str(), "wb")) {
  if (!file_) return;
  const uint32_t header[6] = {0xa1b2c3d4, 0x00040002, 0, 0, 65535, 1};
  std::fwrite(header, sizeof header, 1, file_);
}

PcapWriter::~PcapWriter() { close(); }

void PcapWriter::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}

// One record per frame, stamped with the cycle in microseconds
void PcapWriter::write(const Bytes& frame, uint64_t cycle) {
  if (!file_) return;
  const uint32_t record[4] = {static_cast<uint32_t>(cycle / 1000000), static_cast<uint32_t>(cycle % 1000000),
                              static_cast<uint32_t>(frame.size()), static_cast<uint32_t>(frame.size())};
  std::fwrite(record, sizeof record, 1, file_);
  std::fwrite(frame.data(), 1, frame.size(), file_);
  count_++;
}

}  // namespace kn
