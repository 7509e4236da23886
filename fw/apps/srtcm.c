/* srTCM marking with DiffServ remarking */
#include "kn_fw_util.h"

/* State word 0 holds the flow's meter, the next three count packets by color */
#define METER_VALID 0x80000000u
#define METER_MASK 0x3fffu
#define NO_FLOW_METER 0u
#define AGE_CLASS 2u

/* AF1x drop precedences as pre-colors for color-aware meters */
static const uint8_t precolor[64] = {
    [12] = KN_YELLOW, [20] = KN_YELLOW, [28] = KN_YELLOW, [36] = KN_YELLOW,
    [14] = KN_RED,    [22] = KN_RED,    [30] = KN_RED,    [38] = KN_RED,
};

/* DSCP written for green and yellow (AF11, AF12), red is dropped */
static const uint8_t dscp_for_color[4] = {10, 12, 14, 14};

static uint32_t key_meter(uint32_t info) {
  uint32_t hash = kn_bank[KN_BW_KEY + 3] ^ kn_bank[KN_BW_KEY + 7] ^ kn_bank[KN_BW_KEY + 8] ^
                  kn_bank[KN_BW_KEY + 9];

  /* Fold the upper address words of IPv6 keys */
  if (KN_INFO_KEY_TYPE(info) == 2) {
    hash ^= kn_bank[KN_BW_KEY] ^ kn_bank[KN_BW_KEY + 1] ^ kn_bank[KN_BW_KEY + 2];
    hash ^= kn_bank[KN_BW_KEY + 4] ^ kn_bank[KN_BW_KEY + 5] ^ kn_bank[KN_BW_KEY + 6];
  }
  return (hash * 0x9e3779b1u) >> 18;
}

static uint32_t mark(void) {
  uint32_t info = kn_info();
  uint32_t status = KN_INFO_STATUS(info);
  uint32_t state = kn_bank[KN_BW_STATE];
  uint32_t disposition = KN_DISP_WRITE;
  uint32_t meter;
  uint32_t dscp;
  uint32_t color;

  /* Pick the meter and how the state is kept */
  if (status == KN_ST_NO_FLOW) {
    meter = NO_FLOW_METER;
  } else if ((status == KN_ST_HIT || status == KN_ST_NEW) && (state & METER_VALID)) {
    meter = state & METER_MASK;
  } else {
    meter = key_meter(info);
    if (status == KN_ST_NOT_FOUND) {
      disposition = KN_DISP_INSERT;
    } else if (status == KN_ST_POISONED) {
      disposition = KN_DISP_RELEARN;
    } else if (status != KN_ST_HIT && status != KN_ST_NEW) {
      disposition = KN_DISP_DISCARD;
    }
    if (disposition != KN_DISP_WRITE) {
      kn_bank[KN_BW_STATE + 1] = 0;
      kn_bank[KN_BW_STATE + 2] = 0;
      kn_bank[KN_BW_STATE + 3] = 0;
    }
    kn_bank[KN_BW_STATE] = METER_VALID | meter;
  }

  /* Meter the frame with the pre-color of its DSCP */
  dscp = kn_bank[KN_BW_L3] >> 26;
  color = kn_meter(meter, KN_METER_OPERAND(kn_bank[KN_BW_LEN] & 0x3fffu, precolor[dscp]));

  /* Count the color, drop red and remark the rest */
  if (color >= KN_RED) {
    kn_bank[KN_BW_STATE + 3] += 1;
    return KN_DONE(disposition, AGE_CLASS);
  }
  kn_bank[KN_BW_STATE + 1 + color] += 1;
  kn_emit(KN_DEST_MAC | KN_RES_DSCP(dscp_for_color[color]));
  return KN_DONE(disposition, AGE_CLASS);
}

static void entry_ip(void) { kn_done(mark()); }

static void entry_pass(void) { kn_done(kn_pass()); }

static void entry_malformed(void) { kn_done(kn_drop()); }

KN_DISPATCH_TABLE = {
    entry_pass,       entry_ip,         entry_ip,         entry_ip,
    entry_ip,         entry_ip,         entry_ip,         entry_ip,
    entry_ip,         entry_malformed,  entry_pass,       kn_entry_default,
    kn_entry_default, kn_entry_default, kn_entry_default, kn_entry_default,
};
