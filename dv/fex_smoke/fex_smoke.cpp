// kn_fex smoke test
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkn_fex.h"
#include "kn_coverage.h"
#include "kn_ucode.h"
#include "verilated.h"

typedef std::vector<uint8_t> Bytes;

static const int DESC_HEAD = 0, DESC_LEN = 11, DESC_PORT = 25, DESC_TS = 29, DESC_SEQ = 77,
                 DESC_SUM = 86, DESC_HOST = 102;
static const int PBUF_LATENCY = 3;
static const uint64_t WATCHDOG = 2000000;

static int passed = 0, failed = 0;

static void check(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed < 40) printf("FAIL: %s\n", what.c_str());
  }
}

// Bit access on Verilator wide signals
static void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) words[bit / 32] |= mask;
    else words[bit / 32] &= ~mask;
  }
}

static uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Packet building
static void put16(Bytes& b, uint16_t v) {
  b.push_back(v >> 8);
  b.push_back(v & 0xFF);
}

static void put32(Bytes& b, uint32_t v) {
  put16(b, v >> 16);
  put16(b, v & 0xFFFF);
}

static uint32_t sum16(const uint8_t* p, size_t n, uint32_t acc = 0) {
  for (size_t i = 0; i < n; i += 2) acc += (p[i] << 8) | (i + 1 < n ? p[i + 1] : 0);
  return acc;
}

static uint16_t fold(uint32_t s) {
  while (s >> 16) s = (s & 0xFFFF) + (s >> 16);
  return s;
}

struct Spec {
  int vlans = 0;
  bool third_tag = false;
  uint16_t ethertype = 0x0800;
  int ip = 4;  // 4, 6 or 0
  int ihl = 5;
  int proto = 6;
  int ext_count = 0;
  int ext_first = 0;  // 0 hop-by-hop, 60 destination options, 44 fragment
  int ext_len_units = 0;
  int frag_offset = 0;
  bool more_fragments = false;
  int payload = 6;
  int pad_to = 60;
  bool bad_ip_csum = false;
  bool bad_l4_csum = false;
  bool udp_zero_csum = false;
  int icmp_type = 8;
  int tcp_doff = 5;
  int total_len_delta = 0;
  int ip_version = -1;
  int udp_len_delta = 0;
  int trailer = 0;
  uint32_t src4 = 0x0A000001, dst4 = 0x0A000002;
  uint8_t src6[16], dst6[16];
  uint16_t sport = 1234, dport = 80;
};

