/* Engine firmware interface */
#ifndef KN_FW_H
#define KN_FW_H

#include <stdint.h>

/* Bank words at dispatch */
#define KN_BW_INFO 0
#define KN_BW_LEN 1
#define KN_BW_TS_LO 2
#define KN_BW_TS_HI 3
#define KN_BW_L3 4
#define KN_BW_L4 5
#define KN_BW_PORTS 6
#define KN_BW_TCP_SEQ 7
#define KN_BW_SRC_ADDR 8
#define KN_BW_DST_ADDR 12
#define KN_BW_KEY 16
#define KN_BW_HW 26
#define KN_BW_STATE 28

/* Bank words at retire */
#define KN_BW_NEW_SRC_ADDR 8
#define KN_BW_NEW_DST_ADDR 12
#define KN_BW_NEW_PORTS 16
#define KN_BW_VLAN_PUSH 17
#define KN_BW_NEW_DST_MAC 18
#define KN_BW_NEW_SRC_MAC 20
#define KN_BW_PARTNER_STATE 22

/* Info word fields */
#define KN_INFO_STATUS(w) ((w) & 0xfu)
#define KN_INFO_CLASS(w) (((w) >> 4) & 0xfu)
#define KN_INFO_MAL(w) (((w) >> 8) & 0xffu)
#define KN_INFO_PORT(w) (((w) >> 16) & 0xfu)
#define KN_INFO_DIR (1u << 20)
#define KN_INFO_KEY_TYPE(w) (((w) >> 21) & 3u)
#define KN_INFO_FRAGMENT (1u << 27)
#define KN_INFO_REISSUED (1u << 28)

/* Hardware word of the entry (bank word 26) */
#define KN_HW_VALID (1u << 0)
#define KN_HW_POISON (1u << 1)
#define KN_HW_REPLY (1u << 5)
#define KN_HW_INDEX(w) (((w) >> 8) & 0x3fffffu)

/* Lookup status */
#define KN_ST_HIT 0u
#define KN_ST_NEW 1u
#define KN_ST_NOT_FOUND 2u
#define KN_ST_TABLE_FULL 3u
#define KN_ST_LOOKUP_ERROR 4u
#define KN_ST_POISONED 5u
#define KN_ST_ALIAS 6u
#define KN_ST_NO_FLOW 7u

/* Packet classes */
#define KN_CLASS_OTHER 0
#define KN_CLASS_IPV4_TCP 1
#define KN_CLASS_IPV4_UDP 2
#define KN_CLASS_IPV4_ICMP 3
#define KN_CLASS_IPV4_OTHER 4
#define KN_CLASS_IPV6_TCP 5
#define KN_CLASS_IPV6_UDP 6
#define KN_CLASS_IPV6_ICMP 7
#define KN_CLASS_IPV6_OTHER 8
#define KN_CLASS_MALFORMED 9
#define KN_CLASS_ARP 10
#define KN_CLASSES 16

/* Result word */
#define KN_DEST_DROP 0u
#define KN_DEST_MAC 1u
#define KN_DEST_HOST 2u
#define KN_RES_REASON(r) (((uint32_t)(r) & 0x3fu) << 2)
#define KN_RES_DST_MAC (1u << 8)
#define KN_RES_SRC_MAC (1u << 9)
#define KN_RES_SRC_ADDR (1u << 10)
#define KN_RES_DST_ADDR (1u << 11)
#define KN_RES_SRC_PORT (1u << 12)
#define KN_RES_DST_PORT (1u << 13)
#define KN_RES_TTL_DEC (1u << 14)
#define KN_RES_DSCP(v) ((1u << 15) | (((uint32_t)(v) & 0x3fu) << 16))
#define KN_RES_VLAN_PUSH (1u << 22)
#define KN_RES_VLAN_POP (1u << 23)

/* done operand */
#define KN_DISP_WRITE 0u
#define KN_DISP_DISCARD 1u
#define KN_DISP_INSERT 2u
#define KN_DISP_DELETE 3u
#define KN_DISP_RELEARN 4u
#define KN_DONE(disp, age_class) ((uint32_t)(disp) | (((uint32_t)(age_class) & 7u) << 4))

/* Partner command in the done operand, on the key of the first output as edited */
#define KN_PAIR (1u << 8)
#define KN_UNPAIR (2u << 8)
#define KN_PARTNER_AGE(age_class) (((uint32_t)(age_class) & 7u) << 12)

/* meter operand and colors */
#define KN_METER_OPERAND(bytes, color) (((uint32_t)(bytes) & 0xffffu) | (((uint32_t)(color) & 3u) << 16))
#define KN_GREEN 0u
#define KN_YELLOW 1u
#define KN_RED 2u

/* TCP flags in bank word 5 bits 15:8 */
#define KN_TCP_FIN 0x01u
#define KN_TCP_SYN 0x02u
#define KN_TCP_RST 0x04u
#define KN_TCP_ACK 0x10u

typedef void (*kn_entry_fn)(void);

/* A function that ends the packet with kn_done. The native kn_done returns, so there the
   function returns too and its caller must return at once. */
#ifdef __riscv
#define KN_ENDS_PACKET __attribute__((noreturn))
#else
#define KN_ENDS_PACKET
#endif

#ifdef __riscv

/* Hide the bank address behind an empty asm so that gcc keeps it in one register
   instead of building it again for every access. */
static inline uint32_t *kn_bank_base(void) {
  uint32_t *base;
  __asm__("" : "=r"(base) : "0"(0x1000));
  return base;
}

#define kn_bank (kn_bank_base())

static inline __attribute__((noreturn)) void kn_done(uint32_t operand) {
  __asm__ volatile(".insn r 0x0b, 0, 0, x0, %0, x0" : : "r"(operand) : "memory");
  __builtin_unreachable();
}

static inline uint32_t kn_meter(uint32_t index, uint32_t operand) {
  uint32_t color;
  __asm__ volatile(".insn r 0x0b, 1, 0, %0, %1, %2" : "=r"(color) : "r"(index), "r"(operand));
  return color;
}

static inline void kn_emit(uint32_t word) {
  __asm__ volatile(".insn r 0x0b, 2, 0, x0, %0, x0" : : "r"(word));
}

/* The dispatch table is kept in a section that is not loaded into the engine. */
#define KN_DISPATCH_TABLE \
  const kn_entry_fn kn_dispatch_table[KN_CLASSES] __attribute__((section(".kn_dispatch"), used))

#else

/* Native build: the host harness owns the bank and implements the instructions. */
#ifdef __cplusplus
extern "C" {
#endif
extern uint32_t kn_host_bank[32];
uint32_t kn_host_meter(uint32_t index, uint32_t operand);
void kn_host_emit(uint32_t word);
void kn_host_done(uint32_t operand);
#ifdef __cplusplus
}
#endif

#define kn_bank kn_host_bank
#define kn_done(operand) kn_host_done(operand)
#define kn_meter(index, operand) kn_host_meter((index), (operand))
#define kn_emit(word) kn_host_emit(word)
#define KN_DISPATCH_TABLE const kn_entry_fn kn_dispatch_table[KN_CLASSES]

#endif

void kn_entry_default(void);

#endif
