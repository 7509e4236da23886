// Header editor reference model
#include "kn_edit_model.h"

#include <cstdio>

namespace kn {

namespace {

constexpr unsigned kTpidCtag = 0x8100;
constexpr unsigned kTpidStag = 0x88a8;
constexpr unsigned kEtherIpv4 = 0x0800;
constexpr unsigned kEtherIpv6 = 0x86dd;
constexpr unsigned kProtoIcmp = 1;
constexpr unsigned kProtoTcp = 6;
constexpr unsigned kProtoUdp = 17;
constexpr unsigned kProtoIcmpv6 = 58;

unsigned get16(const Bytes& frame, size_t offset) { return (frame[offset] << 8) | frame[offset + 1]; }

void put16(Bytes& frame, size_t offset, unsigned value) {
  frame[offset] = static_cast<uint8_t>(value >> 8);
  frame[offset + 1] = static_cast<uint8_t>(value);
}

uint8_t bank_byte(const EditWords& edit, unsigned bank_offset) {
  const unsigned word = bank_offset / 4 - 8;
  return static_cast<uint8_t>(edit.at(word) >> (8 * (bank_offset % 4)));
}

bool is_tpid(unsigned type) { return type == kTpidCtag || type == kTpidStag; }

bool is_ipv6_extension(unsigned next) { return next == 0 || next == 43 || next == 60 || next == 44; }

unsigned l4_header_bytes(unsigned protocol) { return protocol == kProtoTcp ? 20 : 8; }

// Pseudo-header and segment with the checksum field taken as zero
uint32_t l4_coverage_sum(const Bytes& frame, const HeaderInfo& info) {
  uint32_t sum = 0;
  const unsigned segment = info.l3_end - info.l4_offset;
  if (info.key_type == kKeyIpv4 && info.protocol != kProtoIcmp) {
    sum = ones_sum(&frame[info.l3_offset + 12], 8);
    sum += info.protocol + segment;
  } else if (info.key_type == kKeyIpv6) {
    sum = ones_sum(&frame[info.l3_offset + 8], 32);
    sum += (segment >> 16) + (segment & 0xffff) + info.protocol;
  }
  Bytes copy(frame.begin() + info.l4_offset, frame.begin() + info.l3_end);
  const unsigned field = l4_checksum_offset(info);
  if (copy.size() < field + 2) return sum;
  copy[field] = 0;
  copy[field + 1] = 0;
  return ones_sum(copy.data(), copy.size(), sum);
}

uint32_t ipv4_coverage_sum(const Bytes& frame, const HeaderInfo& info) {
  const unsigned length = (frame[info.l3_offset] & 0xf) * 4;
  Bytes copy(frame.begin() + info.l3_offset, frame.begin() + info.l3_offset + length);
  copy[10] = 0;
  copy[11] = 0;
  return ones_sum(copy.data(), copy.size());
}

uint16_t ones_add(uint16_t a, uint16_t b) { return ones_fold(uint32_t{a} + b); }

// Expected value of a checksum field after an incremental update. A checksum that was right
// must come out equal to a full recomputation. One that was wrong keeps its error.
void update_checksum(Bytes& frame, unsigned field, uint16_t old_sum, uint16_t new_sum, bool udp,
                     bool complete, EditedFrame& out) {
  const uint16_t stored = static_cast<uint16_t>(get16(frame, field));
  if (old_sum == new_sum) {
    if (stored == 0x0000 || stored == 0xffff) out.either_zero.push_back(field);
    return;
  }

  const bool was_right = complete && (stored == static_cast<uint16_t>(~old_sum) ||
                                     (udp && old_sum == 0xffff && stored == 0xffff));
  uint16_t value = 0;
  if (was_right) {
    value = static_cast<uint16_t>(~new_sum);
  } else {
    value = static_cast<uint16_t>(~ones_add(ones_add(static_cast<uint16_t>(~stored), new_sum),
                                            static_cast<uint16_t>(~old_sum)));
    if (!udp && (value == 0x0000 || value == 0xffff)) out.either_zero.push_back(field);
  }
  if (udp && value == 0) value = 0xffff;
  put16(frame, field, value);
}

}  // namespace

uint32_t ones_sum(const uint8_t* data, size_t length, uint32_t sum) {
  for (size_t i = 0; i + 1 < length; i += 2) sum += (data[i] << 8) | data[i + 1];
  if (length & 1) sum += data[length - 1] << 8;
  return sum;
}

uint16_t ones_fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return static_cast<uint16_t>(sum);
}

