/* Flow counter firmware for the recovery cases */
#include "kn_fw_util.h"

#ifndef __riscv
#include <stdio.h>
#include <stdlib.h>
#endif

/* State word 0 counts the flow's packets, words 1 to 3 its colors */
#define RELEARN_COUNT 1000u
#define AGE_CLASS 2u

/* TTL markers, kept out of the flow key */
#define TTL_HANG 13u
#define TTL_DISCARD 9u
#define TTL_TWICE 7u

#define REASON_LOOKUP 3u
#define REASON_POISONED 5u
#define REASON_TABLE_FULL 6u

/* Meter of the flow: bits 13:0 of the ports word, which the meter instruction takes as
   its index, so every pool flow has a meter of its own */
static uint32_t flow_meter(void) { return kn_bank[KN_BW_PORTS]; }

/* Meter operand: the length word holds the frame length in bits 13:0 and the EtherType in
   bits 31:16. The meter reads bits 17:16 as the pre-color, which is green for IPv4, and the
   recovery cases configure color-blind meters anyway, so the word is passed as it is. */
static uint32_t meter_operand(void) { return kn_bank[KN_BW_LEN]; }

/* Scribble over the state words, then spin until the watchdog kills the thread */
static void hang(void) {
  kn_bank[KN_BW_STATE] = 0xbad0bad0u;
  kn_bank[KN_BW_STATE + 1] = 0xbad1bad1u;
  kn_bank[KN_BW_STATE + 2] = 0xbad2bad2u;
  kn_bank[KN_BW_STATE + 3] = 0xbad3bad3u;
#ifdef __riscv
  for (;;) __asm__ volatile("");
#else
  fprintf(stderr, "recovery firmware: a hang packet reached the native build\n");
  abort();
#endif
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

static void entry_pass(void) { kn_done(kn_pass()); }

static void entry_malformed(void) { kn_done(kn_drop()); }

KN_DISPATCH_TABLE = {
    entry_pass,       entry_flow,       entry_flow,       entry_pass,
    entry_pass,       entry_flow,       entry_flow,       entry_pass,
    entry_pass,       entry_malformed,  entry_pass,       kn_entry_default,
    kn_entry_default, kn_entry_default, kn_entry_default, kn_entry_default,
};
