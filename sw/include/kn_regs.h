/* Kalocsa-NPU registers and codes */
#ifndef KN_REGS_H
#define KN_REGS_H

#define KN_BIT(n) (1u << (n))

/* Sizes */
#define KN_PORT_HOST 15u
#define KN_ENGINES 16u
#define KN_THREADS_PER_ENG 4u
#define KN_THREADS 64u
#define KN_BANK_WORDS 32u
#define KN_IMEM_WORDS 2048u
#define KN_DMEM_WORDS 512u
#define KN_WATCHDOG_RESET 256u
#define KN_SEQ_SLOTS 512u
#define KN_KEY_BYTES 40u
#define KN_LINE_BYTES 64u
#define KN_BUCKET_SLOTS 8u
#define KN_BUCKET_LOG2_MAX 19u
#define KN_STAMP_SHIFT 20u
#define KN_AGE_CLASSES 8u
#define KN_METERS 16384u
#define KN_RATE_FRAC 16u
#define KN_TOKEN_FRAC 16u
#define KN_UCODE_WORDS 64u
#define KN_CLASSES 16u
#define KN_MAL_CODES 32u

/* Control and status registers */
#define KN_REG_ID 0x00000u
#define KN_REG_CTRL 0x00004u
#define KN_REG_STATUS 0x00008u
#define KN_REG_QUARANTINE 0x0000Cu
#define KN_REG_WATCHDOG 0x00010u
#define KN_REG_SEED_LO 0x00014u
#define KN_REG_SEED_HI 0x00018u
#define KN_REG_BUCKET_BASE_LO 0x0001Cu
#define KN_REG_BUCKET_BASE_HI 0x00020u
#define KN_REG_ENTRY_BASE_LO 0x00024u
#define KN_REG_ENTRY_BASE_HI 0x00028u
#define KN_REG_BUCKET_LOG2 0x0002Cu
#define KN_REG_MIN_FRAME 0x00030u
#define KN_REG_MAX_FRAME 0x00034u
#define KN_REG_AGE_CTRL 0x00038u
#define KN_REG_ENG_FAILED 0x0003Cu
#define KN_REG_AGE_TIMEOUT 0x00040u
#define KN_REG_SCRUB_CTRL 0x00060u
#define KN_REG_FREE_CELLS 0x00064u
#define KN_REG_FREE_CONTEXTS 0x00068u
#define KN_REG_FREE_LOCKS 0x0006Cu
#define KN_REG_FREE_READ_SLOTS 0x00070u
#define KN_REG_FREE_THREADS 0x00074u
#define KN_REG_FREE_ORDER_SLOTS 0x00078u
#define KN_REG_DISPATCH 0x00080u
#define KN_REG_MAL_ACTION_LO 0x000C0u
#define KN_REG_MAL_ACTION_HI 0x000C4u
#define KN_REG_HOST_QUEUE 0x000C8u

#define KN_AGE_TIMEOUT_REG(c) (KN_REG_AGE_TIMEOUT + 4u * (c))
#define KN_DISPATCH_REG(k) (KN_REG_DISPATCH + 4u * (k))

/* Meter configuration window */
#define KN_REG_MTR_INDEX 0x00100u
#define KN_REG_MTR_CIR 0x00104u
#define KN_REG_MTR_CBS 0x00108u
#define KN_REG_MTR_EBS 0x0010Cu
#define KN_REG_MTR_CMD 0x00110u
#define KN_REG_MTR_TC_LO 0x00114u
#define KN_REG_MTR_TC_HI 0x00118u
#define KN_REG_MTR_TE_LO 0x0011Cu
#define KN_REG_MTR_TE_HI 0x00120u
#define KN_REG_MTR_LAST_LO 0x00124u
#define KN_REG_MTR_LAST_HI 0x00128u