static Bytes build(const Spec& s) {
  Bytes f;
  for (int i = 0; i < 6; i++) f.push_back(0x02);
  for (int i = 0; i < 6; i++) f.push_back(0x04 + i);
  int tags = s.vlans + (s.third_tag ? 1 : 0);
  for (int t = 0; t < tags; t++) {
    put16(f, t == 0 && tags > 1 ? 0x88A8 : 0x8100);
    put16(f, 0x0100 + t * 0x11);
  }
  put16(f, s.ip == 4 ? 0x0800 : s.ip == 6 ? 0x86DD : s.ethertype);
  if (s.ip == 0) {
    for (int i = 0; i < 28; i++) f.push_back(i);
    while ((int)f.size() < s.pad_to) f.push_back(0);
    return f;
  }

  // L4 segment
  Bytes l4;
  int l4_proto = s.proto;
  if (s.proto == 6) {
    put16(l4, s.sport);
    put16(l4, s.dport);
    put32(l4, 0x11223344);
    put32(l4, 0);
    l4.push_back(s.tcp_doff << 4);
    l4.push_back(0x12);
    put16(l4, 1000);
    put16(l4, 0);
    put16(l4, 0);
    for (int i = 20; i < s.tcp_doff * 4 && s.tcp_doff > 5; i++) l4.push_back(1);
  } else if (s.proto == 17) {
    put16(l4, s.sport);
    put16(l4, s.dport);
    put16(l4, 8 + s.payload + s.udp_len_delta);
    put16(l4, 0);
  } else if (s.proto == 1 || s.proto == 58) {
    l4.push_back(s.icmp_type);
    l4.push_back(0);
    put16(l4, 0);
    put16(l4, 0x4242);
    put16(l4, 7);
  }
  for (int i = 0; i < s.payload; i++) l4.push_back(0x30 + i);

  // Extension headers
  Bytes ext;
  int next = l4_proto;
  std::vector<int> chain;
  for (int e = 0; e < s.ext_count; e++) chain.push_back(e == 0 ? s.ext_first : 60);
  for (int e = (int)chain.size() - 1; e >= 0; e--) {
    Bytes h;
    h.push_back(next);
    if (chain[e] == 44) {
      h.push_back(0);
      put16(h, (s.frag_offset << 3) | (s.more_fragments ? 1 : 0));
      put32(h, 0x99);
    } else {
      int units = e == 0 ? s.ext_len_units : 0;
      h.push_back(units);
      for (int i = 2; i < (units + 1) * 8; i++) h.push_back(i == 2 ? 1 : 0);
    }
    h.insert(h.end(), ext.begin(), ext.end());
    ext = h;
    next = chain[e];
  }

  // L3 header
  Bytes ip;
  if (s.ip == 4) {
    int hl = s.ihl * 4;
    ip.push_back(((s.ip_version < 0 ? 4 : s.ip_version) << 4) | s.ihl);
    ip.push_back(0x28);
    put16(ip, hl + l4.size() + s.total_len_delta);
    put16(ip, 0x1234);
    put16(ip, (s.more_fragments ? 0x2000 : 0) | s.frag_offset);
    ip.push_back(64);
    ip.push_back(s.proto);
    put16(ip, 0);
    put32(ip, s.src4);
    put32(ip, s.dst4);
    while ((int)ip.size() < hl) ip.push_back(1);
    uint16_t c = ~fold(sum16(ip.data(), ip.size())) & 0xFFFF;
    if (s.bad_ip_csum) c ^= 0x0101;
    ip[10] = c >> 8;
    ip[11] = c & 0xFF;
  } else {
    ip.push_back(((s.ip_version < 0 ? 6 : s.ip_version) << 4) | 0x2);
    ip.push_back(0xA0);
    put16(ip, 0x0001);
    put16(ip, ext.size() + l4.size() + s.total_len_delta);
    ip.push_back(s.ext_count ? chain[0] : s.proto);
    ip.push_back(32);
    ip.insert(ip.end(), s.src6, s.src6 + 16);
    ip.insert(ip.end(), s.dst6, s.dst6 + 16);
  }

  // L4 checksum
  int csum_at = s.proto == 6 ? 16 : s.proto == 17 ? 6 : (s.proto == 1 || s.proto == 58) ? 2 : -1;
  if (csum_at >= 0 && (int)l4.size() > csum_at + 1) {
    uint32_t acc = sum16(l4.data(), l4.size());
    if (s.proto != 1) {
      if (s.ip == 4) {
        acc = sum16(&ip[12], 8, acc);
        acc += s.proto + l4.size();
      } else {
        acc = sum16(&ip[8], 32, acc);
        acc += s.proto + l4.size();
      }
    }
    uint16_t c = ~fold(acc) & 0xFFFF;
    if (s.proto == 17 && c == 0) c = 0xFFFF;
    if (s.udp_zero_csum) c = 0;
    if (s.bad_l4_csum) c ^= 0x0F0F;
    l4[csum_at] = c >> 8;
    l4[csum_at + 1] = c & 0xFF;
  }
  f.insert(f.end(), ip.begin(), ip.end());
  f.insert(f.end(), ext.begin(), ext.end());
  f.insert(f.end(), l4.begin(), l4.end());
  for (int i = 0; i < s.trailer; i++) f.push_back(0x5A + i);
  while ((int)f.size() < s.pad_to) f.push_back(0);
  return f;
}

// Descriptor frame sum, which stops at the L3 end of an IP frame that holds it
static uint16_t descriptor_sum(const Bytes& f) {
  size_t end = f.size();
  size_t l3 = 14;
  auto type_at = [&](size_t at) { return at + 1 < f.size() ? (f[at] << 8) | f[at + 1] : 0; };
  for (int tag = 0; tag < 2 && (type_at(l3 - 2) == 0x8100 || type_at(l3 - 2) == 0x88A8); tag++) l3 += 4;
  int type = type_at(l3 - 2);
  size_t l3_end = f.size();
  if (type == 0x0800) l3_end = l3 + type_at(l3 + 2);
  if (type == 0x86DD) l3_end = l3 + 40 + type_at(l3 + 4);
  if (l3_end < end) end = l3_end;
  return fold(sum16(f.data(), end));
}

// Reference parser written from the interface specification
struct Expect {
  uint32_t w[16];
  uint8_t key[40];
  uint64_t hash;
  int code;
};

static uint64_t crc64(uint64_t seed, const uint8_t* key) {
  const uint64_t poly = 0x42F0E1EBA9EA3693ull;
  uint64_t crc = seed;
  for (int i = 0; i < 40; i++)
    for (int b = 7; b >= 0; b--) {
      int fb = (int)((crc >> 63) & 1) ^ ((key[i] >> b) & 1);
      crc = (crc << 1) ^ (fb ? poly : 0);
    }
  return crc;
}

