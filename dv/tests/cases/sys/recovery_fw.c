/* Flow counter firmware for the recovery cases */
#include "flow_count_fw.h"

/* TTL markers, kept out of the flow key */
#define TTL_DISCARD 9u
#define TTL_TWICE 7u

/* Scribble over the state words, then spin until the watchdog kills the thread */
static void hang(void) {
  kn_bank[KN_BW_STATE] = 0xbad0bad0u;
  kn_bank[KN_BW_STATE + 1] = 0xbad1bad1u;
  kn_bank[KN_BW_STATE + 2] = 0xbad2bad2u;
  kn_bank[KN_BW_STATE + 3] = 0xbad3bad3u;
  spin_until_killed("recovery firmware");
}

/* Send to the MAC with the count and status the packet saw in the destination MAC */
static void send_echo(uint32_t count, uint32_t status, uint32_t color) {
  kn_bank[KN_BW_NEW_DST_MAC] = count;
  kn_bank[KN_BW_NEW_DST_MAC + 1] = (status & 0xffu) | (color & 0xffu) << 8;
  kn_emit(KN_DEST_MAC | KN_RES_DST_MAC);
}

static uint32_t count_flow(void) {
  uint32_t info = kn_info();
  uint32_t status = KN_INFO_STATUS(info);
  uint32_t ttl = (kn_bank[KN_BW_L3] >> 16) & 0xffu;
  uint32_t disposition = KN_DISP_WRITE;
  uint32_t count;
  uint32_t color;

  if (ttl == TTL_HANG) hang();

  /* Take a hit straight to the count, and sort out the other statuses first */
  if (status != KN_ST_HIT) {
    uint32_t flags = (kn_bank[KN_BW_L4] >> 8) & 0xffu;

    /* Statuses without usable state */
    if (status == KN_ST_LOOKUP_ERROR) return kn_punt(REASON_LOOKUP);
    if (status == KN_ST_TABLE_FULL) return kn_punt(REASON_TABLE_FULL);
    if (status == KN_ST_NO_FLOW || status == KN_ST_ALIAS) return kn_pass();

    /* Relearn a poisoned flow on a SYN, punt its other packets */
    if (status == KN_ST_POISONED) {
      if ((flags & (KN_TCP_SYN | KN_TCP_ACK)) != KN_TCP_SYN) return kn_punt(REASON_POISONED);
      kn_bank[KN_BW_STATE] = RELEARN_COUNT;
      disposition = KN_DISP_RELEARN;
    } else {
      kn_bank[KN_BW_STATE] = 0;
      if (status == KN_ST_NOT_FOUND) disposition = KN_DISP_INSERT;
    }
    kn_bank[KN_BW_STATE + 1] = 0;
    kn_bank[KN_BW_STATE + 2] = 0;
    kn_bank[KN_BW_STATE + 3] = 0;
  }

  /* Count the packet and its color */
  count = kn_bank[KN_BW_STATE] + 1u;
  color = kn_meter(flow_meter(), meter_operand());
  kn_bank[KN_BW_STATE] = count;
  if (color < 3u) kn_bank[KN_BW_STATE + 1 + color] += 1;
  send_echo(count, status, color);
  if (ttl == TTL_TWICE) kn_emit(KN_DEST_MAC | KN_RES_TTL_DEC);

  if (ttl == TTL_DISCARD && disposition == KN_DISP_WRITE) disposition = KN_DISP_DISCARD;
  return KN_DONE(disposition, AGE_CLASS);
}

static void entry_flow(void) { kn_done(count_flow()); }