/* Counters, interrupt and error log */
#define KN_REG_COUNTERS 0x01000u
#define KN_REG_IRQ_CAUSE 0x02000u
#define KN_REG_IRQ_ENABLE 0x02004u
#define KN_REG_LOG_COUNT 0x02008u
#define KN_REG_LOG_DATA 0x0200Cu
#define KN_REG_LOG_POP 0x0201Cu

#define KN_COUNTER_REG(n) (KN_REG_COUNTERS + 4u * (n))
#define KN_LOG_DATA_REG(i) (KN_REG_LOG_DATA + 4u * (i))

/* Load windows */
#define KN_WIN_UCODE 0x04000u
#define KN_WIN_IMEM 0x20000u
#define KN_WIN_IMEM_ALL 0x40000u
#define KN_WIN_DMEM 0x80000u
#define KN_WIN_DMEM_ALL 0xA0000u

#define KN_WIN_ENGINE_STRIDE 0x2000u
#define KN_WIN_THREAD_STRIDE 0x800u
#define KN_UCODE_ADDR(i) (KN_WIN_UCODE + 4u * (i))
#define KN_IMEM_ADDR(e, offset) (KN_WIN_IMEM + KN_WIN_ENGINE_STRIDE * (e) + (offset))
#define KN_DMEM_ADDR(e, t, offset) \
  (KN_WIN_DMEM + KN_WIN_ENGINE_STRIDE * (e) + KN_WIN_THREAD_STRIDE * (t) + (offset))

/* Register values and bits */
#define KN_ID_VALUE 0x4B4E0100u
#define KN_CTRL_RX_ENABLE 0u
#define KN_CTRL_AUTO_INSERT 1u
#define KN_CTRL_TABLE_INIT 2u
#define KN_STATUS_INIT_DONE 0u
#define KN_STATUS_DRAINED 1u
#define KN_STATUS_TABLE_INIT_BUSY 2u
#define KN_STATUS_RX_ENABLE 3u
#define KN_STATUS_AGE_BUSY 4u
#define KN_QUARANTINE_RESET 0xFFFFu
#define KN_MIN_FRAME_RESET 60u
#define KN_MAX_FRAME_RESET 9216u
#define KN_AGE_CTRL_ENABLE 31u
#define KN_SCRUB_CTRL_ENABLE 31u
#define KN_SCRUB_CTRL_RESET 0x00000100u
#define KN_MTR_CMD_WRITE 0u
#define KN_MTR_CMD_READ 1u
#define KN_MTR_CMD_AWARE 2u
#define KN_MTR_CMD_BUSY 31u

/* Counter indices */
#define KN_CNT_RX_FRAMES 0u
#define KN_CNT_RX_DROP_MAC_ERROR 1u
#define KN_CNT_RX_DROP_NO_CELL 2u
#define KN_CNT_RX_DROP_RUNT 3u
#define KN_CNT_RX_DROP_OVERSIZE 4u
#define KN_CNT_RX_DROP_DISABLED 5u
#define KN_CNT_INJECT_FRAMES 6u
#define KN_CNT_MALFORMED 7u
#define KN_CNT_TABLE_FULL 8u
#define KN_CNT_LOOKUP_ERROR 9u
#define KN_CNT_INSERTS 10u
#define KN_CNT_DELETES 11u
#define KN_CNT_CACHE_HITS 12u
#define KN_CNT_CACHE_MISSES 13u
#define KN_CNT_TX_FRAMES 14u
#define KN_CNT_TX_ABORTED 15u
#define KN_CNT_PUNT_FRAMES 16u
#define KN_CNT_PUNT_DROPS 17u
#define KN_CNT_OUT_DROPS 18u
#define KN_CNT_THREAD_FAULTS 19u
#define KN_CNT_ECC_CORRECTED 20u
#define KN_CNT_ECC_UNCORRECTED 21u
#define KN_CNT_PARITY 22u
#define KN_CNT_AXI_ERRORS 23u
#define KN_CNT_AGED 24u
#define KN_CNT_METER_OPS 25u
#define KN_CNT_AGE_CHECKS 26u
#define KN_CNT_AGE_SKIPPED 27u
#define KN_CNT_SCRUB_PASSES 28u
#define KN_CNT_PAIR_FAILED 29u
#define KN_CNT_METER_REFUSED 30u
#define KN_CNT_NUM 32u

