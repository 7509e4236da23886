/* Flow counter test programs, shared parts */
#ifndef FLOW_COUNT_FW_H
#define FLOW_COUNT_FW_H

#include "kn_fw_util.h"

#ifndef __riscv
#include <stdio.h>
#include <stdlib.h>
#endif

/* State word 0 counts the flow's packets, words 1 to 3 its colors */
#define RELEARN_COUNT 1000u
#define AGE_CLASS 2u

/* TTL marker of a packet that hangs, kept out of the flow key */
#define TTL_HANG 13u

#define REASON_LOOKUP 3u
#define REASON_POISONED 5u
#define REASON_TABLE_FULL 6u

/* Meter of the flow: bits 13:0 of the ports word, which the meter instruction takes as
   its index, so every pool flow has a meter of its own */
static uint32_t flow_meter(void) { return kn_bank[KN_BW_PORTS]; }

/* Meter operand: the length word holds the frame length in bits 13:0 and the EtherType in
   bits 31:16. The meter reads bits 17:16 as the pre-color, which is green for IPv4, and the
   cases configure color-blind meters anyway, so the word is passed as it is. */
static uint32_t meter_operand(void) { return kn_bank[KN_BW_LEN]; }

/* Spin until the watchdog kills the thread. The model predicts the kill and never runs a
   hang packet natively, so the native build stops there. */
static void spin_until_killed(const char *program) {
#ifdef __riscv
  (void)program;
  for (;;) __asm__ volatile("");
#else
  fprintf(stderr, "%s: a hang packet reached the native build\n", program);
  abort();
#endif
}

/* Dispatch table of both programs, each with its own flow entry */
static void entry_flow(void);

static void entry_pass(void) { kn_done(kn_pass()); }

static void entry_malformed(void) { kn_done(kn_drop()); }

KN_DISPATCH_TABLE = {
    entry_pass,       entry_flow,       entry_flow,       entry_pass,
    entry_pass,       entry_flow,       entry_flow,       entry_pass,
    entry_pass,       entry_malformed,  entry_pass,       kn_entry_default,
    kn_entry_default, kn_entry_default, kn_entry_default, kn_entry_default,
};

#endif
