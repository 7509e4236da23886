/* IPv4 forwarding */
#include "kn_fw_util.h"

#define HOPS 4
#define ROUTER_MAC KN_MAC_LO(0x02, 0x4b, 0x4e, 0x00), KN_MAC_HI(0x00, 0x01)

/* Next hops in the layout of bank words 18 to 21 (destination MAC, source MAC) */
static const uint32_t next_hop[HOPS][4] = {
    {0, 0, 0, 0},
    {KN_MAC_LO(0x02, 0x00, 0x00, 0x00), KN_MAC_HI(0x01, 0x01), ROUTER_MAC},
    {KN_MAC_LO(0x02, 0x00, 0x00, 0x00), KN_MAC_HI(0x02, 0x02), ROUTER_MAC},
    {KN_MAC_LO(0x02, 0x00, 0x00, 0x00), KN_MAC_HI(0x03, 0x03), ROUTER_MAC},
};

/* Next hop by first octet of the destination, 0 for no route */
static const uint8_t route[256] = {
    [10] = 1,  [20] = 1,  [30] = 1,  [100] = 2, [172] = 2, [192] = 3,
    [198] = 3, [203] = 3, [1] = 2,   [8] = 2,   [9] = 1,
};

static uint32_t forward(void) {
  uint32_t l3 = kn_bank[KN_BW_L3];
  uint32_t ttl = (l3 >> 16) & 0xffu;
  uint32_t hop;
  const uint32_t *mac;

  /* Drop expiring packets */
  if (ttl <= 1) return kn_drop();

  /* Look up the next hop */
  hop = route[kn_bank[KN_BW_DST_ADDR] & 0xffu];
  if (hop == 0) return kn_punt(KN_REASON_NO_ROUTE);

  /* Rewrite both MACs and decrement the TTL */
  mac = next_hop[hop];
  kn_bank[KN_BW_NEW_DST_MAC] = mac[0];
  kn_bank[KN_BW_NEW_DST_MAC + 1] = mac[1];
  kn_bank[KN_BW_NEW_SRC_MAC] = mac[2];
  kn_bank[KN_BW_NEW_SRC_MAC + 1] = mac[3];
  kn_emit(KN_DEST_MAC | KN_RES_DST_MAC | KN_RES_SRC_MAC | KN_RES_TTL_DEC);
  return KN_DONE(KN_DISP_DISCARD, 0);
}

static void entry_ipv4(void) { kn_done(forward()); }

static void entry_not_ipv4(void) { kn_done(kn_punt(KN_REASON_NOT_IPV4)); }

static void entry_malformed(void) { kn_done(kn_drop()); }

KN_DISPATCH_TABLE = {
    entry_not_ipv4,   entry_ipv4,       entry_ipv4,       entry_ipv4,
    entry_ipv4,       entry_not_ipv4,   entry_not_ipv4,   entry_not_ipv4,
    entry_not_ipv4,   entry_malformed,  entry_not_ipv4,   kn_entry_default,
    kn_entry_default, kn_entry_default, kn_entry_default, kn_entry_default,
};
