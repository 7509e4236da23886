/* Stateful TCP firewall with source NAT */
#include "kn_fw_util.h"

/* State word 0 */
#define CONN_MASK 3u
#define CONN_NONE 0u
#define CONN_SYN 1u
#define CONN_ESTABLISHED 2u
#define CONN_NAT (1u << 2)
#define CONN_INITIATOR_DIR (1u << 3)
#define CONN_PORT_SHIFT 16

/* Aging classes */
#define AGE_SYN 1u
#define AGE_ESTABLISHED 2u

/* Actions of the per-class rule */
#define RULE_DROP 0u
#define RULE_PASS 1u
#define RULE_PUNT 2u

/* AF classes AF11 to AF43, as DSCP / 2 of the even DSCPs */
#define AF_HALVES 0x000eeee0u
#define AF_CLASS_MASK 0x38u

/* Inside network 10.0.0.0/8 and its public address 198.51.100.1 */
static const uint32_t inside_prefix = KN_IPV4(10, 0, 0, 0);
static const uint32_t inside_mask = KN_IPV4(255, 0, 0, 0);
static const uint32_t public_address = KN_IPV4(198, 51, 100, 1);
static const uint32_t nat_port_base = 0xc000u;

static const uint8_t class_rule[KN_CLASSES] = {
    [KN_CLASS_OTHER] = RULE_DROP,      [KN_CLASS_IPV4_UDP] = RULE_PASS,
    [KN_CLASS_IPV4_ICMP] = RULE_PASS,  [KN_CLASS_IPV4_OTHER] = RULE_DROP,
    [KN_CLASS_IPV6_TCP] = RULE_PUNT,   [KN_CLASS_IPV6_UDP] = RULE_PASS,
    [KN_CLASS_IPV6_ICMP] = RULE_PASS,  [KN_CLASS_IPV6_OTHER] = RULE_DROP,
    [KN_CLASS_ARP] = RULE_PUNT,
};

static inline uint32_t is_inside(uint32_t address) {
  return (address & inside_mask) == inside_prefix;
}

/* Load the frame length as the low half of bank word 1, whose bits 15:14 are zero */
static inline uint32_t frame_length(void) {
  return ((const volatile uint16_t *)kn_bank)[2 * KN_BW_LEN];
}

/* Meter the connection and mark the drop precedence of AF traffic by its color. Other
   traffic keeps its DSCP. Each direction has its own meter, chosen by its source port. */
static inline __attribute__((always_inline)) uint32_t diffserv(uint32_t result) {
  uint32_t dscp = kn_bank[KN_BW_L3] >> 26;

  /* The meter takes bank words 6 and 1 as they are: it reads the index from bits 13:0 (the
     source port) and the bytes from bits 15:0, and bits 17:16 of word 1 are EtherType bits
     1:0, which are zero for IPv4, so the meters are color-blind. */
  uint32_t color = kn_meter(kn_bank[KN_BW_PORTS], kn_bank[KN_BW_LEN]);

  if (dscp != 0 && !(dscp & 1u) && ((AF_HALVES >> (dscp >> 1)) & 1u))
    result |= KN_RES_DSCP((dscp & AF_CLASS_MASK) | ((color + 1u) << 1));
  return result;
}

/* Send the packet, translating the source when the connection is translated */
static inline __attribute__((always_inline)) uint32_t send(uint32_t state, uint32_t translate,
                                                           uint32_t done) {
  if (translate && (state & CONN_NAT)) {
    kn_bank[KN_BW_NEW_SRC_ADDR] = kn_bank[KN_BW_STATE + 1];
    kn_bank[KN_BW_NEW_PORTS] = state >> CONN_PORT_SHIFT;
    kn_emit(diffserv(KN_DEST_MAC | KN_RES_SRC_ADDR | KN_RES_SRC_PORT));
  } else {
    kn_emit(diffserv(KN_DEST_MAC));
  }
  return done;
}