HeaderInfo parse_headers(const Bytes& frame) {
  HeaderInfo info;
  const size_t size = frame.size();
  if (size < 14) return info;

  // Ethernet and up to two tags
  unsigned offset = 12;
  unsigned type = get16(frame, offset);
  while (is_tpid(type) && info.vlans < 2 && offset + 6 <= size) {
    info.vlans++;
    offset += 4;
    type = get16(frame, offset);
  }
  info.ethertype = type;
  const unsigned l3 = offset + 2;
  info.l3_offset = l3;

  // IPv4
  if (type == kEtherIpv4 && size >= l3 + 20 && (frame[l3] >> 4) == 4) {
    const unsigned header = (frame[l3] & 0xf) * 4;
    if (header < 20 || size < l3 + header) return info;
    info.key_type = kKeyIpv4;
    info.options = header > 20;
    info.l3_end = l3 + get16(frame, l3 + 2);
    info.protocol = frame[l3 + 9];
    const unsigned flags = get16(frame, l3 + 6);
    info.fragment = (flags & 0x2000) || (flags & 0x1fff);
    info.later_fragment = (flags & 0x1fff) != 0;
    info.l4_offset = l3 + header;
  }

  // IPv6 and up to two extension headers
  if (type == kEtherIpv6 && size >= l3 + 40 && (frame[l3] >> 4) == 6) {
    info.key_type = kKeyIpv6;
    info.l3_end = l3 + 40 + get16(frame, l3 + 4);
    unsigned next = frame[l3 + 6];
    unsigned position = l3 + 40;
    for (unsigned count = 0; count < 2 && is_ipv6_extension(next) && position + 8 <= size; count++) {
      if (next == 44) {
        const unsigned field = get16(frame, position + 2);
        info.fragment = info.fragment || (field & 1) || (field >> 3);
        info.later_fragment = info.later_fragment || (field >> 3) != 0;
        next = frame[position];
        position += 8;
      } else {
        const unsigned length = (frame[position + 1] + 1) * 8;
        next = frame[position];
        position += length;
      }
    }
    info.protocol = next;
    info.l4_offset = position;
  }

  // L4 header present and whole
  if (info.key_type != kKeyNone && !info.later_fragment) {
    const unsigned p = info.protocol;
    const bool known = p == kProtoTcp || p == kProtoUdp ||
                       (p == kProtoIcmp && info.key_type == kKeyIpv4) ||
                       (p == kProtoIcmpv6 && info.key_type == kKeyIpv6);
    const unsigned end = info.l3_end < size ? info.l3_end : static_cast<unsigned>(size);
    info.has_l4 = known && info.l4_offset + l4_header_bytes(p) <= end;
    if (info.has_l4) info.tcp_flags = frame[info.l4_offset + (p == kProtoTcp ? 13 : 0)];
  }
  return info;
}

unsigned l4_checksum_offset(const HeaderInfo& info) {
  switch (info.protocol) {
    case kProtoTcp: return 16;
    case kProtoUdp: return 6;
    default: return 2;
  }
}

uint16_t ipv4_header_checksum(const Bytes& frame, const HeaderInfo& info) {
  return static_cast<uint16_t>(~ones_fold(ipv4_coverage_sum(frame, info)));
}

