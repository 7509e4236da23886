/* Kalocsa-NPU parser microcode */
#ifndef KN_UCODE_H
#define KN_UCODE_H

#include <stdint.h>

#define KN_UCODE_WORDS 64u

/* Instruction fields */
#define KN_UC_OP_LSB 0u
#define KN_UC_BASE_LSB 4u
#define KN_UC_STOP_LSB 10u
#define KN_UC_CLASS_LSB 18u
#define KN_UC_CSUM (1u << 22)
#define KN_UC_PORTS (1u << 23)
#define KN_UC_ECHO (1u << 24)

/* Header operations */
#define KN_UC_OP_END 0u
#define KN_UC_OP_ETH 1u
#define KN_UC_OP_IPV4 2u
#define KN_UC_OP_IPV6 3u
#define KN_UC_OP_EXT 4u
#define KN_UC_OP_TCP 5u
#define KN_UC_OP_UDP 6u
#define KN_UC_OP_ICMP 7u
#define KN_UC_OP_ICMP6 8u
#define KN_UC_OP_ARP 9u

/* Jump-table selectors after Ethernet */
#define KN_UC_SEL_ETH_IPV4 0u
#define KN_UC_SEL_ETH_IPV6 1u
#define KN_UC_SEL_ETH_ARP 2u
#define KN_UC_SEL_ETH_OTHER 3u

/* Jump-table selectors after IPv4, IPv6 and extension headers */
#define KN_UC_SEL_L3_TCP 0u
#define KN_UC_SEL_L3_UDP 1u
#define KN_UC_SEL_L3_ICMP 2u
#define KN_UC_SEL_L3_OTHER 3u
#define KN_UC_SEL_L3_EXT 4u

/* Packet classes */
#define KN_UC_CLASS_OTHER 0u
#define KN_UC_CLASS_IPV4_TCP 1u
#define KN_UC_CLASS_IPV4_UDP 2u
#define KN_UC_CLASS_IPV4_ICMP 3u
#define KN_UC_CLASS_IPV4_OTHER 4u
#define KN_UC_CLASS_IPV6_TCP 5u
#define KN_UC_CLASS_IPV6_UDP 6u
#define KN_UC_CLASS_IPV6_ICMP 7u
#define KN_UC_CLASS_IPV6_OTHER 8u
#define KN_UC_CLASS_ARP 10u

/* Encode one instruction */
#define KN_UC_STOP(sel) (1u << (sel))
#define KN_UC_INSN(op, base, stop, cls, flags)                                     \
  (((uint32_t)(op) << KN_UC_OP_LSB) | ((uint32_t)(base) << KN_UC_BASE_LSB) |       \
   ((uint32_t)(stop) << KN_UC_STOP_LSB) | ((uint32_t)(cls) << KN_UC_CLASS_LSB) |   \
   (uint32_t)(flags))

/* Instruction addresses of the standard program */
enum kn_ucode_addr {
  KN_UC_ETH = 0,
  KN_UC_IPV4 = 1,
  KN_UC_IPV6 = 2,
  KN_UC_ARP = 3,
  KN_UC_ETH_OTHER = 4,
  KN_UC_IPV4_TCP = 5,
  KN_UC_IPV4_UDP = 6,
  KN_UC_IPV4_ICMP = 7,
  KN_UC_IPV4_OTHER = 8,
  KN_UC_IPV6_TCP = 9,
  KN_UC_IPV6_UDP = 10,
  KN_UC_IPV6_ICMP = 11,
  KN_UC_IPV6_OTHER = 12,
  KN_UC_IPV6_EXT = 13,
  KN_UC_PROGRAM_LEN = 14
};

/*
 * Each header instruction jumps to base + selector, so the words after its base form its jump
 * table. A table entry whose selector is in the stop mask is never reached and holds an END.
 */
static const uint32_t kn_ucode_program[KN_UC_PROGRAM_LEN] = {
    /* KN_UC_ETH */
    KN_UC_INSN(KN_UC_OP_ETH, KN_UC_IPV4, KN_UC_STOP(KN_UC_SEL_ETH_OTHER), KN_UC_CLASS_OTHER, 0),
    /* KN_UC_IPV4 */
    KN_UC_INSN(KN_UC_OP_IPV4, KN_UC_IPV4_TCP, KN_UC_STOP(KN_UC_SEL_L3_OTHER), KN_UC_CLASS_IPV4_OTHER,
               0),
    /* KN_UC_IPV6 */
    KN_UC_INSN(KN_UC_OP_IPV6, KN_UC_IPV6_TCP, KN_UC_STOP(KN_UC_SEL_L3_OTHER), KN_UC_CLASS_IPV6_OTHER,
               0),
    /* KN_UC_ARP */
    KN_UC_INSN(KN_UC_OP_ARP, 0, KN_UC_STOP(0), KN_UC_CLASS_ARP, 0),
    /* KN_UC_ETH_OTHER */
    KN_UC_INSN(KN_UC_OP_END, 0, 0, KN_UC_CLASS_OTHER, 0),
    /* KN_UC_IPV4_TCP */
    KN_UC_INSN(KN_UC_OP_TCP, 0, KN_UC_STOP(0), KN_UC_CLASS_IPV4_TCP, KN_UC_CSUM | KN_UC_PORTS),
    /* KN_UC_IPV4_UDP */
    KN_UC_INSN(KN_UC_OP_UDP, 0, KN_UC_STOP(0), KN_UC_CLASS_IPV4_UDP, KN_UC_CSUM | KN_UC_PORTS),
    /* KN_UC_IPV4_ICMP: ICMP over IPv4 carries no pseudo-header and is not verified */
    KN_UC_INSN(KN_UC_OP_ICMP, 0, KN_UC_STOP(0), KN_UC_CLASS_IPV4_ICMP, KN_UC_ECHO),
    /* KN_UC_IPV4_OTHER */
    KN_UC_INSN(KN_UC_OP_END, 0, 0, KN_UC_CLASS_IPV4_OTHER, 0),
    /* KN_UC_IPV6_TCP */
    KN_UC_INSN(KN_UC_OP_TCP, 0, KN_UC_STOP(0), KN_UC_CLASS_IPV6_TCP, KN_UC_CSUM | KN_UC_PORTS),
    /* KN_UC_IPV6_UDP */
    KN_UC_INSN(KN_UC_OP_UDP, 0, KN_UC_STOP(0), KN_UC_CLASS_IPV6_UDP, KN_UC_CSUM | KN_UC_PORTS),
    /* KN_UC_IPV6_ICMP */
    KN_UC_INSN(KN_UC_OP_ICMP6, 0, KN_UC_STOP(0), KN_UC_CLASS_IPV6_ICMP, KN_UC_CSUM | KN_UC_ECHO),
    /* KN_UC_IPV6_OTHER */
    KN_UC_INSN(KN_UC_OP_END, 0, 0, KN_UC_CLASS_IPV6_OTHER, 0),
    /* KN_UC_IPV6_EXT: shares the IPv6 jump table, and the third extension header is malformed */
    KN_UC_INSN(KN_UC_OP_EXT, KN_UC_IPV6_TCP, KN_UC_STOP(KN_UC_SEL_L3_OTHER), KN_UC_CLASS_IPV6_OTHER,
               0),
};

#endif /* KN_UCODE_H */