/* Interrupt cause bits */
#define KN_IRQ_LOG 0u
#define KN_IRQ_ECC_UNCORR 1u
#define KN_IRQ_PARITY 2u
#define KN_IRQ_THREAD_FAULT 3u
#define KN_IRQ_AXI_ERROR 4u
#define KN_IRQ_TABLE_INIT_DONE 5u
#define KN_IRQ_LOG_OVERFLOW 6u

/* Error log word 0 */
#define KN_LOG_CODE_LSB 0u
#define KN_LOG_UNIT_LSB 8u
#define KN_LOG_ENGINE_LSB 16u
#define KN_LOG_THREAD_LSB 20u

/* Error log event codes */
#define KN_EV_ECC_CORR 0u
#define KN_EV_ECC_UNCORR 1u
#define KN_EV_PARITY 2u
#define KN_EV_THREAD_FAULT 3u
#define KN_EV_AXI_RD_ERR 4u
#define KN_EV_AXI_WR_ERR 5u
/* Not used. A full bucket is counted in TABLE_FULL and not logged. */
#define KN_EV_TABLE_FULL 6u
#define KN_EV_PUNT_DROP 7u
#define KN_EV_TX_ABORT 8u
#define KN_EV_PAIR_FAILED 9u
#define KN_EV_POISON_WRITE 10u

/* Units in error log entries */
#define KN_UNIT_RX 0u
#define KN_UNIT_PBUF 1u
#define KN_UNIT_FEX 2u
#define KN_UNIT_DSP 3u
#define KN_UNIT_FSC 4u
#define KN_UNIT_FLK 5u
#define KN_UNIT_ENG 6u
#define KN_UNIT_MTR 7u
#define KN_UNIT_FMO 8u
#define KN_UNIT_ORD 9u
#define KN_UNIT_TX 10u
#define KN_UNIT_HIF 11u
#define KN_UNIT_AGE 12u

/* Lookup status */
#define KN_ST_HIT 0u
#define KN_ST_NEW 1u
#define KN_ST_NOT_FOUND 2u
#define KN_ST_TABLE_FULL 3u
#define KN_ST_LOOKUP_ERROR 4u
#define KN_ST_POISONED 5u
#define KN_ST_ALIAS 6u
#define KN_ST_NO_FLOW 7u

/* Age check outcomes */
#define KN_AGE_KEPT 0u
#define KN_AGE_EXPIRED 1u
#define KN_AGE_SKIPPED 2u
#define KN_AGE_GONE 3u

/* Key types */
#define KN_KEY_NONE 0u
#define KN_KEY_IPV4 1u
#define KN_KEY_IPV6 2u

/* Packet classes */
#define KN_CLASS_OTHER 0u
#define KN_CLASS_IPV4_TCP 1u
#define KN_CLASS_IPV4_UDP 2u
#define KN_CLASS_IPV4_ICMP 3u
#define KN_CLASS_IPV4_OTHER 4u
#define KN_CLASS_IPV6_TCP 5u
#define KN_CLASS_IPV6_UDP 6u
#define KN_CLASS_IPV6_ICMP 7u
#define KN_CLASS_IPV6_OTHER 8u
#define KN_CLASS_MALFORMED 9u
#define KN_CLASS_ARP 10u

