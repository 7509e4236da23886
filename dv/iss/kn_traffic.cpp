// Bank inputs for the firmware applications
#include "kn_traffic.h"

#include <cstring>

namespace kn {

namespace {

constexpr uint8_t kTcp = 6;
constexpr uint8_t kUdp = 17;
constexpr uint8_t kIcmp = 1;
constexpr uint8_t kIcmp6 = 58;
constexpr uint8_t kGre = 47;

constexpr uint8_t kFin = 0x01;
constexpr uint8_t kSyn = 0x02;
constexpr uint8_t kRst = 0x04;
constexpr uint8_t kPsh = 0x08;
constexpr uint8_t kAck = 0x10;

uint32_t le_word(const uint8_t *bytes) {
  return bytes[0] | (bytes[1] << 8) | (bytes[2] << 16) | (uint32_t(bytes[3]) << 24);
}

void set_ipv4(uint8_t *address, uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  std::memset(address, 0, 16);
  address[0] = a;
  address[1] = b;
  address[2] = c;
  address[3] = d;
}

// The flow key puts an IPv4 address in bytes 12 to 15 of its 16-byte field
void key_address(const Packet &packet, const uint8_t *address, uint8_t *out) {
  std::memset(out, 0, 16);
  if (packet.key_type == 1) {
    std::memcpy(out + 12, address, 4);
  } else {
    std::memcpy(out, address, 16);
  }
}

bool has_ports(const Packet &packet) {
  return packet.proto == kTcp || packet.proto == kUdp || packet.proto == kIcmp ||
         packet.proto == kIcmp6;
}

Packet ip_packet(uint32_t key_type, uint8_t proto) {
  Packet packet;
  packet.key_type = key_type;
  packet.proto = proto;
  packet.ethertype = key_type == 2 ? 0x86dd : 0x0800;
  if (key_type == 1) {
    packet.packet_class = proto == kTcp ? 1 : proto == kUdp ? 2 : proto == kIcmp ? 3 : 4;
  } else {
    packet.packet_class = proto == kTcp ? 5 : proto == kUdp ? 6 : proto == kIcmp6 ? 7 : 8;
  }
  return packet;
}

Packet non_ip_packet(uint32_t ethertype) {
  Packet packet;
  packet.ethertype = ethertype;
  packet.packet_class = ethertype == 0x0806 ? 10 : 0;
  packet.ttl = 0;
  return packet;
}

Packet malformed_packet(std::mt19937 &random) {
  Packet packet = ip_packet(1, kTcp);
  packet.packet_class = 9;
  packet.malformed = 1 + random() % 21;
  packet.key_type = 0;
  return packet;
}

void random_ipv6(std::mt19937 &random, uint8_t *address) {
  address[0] = 0x20;
  address[1] = 0x01;
  address[2] = 0x0d;
  address[3] = 0xb8;
  for (int i = 4; i < 16; ++i) address[i] = random() & 0xff;
}

struct Session {
  Packet forward;
  uint32_t step = 0;
  uint32_t steps = 0;
  bool reset = false;
};

}  // namespace

bool packet_key(const Packet &packet, FlowKey *key, bool *reversed) {
  key->fill(0);
  *reversed = false;
  if (packet.key_type == 0 || packet.fragment || packet.malformed != 0) return false;

  // Compare address and port of each end as one 18-byte big-endian string
  uint8_t source[18];
  uint8_t destination[18];
  key_address(packet, packet.src, source);
  key_address(packet, packet.dst, destination);
  uint16_t sport = has_ports(packet) ? packet.sport : 0;
  uint16_t dport = has_ports(packet) ? packet.dport : 0;
  source[16] = sport >> 8;
  source[17] = sport & 0xff;
  destination[16] = dport >> 8;
  destination[17] = dport & 0xff;
  *reversed = std::memcmp(source, destination, 18) > 0;
  const uint8_t *a = *reversed ? destination : source;
  const uint8_t *b = *reversed ? source : destination;

  std::memcpy(key->data(), a, 16);
  std::memcpy(key->data() + 16, b, 16);
  std::memcpy(key->data() + 32, a + 16, 2);
  std::memcpy(key->data() + 34, b + 16, 2);
  (*key)[36] = packet.proto;
  (*key)[37] = packet.key_type;
  return true;
}

void build_bank(const Packet &packet, uint32_t status, const uint32_t line[16], uint32_t bank[32]) {
  FlowKey key;
  bool reversed = false;
  bool keyed = packet_key(packet, &key, &reversed);
  bool ip = packet.ethertype == 0x0800 || packet.ethertype == 0x86dd;
  std::memset(bank, 0, 32 * sizeof(uint32_t));

  // Packet words
  bank[0] = status | (packet.packet_class << 4) | (packet.malformed << 8) | (packet.port << 16) |
            ((keyed && reversed) ? (1u << 20) : 0) | ((keyed ? packet.key_type : 0) << 21) |
            (packet.fragment ? (1u << 27) : 0);
  bank[1] = packet.length | (packet.ethertype << 16);
  bank[2] = static_cast<uint32_t>(packet.timestamp);
  bank[3] = static_cast<uint32_t>(packet.timestamp >> 32) & 0xffff;
  if (ip) {
    uint32_t l3 = 14;
    uint32_t l4 = packet.ethertype == 0x0800 ? 34 : 54;
    bank[4] = (uint32_t(packet.ttl) << 16) | (uint32_t(packet.tos) << 24);
    bank[5] = packet.proto | (uint32_t(packet.tcp_flags) << 8) | (l3 << 16) | (l4 << 24);
    if (has_ports(packet)) bank[6] = packet.sport | (uint32_t(packet.dport) << 16);
    if (packet.proto == kTcp) bank[7] = packet.tcp_seq;
    int address_words = packet.ethertype == 0x0800 ? 1 : 4;
    for (int i = 0; i < address_words; ++i) {
      bank[8 + i] = le_word(packet.src + 4 * i);
      bank[12 + i] = le_word(packet.dst + 4 * i);
    }
  }

  // Entry line, or the packet's own key
  if (line) {
    for (int i = 0; i < 16; ++i) bank[16 + i] = line[i];
  } else if (keyed) {
    for (int i = 0; i < 10; ++i) bank[16 + i] = le_word(key.data() + 4 * i);
  }
}

// Flow table

uint32_t FlowTable::dispatch(const Packet &packet, uint32_t bank[32]) {
  FlowKey key;
  bool reversed = false;
  uint32_t stamp = static_cast<uint32_t>(packet.timestamp >> 20);
  last_stamp_ = stamp;
  if (!packet_key(packet, &key, &reversed)) {
    last_status_ = 7;
    build_bank(packet, last_status_, nullptr, bank);
    return last_status_;
  }
  last_key_ = key;

  // Forced lookup errors carry the packet's own key
  auto found = flows_.find(key);
  int forced = packet.forced_status;
  if (forced == 3 || forced == 4) {
    last_status_ = forced;
    build_bank(packet, last_status_, nullptr, bank);
    return last_status_;
  }

  // An alias shows another flow's line
  if (forced == 6) {
    uint32_t line[16] = {};
    for (int i = 0; i < 10; ++i) line[i] = random_();
    line[10] = 1 | (3u << 2);
    line[11] = stamp - 5;
    for (int i = 12; i < 16; ++i) line[i] = random_();
    last_status_ = 6;
    build_bank(packet, last_status_, line, bank);
    return last_status_;
  }
  if (forced == 5 && found != flows_.end()) found->second.poisoned = true;

  // Insert a TCP SYN that finds nothing
  if (found == flows_.end()) {
    if (auto_insert && packet.proto == kTcp && (packet.tcp_flags & (kSyn | kAck)) == kSyn) {
      found = flows_.emplace(key, Flow()).first;
      found->second.stamp = stamp;
      last_status_ = 1;
    } else {
      last_status_ = 2;
      build_bank(packet, last_status_, nullptr, bank);
      return last_status_;
    }
  } else {
    last_status_ = found->second.poisoned ? 5 : 0;
  }

  // Line of an existing flow
  uint32_t line[16] = {};
  for (int i = 0; i < 10; ++i) line[i] = le_word(key.data() + 4 * i);
  const Flow &flow = found->second;
  line[10] = 1 | (flow.poisoned ? 2u : 0u) | (flow.age_class << 2);
  line[11] = flow.stamp;
  for (int i = 0; i < 4; ++i) line[12 + i] = flow.state[i];
  found->second.stamp = stamp;
  build_bank(packet, last_status_, line, bank);
  return last_status_;
}

void FlowTable::retire(const Retire &retire) {
  if (retire.fault != kFaultNone || last_status_ == 7 || last_status_ == 6) return;
  uint32_t disposition = retire.done & 7;
  uint32_t age_class = (retire.done >> 4) & 7;
  auto found = flows_.find(last_key_);

  if (found == flows_.end()) {
    if (disposition == 2 && (last_status_ == 2)) {
      Flow flow;
      for (int i = 0; i < 4; ++i) flow.state[i] = retire.bank[28 + i];
      flow.age_class = age_class;
      flow.stamp = last_stamp_;
      flows_[last_key_] = flow;
    }
    return;
  }

  Flow &flow = found->second;
  if (disposition == 3) {
    flows_.erase(found);
    return;
  }
  if (disposition == 0 || disposition == 2 || disposition == 4) {
    for (int i = 0; i < 4; ++i) flow.state[i] = retire.bank[28 + i];
  }
  if (disposition == 4) flow.poisoned = false;
  flow.age_class = age_class;
}

// Traffic

const char *app_name(App app) {
  switch (app) {
    case App::kIpv4Forward:
      return "ipv4_fwd";
    case App::kSrtcm:
      return "srtcm";
    default:
      return "firewall";
  }
}

uint32_t app_meter_color(const MeterRequest &request) {
  uint64_t hash = request.index * 0x9e3779b97f4a7c15ull;
  hash ^= request.timestamp * 0xc2b2ae3d27d4eb4full;
  hash ^= request.bytes;
  hash ^= hash >> 29;
  hash *= 0xbf58476d1ce4e5b9ull;
  hash ^= hash >> 32;
  uint32_t bucket = hash % 10;
  uint32_t color = bucket < 7 ? 0 : bucket < 9 ? 1 : 2;

  // Color-aware meters never improve on the pre-color
  uint32_t floor = request.color >= 2 ? 2 : request.color;
  return color < floor ? floor : color;
}

static std::vector<Packet> forward_traffic(std::mt19937 &random, uint32_t count) {
  static const uint8_t routed[] = {10, 20, 30, 100, 172, 192, 198, 203, 1, 8, 9};
  std::vector<Packet> packets;
  for (uint32_t i = 0; i < count; ++i) {
    uint32_t pick = random() % 100;
    Packet packet;
    if (pick < 80) {
      uint8_t proto = pick < 40 ? kTcp : pick < 65 ? kUdp : pick < 72 ? kIcmp : kGre;
      packet = ip_packet(1, proto);
      uint32_t first = routed[random() % sizeof routed];
      if (pick >= 77) first = 50 + random() % 40;
      set_ipv4(packet.src, 10, random() & 0xff, random() & 0xff, 1 + random() % 254);
      set_ipv4(packet.dst, first, random() & 0xff, random() & 0xff, 1 + random() % 254);
      packet.sport = 1024 + random() % 60000;
      packet.dport = proto == kIcmp ? packet.sport : (random() & 1) ? 443 : 53;
      packet.tcp_flags = proto == kTcp ? kAck : 0;
      packet.ttl = pick % 13 == 0 ? random() % 2 : 2 + random() % 254;
      packet.tos = (random() % 64) << 2;
    } else if (pick < 90) {
      packet = ip_packet(2, (random() & 1) ? kTcp : kUdp);
      random_ipv6(random, packet.src);
      random_ipv6(random, packet.dst);
      packet.sport = random();
      packet.dport = 443;
      packet.tcp_flags = packet.proto == kTcp ? kAck : 0;
    } else if (pick < 95) {
      packet = non_ip_packet(0x0806);
    } else if (pick < 98) {
      packet = non_ip_packet(0x88cc);
    } else {
      packet = malformed_packet(random);
    }
    packet.length = 60 + random() % 1455;
    packet.port = random() % 4;
    packets.push_back(packet);
  }
  return packets;
}

static std::vector<Packet> srtcm_traffic(std::mt19937 &random, uint32_t count) {
  static const uint8_t dscps[] = {0, 10, 12, 14, 22, 46};
  std::vector<Packet> flows;
  for (int i = 0; i < 48; ++i) {
    bool v6 = i % 6 == 5;
    Packet flow = ip_packet(v6 ? 2 : 1, (i % 3 == 0) ? kUdp : kTcp);
    if (v6) {
      random_ipv6(random, flow.src);
      random_ipv6(random, flow.dst);
    } else {
      set_ipv4(flow.src, 10, 1, i, 1 + random() % 254);
      set_ipv4(flow.dst, 192, 0, 2, 1 + random() % 254);
    }
    flow.sport = 1024 + random() % 60000;
    flow.dport = 80;
    flow.tcp_flags = flow.proto == kTcp ? kAck : 0;
    flow.tos = dscps[i % sizeof dscps] << 2;
    flows.push_back(flow);
  }

  std::vector<Packet> packets;
  for (uint32_t i = 0; i < count; ++i) {
    uint32_t pick = random() % 100;
    Packet packet;
    if (pick < 92) {
      uint32_t a = random() % flows.size();
      uint32_t b = random() % flows.size();
      packet = flows[a < b ? a : b];
      if (pick < 2) packet.forced_status = 3 + random() % 4;
    } else if (pick < 95) {
      packet = non_ip_packet(0x0806);
    } else if (pick < 98) {
      packet = flows[random() % flows.size()];
      packet.fragment = true;
    } else {
      packet = malformed_packet(random);
    }
    packet.length = 64 + random() % 1450;
    packets.push_back(packet);
  }
  return packets;
}

static Packet session_packet(const Session &session, bool from_client, uint8_t flags) {
  Packet packet = session.forward;
  if (!from_client) {
    std::swap(packet.src, packet.dst);
    std::swap(packet.sport, packet.dport);
  }
  packet.tcp_flags = flags;
  return packet;
}

static std::vector<Packet> firewall_traffic(std::mt19937 &random, uint32_t count) {
  std::vector<Packet> packets;
  std::vector<Session> sessions;
  while (packets.size() < count) {
    uint32_t pick = random() % 100;

    // Non-TCP traffic goes by the class rule
    if (pick < 15) {
      Packet packet;
      uint32_t kind = random() % 6;
      if (kind == 0) packet = ip_packet(1, kUdp);
      else if (kind == 1) packet = ip_packet(1, kIcmp);
      else if (kind == 2) packet = ip_packet(2, random() & 1 ? kTcp : kUdp);
      else if (kind == 3) packet = non_ip_packet(0x0806);
      else if (kind == 4) packet = ip_packet(1, kGre);
      else packet = malformed_packet(random);
      if (packet.key_type == 1) {
        set_ipv4(packet.src, 10, 0, random() & 0xff, 1 + random() % 254);
        set_ipv4(packet.dst, 8, 8, 8, 8);
      } else if (packet.key_type == 2) {
        random_ipv6(random, packet.src);
        random_ipv6(random, packet.dst);
      }
      packet.sport = random();
      packet.dport = 53;
      packets.push_back(packet);
      continue;
    }

    // Open a new session now and then
    if (sessions.size() < 3 || (sessions.size() < 10 && pick < 30)) {
      Session session;
      session.forward = ip_packet(1, kTcp);
      uint32_t kind = random() % 10;
      bool outside_client = kind == 9;
      bool inside_server = kind >= 6;
      if (outside_client) {
        set_ipv4(session.forward.src, 198, 18, random() & 0xff, 1 + random() % 254);
      } else {
        set_ipv4(session.forward.src, 10, random() & 0xff, random() & 0xff, 1 + random() % 254);
      }
      if (inside_server) {
        set_ipv4(session.forward.dst, 10, 9, random() & 0xff, 1 + random() % 254);
      } else {
        set_ipv4(session.forward.dst, 203, 0, 113, 1 + random() % 254);
      }
      session.forward.sport = 1024 + random() % 60000;
      session.forward.dport = (random() & 1) ? 443 : 22;
      session.steps = 4 + random() % 8;
      session.reset = random() % 5 == 0;
      sessions.push_back(session);
    }

    // Advance one session
    uint32_t index = random() % sessions.size();
    Session &session = sessions[index];
    Packet packet;
    if (session.step == 0) {
      packet = session_packet(session, true, kSyn);
    } else if (session.step == 1) {
      packet = session_packet(session, false, kSyn | kAck);
    } else if (session.step + 1 < session.steps) {
      packet = session_packet(session, random() & 1, kAck | ((random() & 1) ? kPsh : 0));
    } else {
      packet = session_packet(session, random() & 1, session.reset ? kRst : (kFin | kAck));
    }
    packet.tcp_seq = random();
    packet.length = 60 + random() % 1400;
    if (pick % 47 == 0) packet.forced_status = 3 + random() % 4;
    packets.push_back(packet);
    if (++session.step >= session.steps) sessions.erase(sessions.begin() + index);
  }
  return packets;
}

std::vector<Packet> app_traffic(App app, uint32_t seed, uint32_t count) {
  std::mt19937 random(seed);
  std::vector<Packet> packets;
  if (app == App::kIpv4Forward) packets = forward_traffic(random, count);
  else if (app == App::kSrtcm) packets = srtcm_traffic(random, count);
  else packets = firewall_traffic(random, count);

  // Ingress times rise by about 100 ns a packet
  uint64_t time = 1000000 + seed;
  for (Packet &packet : packets) {
    time += 20 + random() % 160;
    packet.timestamp = time;
  }
  return packets;
}

}  // namespace kn
