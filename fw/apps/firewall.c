/* Stateful TCP firewall with NAT */
#include "kn_fw_util.h"

/* State word 0 */
#define CONN_MASK 3u
#define CONN_NONE 0u
#define CONN_SYN 1u
#define CONN_ESTABLISHED 2u
#define CONN_REPLY (1u << 2)
#define CONN_DIR (1u << 3)
#define CONN_DIR_SHIFT 17
#define CONN_FIN_INITIATOR (1u << 8)
#define CONN_FIN_RESPONDER (1u << 9)
#define CONN_FINS (CONN_FIN_INITIATOR | CONN_FIN_RESPONDER)
#define CONN_LAST_SHIFT 2
#define CONN_LAST_INITIATOR (CONN_FIN_INITIATOR << CONN_LAST_SHIFT)
#define CONN_LAST_RESPONDER (CONN_FIN_RESPONDER << CONN_LAST_SHIFT)

/* Result word edit bits, kept in bits 7:4. The source address bit is bit 4, so the state
   ANDed with it is the shift that brings the port to the half that the edits read. */
#define CONN_EDIT_SHIFT 6
#define CONN_SRC_EDITS ((KN_RES_SRC_ADDR | KN_RES_SRC_PORT) >> CONN_EDIT_SHIFT)
#define CONN_DST_EDITS ((KN_RES_DST_ADDR | KN_RES_DST_PORT) >> CONN_EDIT_SHIFT)
#define CONN_EDITS (CONN_SRC_EDITS | CONN_DST_EDITS)
#define CONN_PORT_SHIFT 16

/* Aging classes. The first two equal the connection states, so the hit path passes its
   state on as the class. */
#define AGE_SYN CONN_SYN
#define AGE_ESTABLISHED CONN_ESTABLISHED
#define AGE_CLOSING 3u

/* Actions of the per-class rule */
#define RULE_DROP 0u
#define RULE_PASS 1u
#define RULE_PUNT 2u

/* AF classes AF11 to AF43, as DSCP / 2 of the even DSCPs */
#define AF_HALVES 0x000eeee0u
#define AF_CLASS_MASK 0x38u

/* Inside network 10.0.0.0/8 */
static const uint32_t inside_prefix = KN_IPV4(10, 0, 0, 0);
static const uint32_t inside_mask = KN_IPV4(255, 0, 0, 0);

/* Source NAT pool 198.51.100.128/25: entry index bits 21:15 pick the address and bits 14:0
   the port above 0x8000 */
static const uint32_t nat_address_base = KN_IPV4(198, 51, 100, 128);
static const uint32_t nat_port_base = 0x8000u;
#define NAT_PORT_BITS 15

/* Published service 198.51.100.1:80, served by 10.0.0.80:8080 */
static const uint32_t service_public_address = KN_IPV4(198, 51, 100, 1);
static const uint32_t service_public_port = 80u;
static const uint32_t service_inside_address = KN_IPV4(10, 0, 0, 80);
static const uint32_t service_inside_port = 8080u;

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

/* Send the packet with the edits of its entry, from state word 1 (address) and bits 31:16
   of word 0 (port). A packet whose direction is not the entry's own reached an original entry
   from the responder's side, and it is sent unchanged. */
static inline __attribute__((always_inline)) uint32_t send(uint32_t info, uint32_t state,
                                                           uint32_t done) {
  uint32_t edits = state & CONN_EDITS;

  if (edits) {
    if (((info >> CONN_DIR_SHIFT) ^ state) & CONN_DIR) {
      edits = 0;
    } else {
      uint32_t address = kn_bank[KN_BW_STATE + 1];
      kn_bank[KN_BW_NEW_SRC_ADDR] = address;
      kn_bank[KN_BW_NEW_DST_ADDR] = address;
      kn_bank[KN_BW_NEW_PORTS] = state >> (state & (KN_RES_SRC_ADDR >> CONN_EDIT_SHIFT));
    }
  }
  kn_emit(diffserv(KN_DEST_MAC | (edits << CONN_EDIT_SHIFT)));
  return done;
}

/* Write the reply entry's state into bank words 22 to 25 for a pair. Its edits undo the
   original's, so a reply leaves with the tuple that the original packet arrived with. It
   starts in the SYN state, so that the first reply with ACK sets its direction. */
