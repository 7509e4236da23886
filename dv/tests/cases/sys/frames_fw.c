/* Receive and parser test program */
#include "kn_fw_util.h"

/* Mix bank words into 32 bits. Each step is a bijection of the running value, so a change in
   any one word always changes the result. */
static uint32_t digest(unsigned first, unsigned count) {
  uint32_t hash = 0x811c9dc5u;
  unsigned word;

  for (word = first; word < first + count; word++) {
    hash = (hash ^ kn_bank[word]) * 0x01000193u;
    hash ^= hash >> 16;
  }
  return hash;
}

/* Send the frame to the MAC with parse fields written over both MAC addresses. The
   destination holds a mix of the addresses, then the TTL and TOS. The source holds the class,
   VLAN count, key type, code, EtherType, protocol and the offset byte that the caller picks
   from bank word 5. */
static uint32_t show_fields(unsigned offset_lsb) {
  uint32_t info = kn_info();
  uint32_t l3 = kn_bank[KN_BW_L3];
  uint32_t l4 = kn_bank[KN_BW_L4];
  uint32_t head = KN_INFO_CLASS(info) | ((info >> 24) & 3u) << 4 | KN_INFO_KEY_TYPE(info) << 6;
  uint32_t ether_type = kn_bank[KN_BW_LEN] >> 16;

  kn_bank[KN_BW_NEW_DST_MAC] = digest(KN_BW_SRC_ADDR, 8);
  kn_bank[KN_BW_NEW_DST_MAC + 1] = (l3 >> 16) & 0xffffu;
  kn_bank[KN_BW_NEW_SRC_MAC] = head | KN_INFO_MAL(info) << 8 | (ether_type >> 8) << 16 | (ether_type & 0xffu) << 24;
  kn_bank[KN_BW_NEW_SRC_MAC + 1] = (l4 & 0xffu) | ((l4 >> offset_lsb) & 0xffu) << 8;
  kn_emit(KN_DEST_MAC | KN_RES_DST_MAC | KN_RES_SRC_MAC);
  return KN_DONE(KN_DISP_DISCARD, 0);
}

static void entry_pass(void) { kn_done(kn_pass()); }

/* Fields with the L4 offset, for packets whose offset the specification fixes */
static void entry_fields(void) { kn_done(show_fields(24)); }

/* Fields with the L3 offset in place of the L4 offset */
static void entry_fields_l3(void) { kn_done(show_fields(16)); }

KN_DISPATCH_TABLE = {
    entry_pass,   entry_pass,      entry_pass,      entry_pass,      entry_pass,      entry_pass,
    entry_pass,   entry_pass,      entry_pass,      entry_fields,    entry_pass,      entry_fields_l3,
    entry_fields_l3, entry_fields_l3, entry_fields_l3, entry_fields_l3,
};