static uint32_t open_connection(uint32_t info, uint32_t status) {
  uint32_t source = kn_bank[KN_BW_SRC_ADDR];
  uint32_t state = CONN_SYN;
  uint32_t port;

  /* Translate only connections that leave the inside network */
  if (!is_inside(kn_bank[KN_BW_DST_ADDR])) {
    port = (kn_bank[KN_BW_PORTS] ^ source ^ (source >> 16)) & 0x3fffu;
    state |= CONN_NAT | ((nat_port_base | port) << CONN_PORT_SHIFT);
  }
  if (info & KN_INFO_DIR) state |= CONN_INITIATOR_DIR;

  kn_bank[KN_BW_STATE] = state;
  kn_bank[KN_BW_STATE + 1] = public_address;
  kn_bank[KN_BW_STATE + 2] = 1;
  kn_bank[KN_BW_STATE + 3] = 0;
  return send(state, 1,
              KN_DONE(status == KN_ST_POISONED ? KN_DISP_RELEARN : KN_DISP_INSERT, AGE_SYN));
}

static uint32_t track(void) {
  uint32_t info = kn_info();
  uint32_t status = KN_INFO_STATUS(info);
  uint32_t flags = (kn_bank[KN_BW_L4] >> 8) & 0xffu;
  uint32_t state = kn_bank[KN_BW_STATE];
  uint32_t from_initiator;
  uint32_t age;

  /* Hardware could not tell us about the flow */
  if (status == KN_ST_LOOKUP_ERROR) return kn_punt(KN_REASON_LOOKUP);
  if (status == KN_ST_NO_FLOW || status == KN_ST_TABLE_FULL) return kn_drop();

  /* Unknown flow: only an inside SYN opens a connection */
  if (status != KN_ST_HIT || (state & CONN_MASK) == CONN_NONE) {
    if ((flags & (KN_TCP_SYN | KN_TCP_ACK | KN_TCP_RST | KN_TCP_FIN)) == KN_TCP_SYN &&
        is_inside(kn_bank[KN_BW_SRC_ADDR]))
      return open_connection(info, status);
    return KN_DONE(status == KN_ST_NEW ? KN_DISP_DELETE : KN_DISP_DISCARD, 0);
  }

  /* Known connection */
  from_initiator = ((info & KN_INFO_DIR) != 0) == ((state & CONN_INITIATOR_DIR) != 0);
  if (flags & (KN_TCP_RST | KN_TCP_FIN))
    return send(state, from_initiator, KN_DONE(KN_DISP_DELETE, 0));

  /* Any ACK after the SYN completes the handshake */
  if ((flags & KN_TCP_ACK) && (state & CONN_MASK) == CONN_SYN) {
    state = (state & ~CONN_MASK) | CONN_ESTABLISHED;
    kn_bank[KN_BW_STATE] = state;
  }
  kn_bank[KN_BW_STATE + 2] += 1;
  kn_bank[KN_BW_STATE + 3] += frame_length();
  age = (state & CONN_MASK) == CONN_ESTABLISHED ? AGE_ESTABLISHED : AGE_SYN;
  return send(state, from_initiator, KN_DONE(KN_DISP_WRITE, age));
}

static uint32_t by_rule(void) {
  uint32_t rule = class_rule[KN_INFO_CLASS(kn_info())];

  if (rule == RULE_PASS) return kn_pass();
  if (rule == RULE_PUNT) return kn_punt(KN_REASON_RULE);
  return kn_drop();
}

static void entry_tcp(void) { kn_done(track()); }

static void entry_rule(void) { kn_done(by_rule()); }

static void entry_malformed(void) { kn_done(kn_drop()); }

KN_DISPATCH_TABLE = {
    entry_rule,       entry_tcp,        entry_rule,       entry_rule,
    entry_rule,       entry_rule,       entry_rule,       entry_rule,
    entry_rule,       entry_malformed,  entry_rule,       kn_entry_default,
    kn_entry_default, kn_entry_default, kn_entry_default, kn_entry_default,
};