static inline __attribute__((always_inline)) void reply_state(uint32_t state) {
  uint32_t ports = kn_bank[KN_BW_PORTS];
  uint32_t reply = CONN_REPLY | CONN_SYN;

  if (state & CONN_SRC_EDITS) {
    reply |= CONN_DST_EDITS | (ports << CONN_PORT_SHIFT);
    kn_bank[KN_BW_PARTNER_STATE + 1] = kn_bank[KN_BW_SRC_ADDR];
  } else {
    reply |= CONN_SRC_EDITS | (ports & 0xffff0000u);
    kn_bank[KN_BW_PARTNER_STATE + 1] = kn_bank[KN_BW_DST_ADDR];
  }
  kn_bank[KN_BW_PARTNER_STATE] = reply;
  kn_bank[KN_BW_PARTNER_STATE + 2] = 0;
  kn_bank[KN_BW_PARTNER_STATE + 3] = 0;
}

/* Open a connection, or refuse the packet. Only a bare SYN opens one. */
static inline __attribute__((always_inline)) uint32_t open_connection(uint32_t info, uint32_t flags) {
  uint32_t status = KN_INFO_STATUS(info);
  uint32_t source = kn_bank[KN_BW_SRC_ADDR];
  uint32_t destination = kn_bank[KN_BW_DST_ADDR];
  uint32_t refused = KN_DONE(status == KN_ST_NEW ? KN_DISP_DELETE : KN_DISP_DISCARD, 0);
  uint32_t state = CONN_SYN;
  uint32_t address = 0;
  uint32_t partner = 0;
  uint32_t index;

  if ((flags & (KN_TCP_SYN | KN_TCP_ACK | KN_TCP_RST | KN_TCP_FIN)) != KN_TCP_SYN) return refused;

  /* Translate the source of inside hosts that leave, by the entry index, which only a found
     or new entry carries */
  if (is_inside(source)) {
    if (!is_inside(destination)) {
      if (status != KN_ST_HIT && status != KN_ST_NEW && status != KN_ST_POISONED) return refused;
      index = KN_HW_INDEX(kn_bank[KN_BW_HW]);
      address = nat_address_base | ((index >> NAT_PORT_BITS) << 24);
      state |= CONN_SRC_EDITS |
               ((nat_port_base | (index & ((1u << NAT_PORT_BITS) - 1u))) << CONN_PORT_SHIFT);
    }
  } else if (destination == service_public_address &&
             (kn_bank[KN_BW_PORTS] >> 16) == service_public_port) {
    address = service_inside_address;
    state |= CONN_DST_EDITS | (service_inside_port << CONN_PORT_SHIFT);
  } else {
    return refused;
  }
  if (info & KN_INFO_DIR) state |= CONN_DIR;

  /* Pair the reply entry at the first retire */
  if (state & CONN_EDITS) {
    reply_state(state);
    partner = KN_PAIR | KN_PARTNER_AGE(AGE_SYN);
  }

  kn_bank[KN_BW_STATE] = state;
  kn_bank[KN_BW_STATE + 1] = address;
  kn_bank[KN_BW_STATE + 2] = 1;
  kn_bank[KN_BW_STATE + 3] = 0;
  return send(info, state,
              partner | KN_DONE(status == KN_ST_POISONED ? KN_DISP_RELEARN : KN_DISP_INSERT, AGE_SYN));
}

/* RST ends the connection at once. A FIN is recorded for its side, and the connection's state
   bits are cleared so that every later packet of the entry takes the cold path. Each entry of a
   translated connection sees one side only, so it cannot tell when both sides are done. It
   records its own side's FIN, goes on forwarding in the closing class, and is removed by aging. */