uint16_t l4_checksum(const Bytes& frame, const HeaderInfo& info) {
  const uint16_t value = static_cast<uint16_t>(~ones_fold(l4_coverage_sum(frame, info)));
  return (info.protocol == kProtoUdp && value == 0) ? 0xffff : value;
}

ChecksumView check_frame(const Bytes& frame) {
  ChecksumView view;
  const HeaderInfo info = parse_headers(frame);
  if (info.key_type == kKeyIpv4) {
    const unsigned length = (frame[info.l3_offset] & 0xf) * 4;
    const uint16_t total = ones_fold(ones_sum(&frame[info.l3_offset], length));
    view.ip = total == 0xffff ? kChecksumGood : kChecksumBad;
  }
  if (info.has_l4 && !info.fragment && info.l3_end <= frame.size()) {
    const unsigned field = info.l4_offset + l4_checksum_offset(info);
    const uint16_t stored = static_cast<uint16_t>(get16(frame, field));
    if (info.protocol == kProtoUdp && info.key_type == kKeyIpv4 && stored == 0) {
      view.l4 = kChecksumZero;
    } else {
      const uint16_t total = ones_add(ones_fold(l4_coverage_sum(frame, info)), stored);
      view.l4 = total == 0xffff ? kChecksumGood : kChecksumBad;
    }
  }
  return view;
}

EditedFrame punt_frame(const Bytes& frame, unsigned reason) {
  EditedFrame out;
  out.dest = kDestHost;
  out.reason = reason & 0xff;
  out.frame = frame;
  const ChecksumView view = check_frame(frame);
  out.well_formed = view.ip != kChecksumBad && view.l4 != kChecksumBad;
  return out;
}

