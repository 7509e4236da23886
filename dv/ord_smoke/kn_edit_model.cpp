// Back-end edit model
#include "kn_edit_model.h"

#include <algorithm>

namespace kn {
namespace {

uint16_t Get16(const std::vector<uint8_t>& f, int pos) {
  return static_cast<uint16_t>((f[pos] << 8) | f[pos + 1]);
}

void Put16(std::vector<uint8_t>& f, int pos, uint16_t value) {
  f[pos] = static_cast<uint8_t>(value >> 8);
  f[pos + 1] = static_cast<uint8_t>(value);
}

uint16_t OnesAdd(uint16_t a, uint16_t b) {
  uint32_t sum = static_cast<uint32_t>(a) + b;
  return static_cast<uint16_t>((sum & 0xFFFF) + (sum >> 16));
}

// RFC 1624 equation 3: HC' = ~(~HC + ~m + m')
uint16_t Incremental(uint16_t checksum, uint16_t old_word, uint16_t new_word) {
  uint16_t sum = OnesAdd(static_cast<uint16_t>(~checksum), static_cast<uint16_t>(~old_word));
  sum = OnesAdd(sum, new_word);
  return static_cast<uint16_t>(~sum);
}

struct Layout {
  bool ipv4 = false;
  bool ipv6 = false;
  bool tcp = false;
  bool udp = false;
  bool icmpv6 = false;
  int l3 = 0;
  int l4 = 0;
};

Layout Classify(const std::vector<uint8_t>& f, uint32_t info) {
  Layout lay;
  int l3 = (info >> kInfoL3) & 0xFF;
  int l4 = (info >> kInfoL4) & 0xFF;
  int proto = (info >> kInfoProto) & 0xFF;
  lay.l3 = l3;
  lay.l4 = l4;
  if (l3 != 14 && l3 != 18 && l3 != 22) return lay;
  if (l4 == 0 || l4 < l3 + 20) return lay;
  uint16_t ether_type = Get16(f, l3 - 2);
  lay.ipv4 = ether_type == 0x0800;
  lay.ipv6 = ether_type == 0x86DD;
  if (!lay.ipv4 && !lay.ipv6) return lay;

  // Walk the header chain to find a later fragment
  bool later = false;
  if (lay.ipv4) {
    later = (((f[l3 + 6] & 0x1F) << 8) | f[l3 + 7]) != 0;
  } else {
    int next = f[l3 + 6];
    int pos = l3 + 40;
    while (pos < l4) {
      int length = next == 44 ? 8 : (f[pos + 1] + 1) * 8;
      if (next == 44 && (Get16(f, pos + 2) >> 3) != 0) later = true;
      next = f[pos];
      pos += length;
    }
  }
  if (later) return lay;

  int window = std::min<int>(static_cast<int>(f.size()), 128);
  int room = window - l4;
  lay.tcp = proto == 6 && room >= 20;
  lay.udp = proto == 17 && room >= 8;
  lay.icmpv6 = lay.ipv6 && proto == 58 && room >= 8;
  return lay;
}

std::vector<uint8_t> EditFrame(const EditRecord& record, uint32_t r, int* shift) {
  std::vector<uint8_t> f = record.frame;
  Layout lay = Classify(f, record.hdr_info);
  bool ip = lay.ipv4 || lay.ipv6;
  int vlans = (record.hdr_info >> kInfoVlans) & 3;
  const uint8_t* e = record.edit;
  *shift = 0;

  // VLAN pop, then push
  if ((r >> 23) & 1) {
    if (vlans != 0) {
      f.erase(f.begin() + 12, f.begin() + 16);
      *shift -= 4;
    }
  }
  if ((r >> 22) & 1) {
    uint8_t tag[4] = {0x81, 0x00, e[37], e[36]};
    f.insert(f.begin() + 12, tag, tag + 4);
    *shift += 4;
  }
  int l3 = lay.l3 + *shift;
  int l4 = lay.l4 + *shift;

  // MAC rewrite
  if ((r >> 8) & 1) std::copy(e + 40, e + 46, f.begin());
  if ((r >> 9) & 1) std::copy(e + 48, e + 54, f.begin() + 6);

  // Address and port rewrite with incremental checksums
  int ip_sum = l3 + 10;
  int l4_sum = l4 + (lay.tcp ? 16 : lay.udp ? 6 : 2);
  bool l4_on = lay.tcp || lay.udp || lay.icmpv6;
  if (lay.udp && lay.ipv4 && Get16(f, l4_sum) == 0) l4_on = false;
  bool l4_touched = false;
  auto rewrite = [&](int pos, const uint8_t* value, int bytes, bool in_l4) {
    for (int i = 0; i < bytes; i += 2) {
      uint16_t old_word = Get16(f, pos + i);
      uint16_t new_word = static_cast<uint16_t>((value[i] << 8) | value[i + 1]);
      if (lay.ipv4) Put16(f, ip_sum, Incremental(Get16(f, ip_sum), old_word, new_word));
      if (l4_on && in_l4) {
        Put16(f, l4_sum, Incremental(Get16(f, l4_sum), old_word, new_word));
        l4_touched = true;
      }
      Put16(f, pos + i, new_word);
    }
  };
  int addr_bytes = lay.ipv4 ? 4 : 16;
  bool addr_in_l4 = lay.ipv6 || lay.tcp || lay.udp;
  if (((r >> 10) & 1) && ip) rewrite(lay.ipv4 ? l3 + 12 : l3 + 8, e + 0, addr_bytes, addr_in_l4);
  if (((r >> 11) & 1) && ip) rewrite(lay.ipv4 ? l3 + 16 : l3 + 24, e + 16, addr_bytes, addr_in_l4);
  auto rewrite_port = [&](int pos, uint16_t value) {
    uint16_t old_word = Get16(f, pos);
    if (l4_on) {
      Put16(f, l4_sum, Incremental(Get16(f, l4_sum), old_word, value));
      l4_touched = true;
    }
    Put16(f, pos, value);
  };
  if (((r >> 12) & 1) && (lay.tcp || lay.udp)) rewrite_port(l4, static_cast<uint16_t>(e[32] | (e[33] << 8)));
  if (((r >> 13) & 1) && (lay.tcp || lay.udp)) rewrite_port(l4 + 2, static_cast<uint16_t>(e[34] | (e[35] << 8)));
  if (l4_touched && lay.udp && Get16(f, l4_sum) == 0) Put16(f, l4_sum, 0xFFFF);

  // TTL or hop limit
  if (((r >> 14) & 1) && ip) {
    int pos = lay.ipv4 ? l3 + 8 : l3 + 7;
    if (f[pos] != 0) {
      if (lay.ipv4) {
        uint16_t old_word = Get16(f, pos);
        uint16_t new_word = static_cast<uint16_t>(old_word - 0x100);
        Put16(f, ip_sum, Incremental(Get16(f, ip_sum), old_word, new_word));
      }
      f[pos]--;
    }
  }

  // DSCP
  if (((r >> 15) & 1) && ip) {
    int dscp = (r >> 16) & 0x3F;
    if (lay.ipv4) {
      uint16_t old_word = Get16(f, l3);
      f[l3 + 1] = static_cast<uint8_t>((dscp << 2) | (f[l3 + 1] & 3));
      Put16(f, ip_sum, Incremental(Get16(f, ip_sum), old_word, Get16(f, l3)));
    } else {
      f[l3] = static_cast<uint8_t>((f[l3] & 0xF0) | (dscp >> 2));
      f[l3 + 1] = static_cast<uint8_t>(((dscp & 3) << 6) | (f[l3 + 1] & 0x3F));
    }
  }
  return f;
}

uint32_t Sum(const std::vector<uint8_t>& f, int begin, int end, uint32_t sum) {
  for (int i = begin; i < end; i += 2) {
    sum += static_cast<uint32_t>(f[i] << 8) | (i + 1 < end ? f[i + 1] : 0);
  }
  return sum;
}

uint16_t Fold(uint32_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(sum);
}

}  // namespace

std::vector<OutFrame> ExpectedOutputs(const EditRecord& record) {
  std::vector<OutFrame> outs;
  uint64_t ts = (record.timestamp & 0xFFFFFFFFFFFFull) << 16;
  if (record.punt_reason != 0) {
    OutFrame out;
    out.host = true;
    out.bytes = record.frame;
    out.tuser = ts | (static_cast<uint64_t>(record.punt_reason) << 8) | record.port;
    outs.push_back(out);
    return outs;
  }
  int count = std::min(record.results, 2);
  for (int k = 0; k < count; k++) {
    uint32_t r = record.result[k];
    int dest = r & 3;
    if (dest != 1 && dest != 2) continue;
    OutFrame out;
    out.host = dest == 2;
    out.bytes = EditFrame(record, r, &out.shift);
    out.tuser = out.host ? ts | (static_cast<uint64_t>((r >> 2) & 0x3F) << 8) | record.port : ts;
    outs.push_back(out);
  }
  return outs;
}

std::string VerifyChecksums(const std::vector<uint8_t>& f, int l3, int l4, int proto) {
  uint16_t ether_type = Get16(f, l3 - 2);
  bool ipv4 = ether_type == 0x0800;
  int l4_end;
  uint32_t pseudo = 0;
  if (ipv4) {
    int ihl = (f[l3] & 0xF) * 4;
    if (Fold(Sum(f, l3, l3 + ihl, 0)) != 0xFFFF) return "IPv4 header checksum";
    l4_end = l3 + Get16(f, l3 + 2);
    pseudo = Sum(f, l3 + 12, l3 + 20, 0) + proto + (l4_end - l4);
  } else {
    l4_end = l3 + 40 + Get16(f, l3 + 4);
    pseudo = Sum(f, l3 + 8, l3 + 40, 0) + proto + (l4_end - l4);
  }
  if (proto == 6 || proto == 17 || (proto == 58 && !ipv4)) {
    if (proto == 17 && ipv4 && Get16(f, l4 + 6) == 0) return "";
    if (Fold(Sum(f, l4, l4_end, pseudo)) != 0xFFFF) return "L4 checksum";
  }
  return "";
}

}  // namespace kn