/* Malformed codes */
#define KN_MAL_NONE 0u
#define KN_MAL_L2_TRUNC 1u
#define KN_MAL_VLAN_DEPTH 2u
#define KN_MAL_IPV4_TRUNC 3u
#define KN_MAL_IPV4_VERSION 4u
#define KN_MAL_IPV4_IHL 5u
#define KN_MAL_IPV4_CSUM 6u
#define KN_MAL_IPV4_LEN_LONG 7u
#define KN_MAL_IPV4_LEN_SHORT 8u
#define KN_MAL_IPV6_TRUNC 9u
#define KN_MAL_IPV6_VERSION 10u
#define KN_MAL_IPV6_LEN_LONG 11u
#define KN_MAL_IPV6_EXT_DEPTH 12u
#define KN_MAL_IPV6_EXT_TRUNC 13u
#define KN_MAL_TCP_TRUNC 14u
#define KN_MAL_TCP_OFFSET 15u
#define KN_MAL_UDP_TRUNC 16u
#define KN_MAL_UDP_LEN 17u
#define KN_MAL_ICMP_TRUNC 18u
#define KN_MAL_L4_CSUM 19u
#define KN_MAL_BEYOND_WINDOW 20u
#define KN_MAL_BUFFER_ERROR 21u

/* Malformed actions */
#define KN_MACT_FLOW 0u
#define KN_MACT_NO_FLOW 1u
#define KN_MACT_DROP 2u
#define KN_MACT_PUNT 3u

/* done dispositions */
#define KN_DISP_WRITE 0u
#define KN_DISP_DISCARD 1u
#define KN_DISP_INSERT 2u
#define KN_DISP_DELETE 3u
#define KN_DISP_RELEARN 4u

/* Partner commands in done */
#define KN_PARTNER_NONE 0u
#define KN_PARTNER_PAIR 1u
#define KN_PARTNER_UNPAIR 2u

/* Result word destinations */
#define KN_DEST_DROP 0u
#define KN_DEST_MAC 1u
#define KN_DEST_HOST 2u

/* Meter colors */
#define KN_GREEN 0u
#define KN_YELLOW 1u
#define KN_RED 2u
#define KN_REFUSED 3u

/* Thread fault reasons */
#define KN_FAULT_NONE 0u
#define KN_FAULT_WATCHDOG 1u
#define KN_FAULT_ILLEGAL 2u
#define KN_FAULT_MISALIGNED 3u
#define KN_FAULT_ACCESS 4u
#define KN_FAULT_ECALL 5u
#define KN_FAULT_EBREAK 6u
#define KN_FAULT_EMIT 7u
#define KN_FAULT_PARITY 8u

/* Punt reasons on the host stream */
#define KN_PUNT_FIRMWARE 0x00u
#define KN_PUNT_FAULT 0x80u
#define KN_PUNT_MALFORMED 0xC0u

/* Receive drop reasons */
#define KN_DROP_MAC_ERROR 0u
#define KN_DROP_NO_CELL 1u
#define KN_DROP_RUNT 2u
#define KN_DROP_OVERSIZE 3u
#define KN_DROP_DISABLED 4u

/* Stream tuser */
#define KN_TU_PORT_LSB 0u
#define KN_TU_ERROR 4u
#define KN_TU_REASON_LSB 8u
#define KN_TU_REASON_W 8u
#define KN_TU_TS_LSB 16u

/* Bank words at dispatch */
#define KN_BW_INFO 0u
#define KN_BW_LEN 1u
#define KN_BW_TS_LO 2u
#define KN_BW_TS_HI 3u
#define KN_BW_L3 4u
#define KN_BW_L4 5u
#define KN_BW_PORTS 6u
#define KN_BW_TCP_SEQ 7u
#define KN_BW_SRC_ADDR 8u
#define KN_BW_DST_ADDR 12u
#define KN_BW_KEY 16u
#define KN_BW_HW 26u
#define KN_BW_STATE 28u
#define KN_STATE_WORDS 4u

/* Bank words at retire */
#define KN_BW_NEW_SRC_ADDR 8u
#define KN_BW_NEW_DST_ADDR 12u
#define KN_BW_NEW_PORTS 16u
#define KN_BW_VLAN_PUSH 17u
#define KN_BW_NEW_DST_MAC 18u
#define KN_BW_NEW_SRC_MAC 20u