EditedFrame edit_frame(const Bytes& frame, uint32_t result, const EditWords& edit) {
  EditedFrame out;
  const unsigned dest = result & 3;
  out.dest = (dest == kDestMac || dest == kDestHost) ? dest : unsigned{kDestDrop};
  out.reason = out.dest == kDestHost ? (result >> 2) & 0x3f : 0;
  if (out.dest == kDestDrop) return out;

  const HeaderInfo original = parse_headers(frame);
  const ChecksumView incoming = check_frame(frame);
  out.well_formed = incoming.ip != kChecksumBad && incoming.l4 != kChecksumBad;
  Bytes f = frame;
  auto wants = [result](unsigned bit) { return ((result >> bit) & 1) != 0; };

  // VLAN pop, then push
  int shift = 0;
  if (wants(kResVlanPop) && original.vlans > 0) {
    f.erase(f.begin() + 12, f.begin() + 16);
    shift -= 4;
  }
  if (wants(kResVlanPush)) {
    const unsigned tci = edit[17 - 8] & 0xffff;
    const uint8_t tag[4] = {0x81, 0x00, static_cast<uint8_t>(tci >> 8), static_cast<uint8_t>(tci)};
    f.insert(f.begin() + 12, tag, tag + 4);
    shift += 4;
  }
  HeaderInfo info = original;
  info.l3_offset += shift;
  info.l4_offset += shift;
  info.l3_end += shift;

  // MAC rewrite
  for (unsigned i = 0; i < 6; i++) {
    if (wants(kResDstMac)) f[i] = bank_byte(edit, 72 + i);
    if (wants(kResSrcMac)) f[6 + i] = bank_byte(edit, 80 + i);
  }

  // Remember the covered sums before the L3 and L4 edits
  const bool ipv4 = info.key_type == kKeyIpv4;
  const bool ipv6 = info.key_type == kKeyIpv6;
  const bool l4_sum = info.has_l4 && (info.protocol == kProtoTcp || info.protocol == kProtoUdp ||
                                      info.protocol == kProtoIcmpv6);
  const bool l4_whole = l4_sum && info.l3_end <= f.size();
  const uint16_t old_ip_sum = ipv4 ? ones_fold(ipv4_coverage_sum(f, info)) : 0;
  uint16_t old_l4_sum = 0;
  if (l4_whole) old_l4_sum = ones_fold(l4_coverage_sum(f, info));

  // Addresses and ports
  const unsigned address_bytes = ipv4 ? 4 : 16;
  const unsigned source = info.l3_offset + (ipv4 ? 12 : 8);
  const unsigned target = info.l3_offset + (ipv4 ? 16 : 24);
  for (unsigned i = 0; (ipv4 || ipv6) && i < address_bytes; i++) {
    if (wants(kResSrcAddr)) f[source + i] = bank_byte(edit, 32 + i);
    if (wants(kResDstAddr)) f[target + i] = bank_byte(edit, 48 + i);
  }
  const bool ports = info.has_l4 && (info.protocol == kProtoTcp || info.protocol == kProtoUdp);
  if (ports && wants(kResSrcPort)) put16(f, info.l4_offset, edit[16 - 8] & 0xffff);
  if (ports && wants(kResDstPort)) put16(f, info.l4_offset + 2, edit[16 - 8] >> 16);

  // TTL or hop limit
  const unsigned ttl = info.l3_offset + (ipv4 ? 8 : 7);
  if ((ipv4 || ipv6) && wants(kResTtlDec) && f[ttl] > 0) f[ttl]--;

  // DSCP, keeping ECN
  const unsigned dscp = (result >> 16) & 0x3f;
  if (ipv4 && wants(kResDscp)) f[info.l3_offset + 1] = static_cast<uint8_t>((dscp << 2) | (f[info.l3_offset + 1] & 3));
  if (ipv6 && wants(kResDscp)) {
    const unsigned l3 = info.l3_offset;
    const unsigned traffic_class = (((f[l3] & 0xf) << 4) | (f[l3 + 1] >> 4));
    const unsigned updated = (dscp << 2) | (traffic_class & 3);
    f[l3] = static_cast<uint8_t>((f[l3] & 0xf0) | (updated >> 4));
    f[l3 + 1] = static_cast<uint8_t>(((updated & 0xf) << 4) | (f[l3 + 1] & 0xf));
  }

  // IPv4 header checksum
  if (ipv4) {
    update_checksum(f, info.l3_offset + 10, old_ip_sum, ones_fold(ipv4_coverage_sum(f, info)), false, true,
                    out);
  }

  // L4 checksum. A zero UDP checksum over IPv4 means none and stays zero.
  if (l4_whole) {
    const unsigned field = info.l4_offset + l4_checksum_offset(info);
    const bool udp = info.protocol == kProtoUdp;
    const bool no_checksum = udp && ipv4 && get16(f, field) == 0;
    const uint16_t new_l4_sum = ones_fold(l4_coverage_sum(f, info));
    if (!no_checksum) update_checksum(f, field, old_l4_sum, new_l4_sum, udp, !info.fragment, out);
  }

  out.frame = f;
  return out;
}

bool edit_matches(const EditedFrame& expected, const Bytes& seen, std::string* difference) {
  char text[160];
  if (seen.size() != expected.frame.size()) {
    std::snprintf(text, sizeof text, "length %zu, expected %zu", seen.size(), expected.frame.size());
    if (difference) *difference = text;
    return false;
  }
  for (size_t i = 0; i < seen.size(); i++) {
    if (seen[i] == expected.frame[i]) continue;
    bool excused = false;
    for (unsigned field : expected.either_zero) {
      if (i != field && i != field + 1) continue;
      const unsigned a = get16(seen, field);
      const unsigned b = get16(expected.frame, field);
      excused = (a == 0 || a == 0xffff) && (b == 0 || b == 0xffff);
    }
    if (excused) continue;
    std::snprintf(text, sizeof text, "byte %zu is 0x%02x, expected 0x%02x", i, seen[i], expected.frame[i]);
    if (difference) *difference = text;
    return false;
  }
  return true;
}

}  // namespace kn