static inline __attribute__((always_inline)) uint32_t close_connection(uint32_t info, uint32_t state,
                                                                       uint32_t flags) {
  uint32_t translated = state & CONN_EDITS;
  uint32_t closed = (translated ? KN_UNPAIR : 0) | KN_DONE(KN_DISP_DELETE, 0);
  uint32_t mine;

  /* Find the side of the packet. A reply entry takes the direction of its packets. */
  if (state & CONN_REPLY) {
    state = (state & ~CONN_DIR) | ((info >> CONN_DIR_SHIFT) & CONN_DIR);
    mine = CONN_FIN_RESPONDER;
  } else if (translated || ((info & KN_INFO_DIR) != 0) == ((state & CONN_DIR) != 0)) {
    mine = CONN_FIN_INITIATOR;
  } else {
    mine = CONN_FIN_RESPONDER;
  }
  if (flags & KN_TCP_RST) return send(info, state, closed);

  /* Once both FINs are in, a packet without FIN or SYN of an untranslated connection is a last
     ACK. Without the ACK number the firewall cannot tell whether the other side will send one
     too, as it does when the FINs cross, so the first last ACK keeps the entry with its side
     marked and only the other side's last ACK deletes it. */
  if (!translated && !(flags & (KN_TCP_FIN | KN_TCP_SYN)) && (state & CONN_FINS) == CONN_FINS) {
    if (state & (CONN_LAST_INITIATOR | CONN_LAST_RESPONDER) & ~(mine << CONN_LAST_SHIFT)) {
      return send(info, state, closed);
    }
    state |= mine << CONN_LAST_SHIFT;
  }

  /* A bare SYN on a closing original entry opens the connection again, so that its tuple can
     be reused before the entries age out */
  if (flags & KN_TCP_FIN) {
    state = (state & ~CONN_MASK) | mine;
  } else if ((flags & (KN_TCP_SYN | KN_TCP_ACK | KN_TCP_RST)) == KN_TCP_SYN && !(state & CONN_REPLY)) {
    return open_connection(info, flags);
  }
  kn_bank[KN_BW_STATE] = state;
  return send(info, state, KN_DONE(KN_DISP_WRITE, AGE_CLOSING));
}

/* Unknown flows and the ends of connections take the cold path. It ends the packet itself
   and is kept out of line with one call, so that the hit path saves no registers. */
static __attribute__((noinline)) KN_ENDS_PACKET void finish_cold(uint32_t info, uint32_t state,
                                                                   uint32_t flags) {
  if (KN_INFO_STATUS(info) != KN_ST_HIT || (state & (CONN_MASK | CONN_FINS)) == CONN_NONE)
    kn_done(open_connection(info, flags));
  else
    kn_done(close_connection(info, state, flags));
}

static void track(void) {
  uint32_t info = kn_info();
  uint32_t status = KN_INFO_STATUS(info);
  uint32_t flags = kn_bank[KN_BW_L4] >> 8;
  uint32_t state = kn_bank[KN_BW_STATE];

  /* Hardware could not tell us about the flow */
  if (status == KN_ST_LOOKUP_ERROR) {
    kn_done(kn_punt(KN_REASON_LOOKUP));
    return;
  }
  if (status == KN_ST_NO_FLOW || status == KN_ST_TABLE_FULL) {
    kn_done(kn_drop());
    return;
  }

  /* Unknown flow, or a known one that ends */
  if (status != KN_ST_HIT || (state & CONN_MASK) == CONN_NONE || (flags & (KN_TCP_RST | KN_TCP_FIN))) {
    finish_cold(info, state, flags);
    return;
  }

  /* Any ACK after the SYN completes the handshake, and the first one of a reply entry gives
     the direction of its packets */
  if ((flags & KN_TCP_ACK) && (state & CONN_MASK) == CONN_SYN) {
    state = (state & ~CONN_MASK) | CONN_ESTABLISHED;
    if (state & CONN_REPLY) state = (state & ~CONN_DIR) | ((info >> CONN_DIR_SHIFT) & CONN_DIR);
    kn_bank[KN_BW_STATE] = state;
  }
  kn_bank[KN_BW_STATE + 2] += 1;
  kn_bank[KN_BW_STATE + 3] += frame_length();
  kn_done(send(info, state, KN_DONE(KN_DISP_WRITE, state & CONN_MASK)));
}

static uint32_t by_rule(void) {
  uint32_t rule = class_rule[KN_INFO_CLASS(kn_info())];

  if (rule == RULE_PASS) return kn_pass();
  if (rule == RULE_PUNT) return kn_punt(KN_REASON_RULE);
  return kn_drop();
}

static void entry_tcp(void) { track(); }

static void entry_rule(void) { kn_done(by_rule()); }

static void entry_malformed(void) { kn_done(kn_drop()); }

KN_DISPATCH_TABLE = {
    entry_rule,       entry_tcp,        entry_rule,       entry_rule,
    entry_rule,       entry_rule,       entry_rule,       entry_rule,
    entry_rule,       entry_malformed,  entry_rule,       kn_entry_default,
    kn_entry_default, kn_entry_default, kn_entry_default, kn_entry_default,
};