static Expect model(const Bytes& f, uint64_t seed, uint64_t actions, uint8_t port, uint64_t ts,
                    bool reissue, bool buffer_error) {
  Expect e;
  memset(&e, 0, sizeof e);
  int len = f.size();
  auto at = [&](int i) -> int { return (i < len && i < 128) ? f[i] : 0; };
  auto be = [&](int i) { return (at(i) << 8) | at(i + 1); };
  auto tpid = [](int t) { return t == 0x8100 || t == 0x88A8; };
  int code = 0, cls = 0, vlans = 0, l3type = 0, l3off = 0, l4off = 0, proto = 0;
  int outer = 0, inner = 0, etype = 0, tos = 0, ttl = 0, l4info = 0;
  bool l2ok = false, v4hdr = false, v4frag = false, nonfirst = false, fragmented = false;
  bool options = false, l4ok = false, csum_check = false, chain_ok = false;
  int ihl = 0, l3end = 0, sport = 0, dport = 0, kport_a = 0, kport_b = 0;
  uint32_t seq = 0;
  uint8_t src[16] = {0}, dst[16] = {0};

  // Ethernet
  if (len < 14) {
    code = 1;
  } else {
    int t0 = be(12), tags = 0;
    if (tpid(t0)) {
      tags = 1;
      if (tpid(be(16))) {
        tags = 2;
        if (tpid(be(20))) tags = 3;
      }
    }
    if (len < 14 + 4 * tags) code = 1;
    else if (tags == 3) code = 2;
    else {
      l2ok = true;
      vlans = tags;
      outer = tags ? be(14) : 0;
      inner = tags == 2 ? be(18) : 0;
      etype = be(12 + 4 * tags);
      l3off = 14 + 4 * tags;
    }
  }

  int l4kind = 0;  // 6, 17, 1, 58
  if (code == 0 && etype == 0x0806) cls = 10;
  else if (code == 0 && etype == 0x0800) {
    int o = l3off, avail = len - o;
    ihl = at(o) & 15;
    int ver = at(o) >> 4, tot = be(o + 2);
    if (avail < 20 || avail < ihl * 4) code = 3;
    else if (ver != 4) code = 4;
    else if (ihl < 5) code = 5;
    else {
      v4hdr = true;
      if (tot > avail) code = 7;
      else if (tot < ihl * 4) code = 8;
    }
    if (code == 0) {
      l3type = 1;
      chain_ok = true;
      tos = at(o + 1);
      ttl = at(o + 8);
      proto = at(o + 9);
      options = ihl > 5;
      int fo = be(o + 6) & 0x1FFF;
      v4frag = (be(o + 6) & 0x2000) || fo;
      nonfirst = fo != 0;
      fragmented = v4frag;
      for (int i = 0; i < 4; i++) {
        src[12 + i] = at(o + 12 + i);
        dst[12 + i] = at(o + 16 + i);
      }
      l3end = o + tot;
      l4off = o + ihl * 4;
      cls = 4;
      if (!nonfirst) l4kind = proto == 6 ? 6 : proto == 17 ? 17 : proto == 1 ? 1 : 0;
    }
  } else if (code == 0 && etype == 0x86DD) {
    int o = l3off, avail = len - o;
    int plen = be(o + 4);
    if (avail < 40) code = 9;
    else if ((at(o) >> 4) != 6) code = 10;
    else if (plen + 40 > avail) code = 11;
    else {
      l3type = 2;
      tos = ((at(o) & 15) << 4) | (at(o + 1) >> 4);
      ttl = at(o + 7);
      proto = at(o + 6);
      for (int i = 0; i < 16; i++) {
        src[i] = at(o + 8 + i);
        dst[i] = at(o + 24 + i);
      }
      l3end = o + 40 + plen;
      cls = 8;
      int p = o + 40, exts = 0;
      while (code == 0 && (proto == 0 || proto == 43 || proto == 60 || proto == 44)) {
        if (exts == 2) {
          code = 12;
          break;
        }
        int av = len - p;
        if (av < 2) { code = 13; break; }
        if (p + 2 > 128) { code = 20; break; }
        int el = proto == 44 ? 8 : (at(p + 1) + 1) * 8;
        if (av < el) { code = 13; break; }
        if (p + el > 128) { code = 20; break; }
        if (proto == 44) {
          int fo = be(p + 2) >> 3;
          if (fo) nonfirst = true;
          if (fo || (at(p + 3) & 1)) fragmented = true;
        }
        proto = at(p);
        p += el;
        exts++;
      }
      chain_ok = code == 0;
      l4off = p;
      if (code == 0 && !nonfirst) l4kind = proto == 6 ? 6 : proto == 17 ? 17 : proto == 58 ? 58 : 0;
    }
  } else if (code == 0) {
    cls = 0;
  }

  // L4
  if (code == 0 && l4kind) {
    int o = l4off, room = l3end - o;
    if (l4kind == 6) {
      int doff = at(o + 12) >> 4;
      if (room < 20) code = 14;
      else if (o + 20 > 128) code = 20;
      else if (doff < 5 || room < doff * 4) code = 15;
      else {
        sport = be(o), dport = be(o + 2);
        seq = ((uint32_t)be(o + 4) << 16) | be(o + 6);
        l4info = at(o + 13);
        kport_a = sport, kport_b = dport;
        cls = l3type == 1 ? 1 : 5;
      }
    } else if (l4kind == 17) {
      int ulen = be(o + 4);
      if (room < 8) code = 16;
      else if (o + 8 > 128) code = 20;
      else if (ulen < 8 || ulen > room) code = 17;
      else {
        sport = be(o), dport = be(o + 2);
        kport_a = sport, kport_b = dport;
        cls = l3type == 1 ? 2 : 6;
      }
    } else {
      if (room < 8) code = 18;
      else if (o + 8 > 128) code = 20;
      else {
        l4info = at(o);
        bool echo = l4kind == 1 ? (l4info == 8 || l4info == 0) : (l4info == 128 || l4info == 129);
        if (echo) sport = kport_a = kport_b = be(o + 4);
        cls = l3type == 1 ? 3 : 7;
      }
    }
    if (code == 0) {
      l4ok = true;
      bool udp_zero = l4kind == 17 && f[o + 6] == 0 && f[o + 7] == 0;
      csum_check = l4kind != 1 && !fragmented && !udp_zero;
    }
  }

  // Checksums
  bool ip_bad = false, l4_bad = false;
  if (v4hdr) {
    uint16_t s = fold(sum16(&f[l3off], ihl * 4));
    ip_bad = s != 0xFFFF;
  }
  if (csum_check) {
    uint32_t acc = sum16(&f[l4off], l3end - l4off);
    for (int i = 0; i < 16; i += 2) acc += (src[i] << 8) + src[i + 1] + (dst[i] << 8) + dst[i + 1];
    acc += proto + (l3end - l4off);
    l4_bad = fold(acc) != 0xFFFF;
  }
  if (buffer_error) code = 21;
  else if (code >= 1 && code <= 5) ;
  else if (ip_bad) code = 6;
  else if (code) ;
  else if (l4_bad) code = 19;

  // Key, never for a malformed IP header, which includes a bad IPv4 header checksum
  int action = (actions >> (2 * code)) & 3;
  bool has_key = chain_ok && !nonfirst && code != 6 && (code == 0 || action == 0);
  bool swap = false;
  if (has_key) {
    uint8_t a[18], b[18];
    memcpy(a, src, 16);
    memcpy(b, dst, 16);
    a[16] = kport_a >> 8, a[17] = kport_a & 0xFF;
    b[16] = kport_b >> 8, b[17] = kport_b & 0xFF;
    swap = memcmp(a, b, 18) > 0;
    const uint8_t* ka = swap ? b : a;
    const uint8_t* kb = swap ? a : b;
    memcpy(e.key, ka, 16);
    memcpy(e.key + 16, kb, 16);
    memcpy(e.key + 32, ka + 16, 2);
    memcpy(e.key + 34, kb + 16, 2);
    e.key[36] = proto;
    e.key[37] = l3type;
    e.hash = crc64(seed, e.key);
  }

  // Field vector
  e.code = code;
  e.w[0] = ((code ? 9 : cls) << 4) | (code << 8) | (port << 16) | ((has_key && swap) << 20) |
           ((has_key ? l3type : 0) << 21) | (vlans << 24) | ((l3type == 1 && options) << 26) |
           ((l3type == 1 && v4frag) << 27) | (reissue << 28);
  e.w[1] = (len & 0x3FFF) | (l2ok ? etype << 16 : 0);
  e.w[2] = (uint32_t)ts;
  e.w[3] = (uint32_t)((ts >> 32) & 0xFFFF) | (outer << 16);
  e.w[4] = inner | (ttl << 16) | (tos << 24);
  e.w[5] = (chain_ok ? proto : 0) | ((l4ok ? l4info : 0) << 8) | ((l2ok ? l3off : 0) << 16) |
           ((chain_ok ? l4off & 0xFF : 0) << 24);
  e.w[6] = l4ok ? (sport | (dport << 16)) : 0;
  e.w[7] = (l4ok && proto == 6) ? seq : 0;
  int addr_at = l3type == 1 ? 12 : 0, addr_len = l3type == 1 ? 4 : l3type == 2 ? 16 : 0;
  for (int i = 0; i < addr_len; i++) {
    e.w[8 + i / 4] |= src[addr_at + i] << (8 * (i % 4));
    e.w[12 + i / 4] |= dst[addr_at + i] << (8 * (i % 4));
  }
  return e;
}

