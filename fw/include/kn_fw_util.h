/* Firmware helpers shared by the applications */
#ifndef KN_FW_UTIL_H
#define KN_FW_UTIL_H

#include "kn_fw.h"

/* IPv4 address as the bank holds it (network order bytes in a little-endian word) */
#define KN_IPV4(a, b, c, d) \
  ((uint32_t)(a) | ((uint32_t)(b) << 8) | ((uint32_t)(c) << 16) | ((uint32_t)(d) << 24))

/* MAC address split into the two words of the bank edit area */
#define KN_MAC_LO(a, b, c, d) KN_IPV4(a, b, c, d)
#define KN_MAC_HI(e, f) ((uint32_t)(e) | ((uint32_t)(f) << 8))

/* Punt reasons used by firmware */
#define KN_REASON_NOT_IPV4 1u
#define KN_REASON_NO_ROUTE 2u
#define KN_REASON_LOOKUP 3u
#define KN_REASON_RULE 4u

static inline uint32_t kn_info(void) { return kn_bank[KN_BW_INFO]; }

static inline uint32_t kn_punt(uint32_t reason) {
  kn_emit(KN_DEST_HOST | KN_RES_REASON(reason));
  return KN_DONE(KN_DISP_DISCARD, 0);
}

static inline uint32_t kn_pass(void) {
  kn_emit(KN_DEST_MAC);
  return KN_DONE(KN_DISP_DISCARD, 0);
}

static inline uint32_t kn_drop(void) { return KN_DONE(KN_DISP_DISCARD, 0); }

#endif