/* Info word (bank word 0) */
#define KN_INFO_STATUS_LSB 0u
#define KN_INFO_CLASS_LSB 4u
#define KN_INFO_MAL_LSB 8u
#define KN_INFO_PORT_LSB 16u
#define KN_INFO_DIR 20u
#define KN_INFO_KEY_TYPE_LSB 21u
#define KN_INFO_VLANS_LSB 24u
#define KN_INFO_IPV4_OPTIONS 26u
#define KN_INFO_FRAGMENT 27u
#define KN_INFO_REISSUED 28u

/* Length word (bank word 1) */
#define KN_LENW_LEN_LSB 0u
#define KN_LENW_ETYPE_LSB 16u

/* Timestamp high word (bank word 3) */
#define KN_TSW_OUTER_TCI_LSB 16u

/* L3 word (bank word 4) */
#define KN_L3W_INNER_TCI_LSB 0u
#define KN_L3W_TTL_LSB 16u
#define KN_L3W_TOS_LSB 24u

/* L4 word (bank word 5) */
#define KN_L4W_PROTO_LSB 0u
#define KN_L4W_FLAGS_LSB 8u
#define KN_L4W_L3_OFF_LSB 16u
#define KN_L4W_L4_OFF_LSB 24u

/* Ports word (bank word 6) */
#define KN_PORTW_SRC_LSB 0u
#define KN_PORTW_DST_LSB 16u

/* Flow key bytes */
#define KN_KEY_ADDR_A 0u
#define KN_KEY_ADDR_B 16u
#define KN_KEY_PORT_A 32u
#define KN_KEY_PORT_B 34u
#define KN_KEY_PROTO 36u
#define KN_KEY_TYPE 37u

/* Entry line bytes */
#define KN_LINE_KEY 0u
#define KN_LINE_HW 40u
#define KN_LINE_STAMP 44u
#define KN_LINE_STATE 48u

/* Hardware byte of an entry */
#define KN_HW_VALID 0u
#define KN_HW_POISON 1u
#define KN_HW_CLASS_LSB 2u
#define KN_HW_REPLY 5u

/* Bucket slot bits */
#define KN_SLOT_SIG_LSB 0u
#define KN_SLOT_VALID 32u
#define KN_SLOT_POISON 33u
#define KN_SLOT_W 64u

/* Flow hash bits */
#define KN_HASH_SET_LSB 0u
#define KN_HASH_TAG_LSB 9u
#define KN_HASH_SIG_LSB 32u

/* Result word */
#define KN_RES_DEST_LSB 0u
#define KN_RES_REASON_LSB 2u
#define KN_RES_REASON_W 6u
#define KN_RES_DST_MAC 8u
#define KN_RES_SRC_MAC 9u
#define KN_RES_SRC_ADDR 10u
#define KN_RES_DST_ADDR 11u
#define KN_RES_SRC_PORT 12u
#define KN_RES_DST_PORT 13u
#define KN_RES_TTL_DEC 14u
#define KN_RES_DSCP 15u
#define KN_RES_DSCP_LSB 16u
#define KN_RES_VLAN_PUSH 22u
#define KN_RES_VLAN_POP 23u

/* done and meter operands */
#define KN_DONE_DISP_LSB 0u
#define KN_DONE_CLASS_LSB 4u
#define KN_DONE_PARTNER_LSB 8u
#define KN_DONE_PARTNER_CLASS_LSB 12u
#define KN_BANK_ENTRY_WORD 26u
#define KN_BANK_ENTRY_LSB 8u
#define KN_MTRQ_BYTES_LSB 0u
#define KN_MTRQ_COLOR_LSB 16u

/* custom-0 encodings */
#define KN_OP_CUSTOM0 0x0Bu
#define KN_F3_DONE 0u
#define KN_F3_METER 1u
#define KN_F3_EMIT 2u

/* Thread address map */
#define KN_DMEM_BASE 0x00000000u
#define KN_DMEM_BYTES 0x00000800u
#define KN_BANK_BASE 0x00001000u
#define KN_BANK_BYTES 0x00000080u

#endif