// Testbench
struct Packet {
  Bytes frame;
  uint32_t seq;
  uint8_t port;
  uint64_t ts;
  uint16_t cell;
  bool reissue;
  bool buffer_error;
  int ctx;
  std::string name;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vkn_fex> dut;
  uint64_t cycle = 0;
  uint64_t seed = 0x0123456789ABCDEFull;
  uint64_t actions = 0;
  std::mt19937 rng{12345};
  std::deque<Packet> rx_queue;
  std::deque<Packet> rei_queue;
  std::deque<int> free_ctx;
  std::map<int, Packet> in_flight;
  std::deque<uint32_t> new_order;
  std::map<uint16_t, Bytes> cells;
  std::map<uint16_t, int> cell_uncorr;
  uint32_t next_seq = 0;
  int ready_percent = 100;
  int ctx_percent = 100;
  uint64_t outputs = 0;
  uint64_t malformed_events = 0;
  uint64_t expected_malformed = 0;
  std::deque<std::pair<uint64_t, uint16_t>> pbuf_pipe;
  bool rei_active = false;
  uint64_t last_accept_cycle = 0, last_output_cycle = 0;

  Bench() {
    context.reset(new VerilatedContext);
    dut.reset(new Vkn_fex(context.get()));
    for (int i = 0; i < 256; i++) free_ctx.push_back(i);
  }

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    cycle++;
    if (cycle > WATCHDOG) {
      printf("FAIL: watchdog at cycle %llu\n", (unsigned long long)cycle);
      printf("%d passed, %d failed\n", passed, failed + 1);
      exit(1);
    }
  }

  void reset() {
    dut->rst_n = 0;
    dut->rx_fex_valid = 0;
    dut->dsp_fex_ctx_valid = 0;
    dut->dsp_fex_rei_valid = 0;
    dut->fex_pbuf_rd_ready = 0;
    dut->pbuf_fex_rd_valid = 0;
    dut->fex_dsp_ready = 0;
    dut->csr_ucode_we = 0;
    dut->csr_ucode_re = 0;
    dut->cfg_seed = seed;
    dut->cfg_mal_action = actions;
    for (int i = 0; i < 4; i++) tick();
    dut->rst_n = 1;
    for (int i = 0; i < 2; i++) tick();
  }

  void load_ucode() {
    for (unsigned a = 0; a < KN_UCODE_WORDS; a++) {
      dut->csr_ucode_we = 1;
      dut->csr_ucode_addr = a;
      dut->csr_ucode_wdata = a < KN_UC_PROGRAM_LEN ? kn_ucode_program[a] : 0;
      tick();
    }
    dut->csr_ucode_we = 0;
    int mismatches = 0;
    for (unsigned a = 0; a < KN_UCODE_WORDS; a++) {
      dut->csr_ucode_re = 1;
      dut->csr_ucode_addr = a;
      tick();
      dut->csr_ucode_re = 0;
      dut->eval();
      uint32_t want = a < KN_UC_PROGRAM_LEN ? kn_ucode_program[a] : 0;
      if (!dut->fex_csr_rvalid || dut->fex_csr_rdata != want) mismatches++;
    }
    check(mismatches == 0, "microcode read-back");
    printf("  microcode loaded, %d read-back mismatches\n", mismatches);
  }

  void queue(const Bytes& frame, const std::string& name) {
    Packet p;
    p.frame = frame;
    p.seq = next_seq++ & 511;
    p.port = rng() & 15;
    p.ts = ((uint64_t)rng() << 16) ^ rng();
    p.ts &= 0xFFFFFFFFFFFFull;
    p.cell = rng() & 2047;
    p.reissue = false;
    p.buffer_error = false;
    p.ctx = -1;
    p.name = name;
    rx_queue.push_back(p);
  }

  void drive_desc(uint32_t* desc, const Packet& p) {
    memset(desc, 0, 16);
    uint32_t sum = descriptor_sum(p.frame);
    set_bits(desc, DESC_HEAD, 11, p.cell);
    set_bits(desc, DESC_LEN, 14, p.frame.size());
    set_bits(desc, DESC_PORT, 4, p.port);
    set_bits(desc, DESC_TS, 48, p.ts);
    set_bits(desc, DESC_SEQ, 9, p.seq);
    set_bits(desc, DESC_SUM, 16, sum);
    set_bits(desc, DESC_HOST, 1, 0);
  }

  // One cycle of every model around the DUT
  void step() {
    // Inputs for this cycle
    dut->dsp_fex_ctx_valid = !free_ctx.empty() && (int)(rng() % 100) < ctx_percent;
    dut->dsp_fex_ctx = free_ctx.empty() ? 0 : free_ctx.front();
    dut->rx_fex_valid = !rx_queue.empty();
    if (!rx_queue.empty()) {
      const Packet& p = rx_queue.front();
      drive_desc(dut->rx_fex_desc.data(), p);
      for (int i = 0; i < 32; i++) dut->rx_fex_hdr[i] = 0;
      for (size_t i = 0; i < p.frame.size() && i < 128; i++)
        set_bits(dut->rx_fex_hdr.data(), 8 * i, 8, p.frame[i]);
    }
    dut->dsp_fex_rei_valid = !rei_queue.empty();
    if (!rei_queue.empty()) {
      drive_desc(dut->dsp_fex_rei_desc.data(), rei_queue.front());
      dut->dsp_fex_rei_ctx = rei_queue.front().ctx;
    }
    dut->fex_pbuf_rd_ready = (rng() % 4) != 0;
    dut->fex_dsp_ready = (int)(rng() % 100) < ready_percent;
    dut->pbuf_fex_rd_valid = 0;
    if (!pbuf_pipe.empty() && pbuf_pipe.front().first == cycle) {
      uint16_t cell = pbuf_pipe.front().second;
      pbuf_pipe.pop_front();
      dut->pbuf_fex_rd_valid = 1;
      Bytes& data = cells[cell];
      for (int i = 0; i < 32; i++) dut->pbuf_fex_rd_data[i] = 0xDEADBEEF;
      for (size_t i = 0; i < data.size() && i < 128; i++)
        set_bits(dut->pbuf_fex_rd_data.data(), 8 * i, 8, data[i]);
      dut->pbuf_fex_rd_uncorr = cell_uncorr[cell];
      dut->pbuf_fex_rd_next = 0;
    }
    dut->eval();

    // Sample handshakes before the edge
    bool ctx_take = dut->dsp_fex_ctx_valid && dut->dsp_fex_ctx_ready;
    bool rx_take = dut->rx_fex_valid && dut->rx_fex_ready;
    bool rei_take = dut->dsp_fex_rei_valid && dut->dsp_fex_rei_ready;
    bool rd_take = dut->fex_pbuf_rd_valid && dut->fex_pbuf_rd_ready;
    uint16_t rd_cell = dut->fex_pbuf_rd_cell;
    bool out_take = dut->fex_dsp_valid && dut->fex_dsp_ready;
    if (out_take) take_output();
    if (dut->cnt_event & (1u << 7)) malformed_events++;

    if (ctx_take) {
      held_ctx = free_ctx.front();
      free_ctx.pop_front();
    }
    if (rx_take) {
      Packet p = rx_queue.front();
      rx_queue.pop_front();
      p.ctx = held_ctx_before;
      check(held_ctx_before >= 0, "frame accepted without a context");
      held_ctx_before = -1;
      check(in_flight.count(p.ctx) == 0, "context used twice");
      in_flight[p.ctx] = p;
      new_order.push_back(p.seq);
      last_accept_cycle = cycle;
    }
    if (rei_take) {
      Packet p = rei_queue.front();
      rei_queue.pop_front();
      in_flight[p.ctx] = p;
    }
    if (rd_take) pbuf_pipe.push_back({cycle + PBUF_LATENCY, rd_cell});
    tick();
    if (ctx_take) held_ctx_before = held_ctx;
  }

  int held_ctx = -1;
  int held_ctx_before = -1;

  void take_output() {
    int ctx = dut->fex_dsp_ctx;
    outputs++;
    last_output_cycle = cycle;
    auto it = in_flight.find(ctx);
    if (it == in_flight.end()) {
      check(false, "output with an unknown context " + std::to_string(ctx));
      return;
    }
    Packet p = it->second;
    in_flight.erase(it);
    bool reissue = dut->fex_dsp_reissue;
    check(reissue == p.reissue, p.name + ": reissue flag");
    uint32_t seq = get_bits(dut->fex_dsp_desc.data(), DESC_SEQ, 9);
    check(seq == p.seq, p.name + ": descriptor");
    if (!reissue) {
      check(!new_order.empty() && new_order.front() == seq, p.name + ": entry order");
      if (!new_order.empty()) new_order.pop_front();
      free_ctx.push_back(ctx);
    }
    Expect e = model(p.frame, seed, actions, p.port, p.ts, p.reissue, p.buffer_error);
    if (e.code) expected_malformed++;
    bool ok = true;
    char msg[256];
    for (int w = 0; w < 16; w++) {
      uint32_t got = dut->fex_dsp_fields[w];
      if (got != e.w[w]) {
        snprintf(msg, sizeof msg, "%s: word %d expected %08x seen %08x", p.name.c_str(), w,
                 e.w[w], got);
        check(false, msg);
        ok = false;
      }
    }
    for (int b = 0; b < 40; b++) {
      uint32_t got = get_bits(dut->fex_dsp_key.data(), 8 * b, 8);
      if (got != e.key[b]) {
        snprintf(msg, sizeof msg, "%s: key byte %d expected %02x seen %02x", p.name.c_str(), b,
                 e.key[b], got);
        check(false, msg);
        ok = false;
        break;
      }
    }
    if ((uint64_t)dut->fex_dsp_hash != e.hash) {
      snprintf(msg, sizeof msg, "%s: hash expected %016llx seen %016llx", p.name.c_str(),
               (unsigned long long)e.hash, (unsigned long long)dut->fex_dsp_hash);
      check(false, msg);
      ok = false;
    }
    if (ok) passed++;
    if (verbose)
      printf("    %-24s class %2u code %2u key type %u hash %016llx %s\n", p.name.c_str(),
             (unsigned)((dut->fex_dsp_fields[0] >> 4) & 15), (unsigned)((dut->fex_dsp_fields[0] >> 8) & 31),
             (unsigned)((dut->fex_dsp_fields[0] >> 21) & 3), (unsigned long long)dut->fex_dsp_hash,
             ok ? "ok" : "MISMATCH");
  }

  bool verbose = false;

  void drain() {
    uint64_t start = cycle;
    while ((!rx_queue.empty() || !rei_queue.empty() || !in_flight.empty()) &&
           cycle - start < 200000)
      step();
    check(rx_queue.empty() && in_flight.empty(), "drain");
  }
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;
  printf("kn_fex smoke test\n");
  tb.reset();
  tb.load_ucode();

  // Directed cases
  printf("  directed headers\n");
  Spec base;
  for (int i = 0; i < 16; i++) {
    base.src6[i] = 0x20 + i;
    base.dst6[i] = (i == 15) ? 1 : 0x20 + i;
  }
  struct Case {
    std::string name;
    Spec spec;
  };
  std::vector<Case> cases;
  auto add = [&](const std::string& n, Spec s) { cases.push_back({n, s}); };
  Spec s;
  s = base; add("ipv4_tcp", s);
  s = base; s.proto = 17; add("ipv4_udp", s);
  s = base; s.proto = 17; s.udp_zero_csum = true; add("ipv4_udp_zero_csum", s);
  s = base; s.proto = 1; add("ipv4_icmp_echo", s);
  s = base; s.proto = 1; s.icmp_type = 3; add("ipv4_icmp_unreach", s);
  s = base; s.proto = 47; add("ipv4_gre", s);
  s = base; s.ihl = 8; add("ipv4_options", s);
  s = base; s.vlans = 1; add("vlan1_tcp", s);
  s = base; s.vlans = 2; add("vlan2_tcp", s);
  s = base; s.vlans = 2; s.third_tag = true; add("vlan3", s);
  s = base; s.ip = 0; s.ethertype = 0x0806; add("arp", s);
  s = base; s.ip = 0; s.ethertype = 0x88CC; add("lldp", s);
  s = base; s.src4 = 0x0A000009; add("ipv4_tcp_swapped", s);
  s = base; s.ip = 6; add("ipv6_tcp", s);
  s = base; s.ip = 6; s.proto = 17; add("ipv6_udp", s);
  s = base; s.ip = 6; s.proto = 58; s.icmp_type = 128; add("ipv6_icmp_echo", s);
  s = base; s.ip = 6; s.ext_count = 2; s.ext_first = 0; add("ipv6_two_ext_tcp", s);
  s = base; s.ip = 6; s.ext_count = 3; add("ipv6_three_ext", s);
  s = base; s.ip = 6; s.ext_count = 1; s.ext_first = 44; s.frag_offset = 100; add("ipv6_frag_later", s);
  s = base; s.ip = 6; s.ext_count = 1; s.ext_first = 44; s.more_fragments = true; add("ipv6_frag_first", s);
  s = base; s.ip = 6; s.ext_count = 1; s.ext_len_units = 9; add("ipv6_beyond_window", s);
  s = base; s.frag_offset = 10; add("ipv4_frag_later", s);
  s = base; s.more_fragments = true; add("ipv4_frag_first", s);
  s = base; s.bad_ip_csum = true; add("ipv4_bad_csum", s);
  s = base; s.bad_l4_csum = true; add("ipv4_tcp_bad_csum", s);
  s = base; s.proto = 17; s.bad_l4_csum = true; add("ipv4_udp_bad_csum", s);
  s = base; s.ip = 6; s.proto = 58; s.bad_l4_csum = true; add("ipv6_icmp_bad_csum", s);
  s = base; s.total_len_delta = 200; add("ipv4_len_long", s);
  s = base; s.ip_version = 6; add("ipv4_version", s);
  s = base; s.ihl = 4; add("ipv4_ihl", s);
  s = base; s.tcp_doff = 3; add("tcp_offset", s);
  s = base; s.proto = 17; s.udp_len_delta = 20; add("udp_len", s);
  s = base; s.payload = 0; s.proto = 17; s.pad_to = 60; add("udp_padded", s);
  s = base; s.payload = 3; s.proto = 17; s.pad_to = 60; add("udp_odd_padded", s);
  s = base; s.payload = 1000; add("ipv4_tcp_long", s);
  s = base; s.ip = 6; s.payload = 500; s.vlans = 2; add("ipv6_tcp_long", s);
  s = base; s.ip = 6; s.total_len_delta = 100; add("ipv6_len_long", s);
  s = base; s.ihl = 15; s.bad_ip_csum = true; s.total_len_delta = 300; add("ipv4_csum_before_len", s);
  s = base; s.payload = 200; s.trailer = 40; add("ipv4_tcp_trailer", s);
  s = base; s.payload = 200; s.trailer = 40; s.bad_l4_csum = true; add("ipv4_tcp_trailer_bad_csum", s);
  s = base; s.proto = 17; s.payload = 151; s.trailer = 7; s.bad_l4_csum = true; add("ipv4_udp_trailer_bad_csum", s);
  s = base; s.ip = 6; s.vlans = 1; s.proto = 17; s.payload = 99; s.trailer = 33; add("ipv6_udp_trailer", s);
  s = base; s.ip = 6; s.vlans = 2; s.proto = 17; s.ext_count = 1; s.ext_first = 0; s.ext_len_units = 7;
  s.payload = 20; s.pad_to = 0; add("beyond_udp", s);
  tb.verbose = true;
  for (auto& c : cases) tb.queue(build(c.spec), c.name);
  {
    Bytes runt(12, 0xAA);
    tb.queue(runt, "l2_trunc");
  }
  tb.drain();
  tb.verbose = false;
  printf("  directed: %d passed, %d failed so far\n", passed, failed);

  // Random mix under backpressure, with random malformed actions
  printf("  random mix under backpressure\n");
  tb.ready_percent = 60;
  tb.ctx_percent = 70;
  for (int round = 0; round < 3; round++) {
    tb.actions = ((uint64_t)tb.rng() << 32) | tb.rng();
    tb.dut->cfg_mal_action = tb.actions;
    tb.seed = ((uint64_t)tb.rng() << 32) | tb.rng();
    tb.dut->cfg_seed = tb.seed;
    for (int n = 0; n < 400; n++) {
      const Case& c = cases[tb.rng() % cases.size()];
      Spec r = c.spec;
      r.sport = tb.rng();
      r.dport = tb.rng();
      r.src4 = tb.rng();
      r.dst4 = tb.rng();
      r.payload = (r.payload > 20) ? r.payload : tb.rng() % 40;
      tb.queue(build(r), c.name + "_random");
    }
    tb.drain();
  }
  printf("  random: %d passed, %d failed so far\n", passed, failed);

  // Reissue, with and without an uncorrectable read
  printf("  reissue\n");
  tb.ready_percent = 100;
  tb.ctx_percent = 100;
  for (int n = 0; n < 8; n++) {
    Packet p;
    Spec r = base;
    r.ip = (n & 1) ? 6 : 4;
    p.frame = build(r);
    p.seq = 400 + n;
    p.port = 3;
    p.ts = 1000 + n;
    p.cell = 100 + n;
    p.reissue = true;
    p.buffer_error = n >= 6;
    p.ctx = 200 + n;
    p.name = "reissue" + std::to_string(n);
    tb.cells[p.cell] = p.frame;
    tb.cell_uncorr[p.cell] = n == 6 ? 1 : n == 7 ? 2 : 0;
    tb.rei_queue.push_back(p);
    tb.queue(build(base), "beside_reissue");
  }
  tb.drain();
  printf("  reissue: %d passed, %d failed so far\n", passed, failed);

  // Rate at 64 bytes, Ethernet, IPv4 and TCP
  printf("  rate measurements\n");
  auto measure = [&](Spec r, const std::string& name, int count) {
    Bytes f = build(r);
    for (int n = 0; n < count; n++) tb.queue(f, name);
    uint64_t start = tb.cycle, first = 0;
    uint64_t out_start = tb.outputs;
    bool seen_first = false;
    while (!tb.rx_queue.empty() || !tb.in_flight.empty()) {
      tb.step();
      if (!seen_first && tb.outputs > out_start) {
        first = tb.cycle - start;
        seen_first = true;
      }
    }
    double rate = (double)(tb.last_accept_cycle - start) / (count - 1);
    printf("    %-28s %4zu bytes: %.2f cycles per packet, first out after %llu cycles\n",
           name.c_str(), f.size(), rate, (unsigned long long)first);
    return rate;
  };
  Spec r = base;
  r.payload = 6;
  double rate_tcp = measure(r, "ipv4_tcp", 1000);
  check(rate_tcp <= 3.01, "ipv4_tcp rate");
  r.vlans = 2;
  double rate_vlan = measure(r, "vlan2_ipv4_tcp", 1000);
  check(rate_vlan <= 3.01, "vlan2_ipv4_tcp rate");
  r = base;
  r.ip = 6;
  r.vlans = 2;
  r.ext_count = 2;
  r.payload = 0;
  r.pad_to = 0;
  Bytes deep = build(r);
  double line = (deep.size() + 20) * 8 / 100e9 * 575e6;
  double rate_deep = measure(r, "vlan2_ipv6_2ext_tcp", 1000);
  printf("    line rate at %zu bytes is one frame per %.2f cycles\n", deep.size(), line);
  check(rate_deep <= line, "deepest stack at line rate");

  // Single packet latency
  Spec one = base;
  tb.queue(build(one), "latency");
  uint64_t accepted = 0;
  while (!tb.in_flight.empty() || !tb.rx_queue.empty()) {
    tb.step();
    if (!accepted && tb.rx_queue.empty()) accepted = tb.cycle;
  }
  printf("    latency from acceptance to output: %llu cycles\n",
         (unsigned long long)(tb.last_output_cycle - (accepted - 1)));

  check(tb.malformed_events == tb.expected_malformed, "MALFORMED count events");
  printf("  MALFORMED events %llu, expected %llu\n", (unsigned long long)tb.malformed_events,
         (unsigned long long)tb.expected_malformed);
  tb.dut->final();
  kn_coverage_write(tb.context.get());
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
