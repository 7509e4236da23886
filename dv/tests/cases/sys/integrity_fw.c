/* Flow counter firmware for the data-integrity cases */
#include "flow_count_fw.h"

/* TTL markers, kept out of the flow key */
#define TTL_NO_METER 9u
#define TTL_SIX_CALLS 6u
#define TTL_MARK_FIRST 11u
#define TTL_MARK_LAST 12u
#define SIX_CALLS 6u

/* State words written with the insert of a LOOKUP_ERROR packet, which must not reach the flow */
#define LOST_STATE 0xdead0000u

/* The testbench finds this value's LUI in the image and corrupts that word in some engines, so
   a packet that calls the marker there stops with an imem parity error and is reissued */
#define MARK_VALUE 0x5a5a5000u

/* Word 17 is read only with VLAN_PUSH, which this program never sets */
static __attribute__((noinline)) void mark(void) { kn_bank[KN_BW_VLAN_PUSH] = MARK_VALUE; }

/* Spin until the watchdog kills the thread, holding the flow's lock and its line pinned */
static void hang(void) { spin_until_killed("integrity firmware"); }

/* Send to the MAC with the count in the first four bytes of the destination MAC, and the
   status and the colors of up to six calls, two bits each, in the last two */
static void send_echo(uint32_t count, uint32_t status, uint32_t colors) {
  kn_bank[KN_BW_NEW_DST_MAC] = count;
  kn_bank[KN_BW_NEW_DST_MAC + 1] = (status & 0xfu) | (colors & 0xfffu) << 4;
  kn_emit(KN_DEST_MAC | KN_RES_DST_MAC);
}

static uint32_t count_flow(void) {
  uint32_t info = kn_info();
  uint32_t status = KN_INFO_STATUS(info);
  uint32_t ttl = (kn_bank[KN_BW_L3] >> 16) & 0xffu;
  uint32_t flags = (kn_bank[KN_BW_L4] >> 8) & 0xffu;
  uint32_t disposition = KN_DISP_INSERT;
  uint32_t calls = ttl == TTL_SIX_CALLS || ttl == TTL_MARK_LAST ? SIX_CALLS : 1u;
  uint32_t colors = 0;
  uint32_t count;
  uint32_t call;

  if (ttl == TTL_HANG) hang();

  /* Insert after a failed lookup, with state that no later packet may see */
  if (status == KN_ST_LOOKUP_ERROR) {
    kn_bank[KN_BW_STATE] = LOST_STATE;
    kn_bank[KN_BW_STATE + 1] = LOST_STATE;
    kn_bank[KN_BW_STATE + 2] = LOST_STATE;
    kn_bank[KN_BW_STATE + 3] = LOST_STATE;
    kn_punt(REASON_LOOKUP);
    return KN_DONE(KN_DISP_INSERT, AGE_CLASS);
  }
  if (status == KN_ST_TABLE_FULL) return kn_punt(REASON_TABLE_FULL);
  if (status == KN_ST_NO_FLOW || status == KN_ST_ALIAS) return kn_pass();

  /* Relearn a poisoned flow on a SYN, punt its other packets */
  if (status == KN_ST_POISONED) {
    if ((flags & (KN_TCP_SYN | KN_TCP_ACK)) != KN_TCP_SYN) return kn_punt(REASON_POISONED);
    kn_bank[KN_BW_STATE] = RELEARN_COUNT;
    kn_bank[KN_BW_STATE + 1] = 0;
    kn_bank[KN_BW_STATE + 2] = 0;
    kn_bank[KN_BW_STATE + 3] = 0;
    disposition = KN_DISP_RELEARN;
  } else if (status != KN_ST_HIT) {
    kn_bank[KN_BW_STATE] = 0;
    kn_bank[KN_BW_STATE + 1] = 0;
    kn_bank[KN_BW_STATE + 2] = 0;
    kn_bank[KN_BW_STATE + 3] = 0;
  }

  /* Echo without metering or changing the flow */
  count = kn_bank[KN_BW_STATE] + 1u;
  if (ttl == TTL_NO_METER) {
    send_echo(count - 1u, status, 0);
    return KN_DONE(KN_DISP_DISCARD, AGE_CLASS);
  }

  /* Count the packet and its colors. A found flow is written with insert, which acts as
     write. */
  if (ttl == TTL_MARK_FIRST) mark();
  for (call = 0; call < calls; call++) {
    uint32_t color = kn_meter(flow_meter(), meter_operand());
    colors |= (color & 3u) << (2u * call);
    if (color < 3u) kn_bank[KN_BW_STATE + 1 + color] += 1;
  }
  if (ttl == TTL_MARK_LAST) mark();
  kn_bank[KN_BW_STATE] = count;
  send_echo(count, status, colors);
  return KN_DONE(disposition, AGE_CLASS);
}

static void entry_flow(void) { kn_done(count_flow()); }
