/* Register map of the Tugtupite-LLS switching subsystem (byte addresses) */
#ifndef TG_SWITCH_REGS_H
#define TG_SWITCH_REGS_H

#include <stdint.h>

#define TG_NUM_PORTS_SHIPPED 32u
#define TG_CPU_PORT(num_ports) (num_ports)
#define TG_VERSION_ID 0x54470100u

/* Global */
#define TG_REG_VERSION 0x0000u
#define TG_REG_DEVICE_ID 0x0004u
#define TG_REG_FORWARD_CTRL 0x0008u
#define TG_REG_CPU_PAGE_LIMIT 0x000Cu
#define TG_REG_AGING_PERIOD 0x0010u
#define TG_REG_STATUS 0x0014u
#define TG_REG_COMMIT 0x0018u
#define TG_REG_CUT_WORDS 0x001Cu
#define TG_REG_SA_DROPS 0x0020u
#define TG_REG_LEARN_DROPS 0x0024u
#define TG_REG_EVENT_DROPS 0x0028u
#define TG_REG_INJECT_DROPS 0x002Cu

#define TG_FORWARD_UC_MISS_FLOOD (1u << 0)
#define TG_FORWARD_UC_MISS_CPU (1u << 1)
#define TG_FORWARD_MC_MISS_FLOOD (1u << 2)
#define TG_FORWARD_MC_MISS_CPU (1u << 3)
#define TG_FORWARD_BCAST_CPU (1u << 4)
#define TG_FORWARD_IGMP_TRAP (1u << 5)
#define TG_FORWARD_PTP_MODE_SHIFT 6u
#define TG_FORWARD_PTP_MODE_MASK (3u << TG_FORWARD_PTP_MODE_SHIFT)
#define TG_PTP_FORWARD 0u
#define TG_PTP_COPY 1u
#define TG_PTP_REDIRECT 2u

#define TG_CPU_PAGE_LIMIT_MASK 0x7Fu
#define TG_CUT_WORDS_MASK 0x3FFu

#define TG_STATUS_INIT_DONE (1u << 0)
#define TG_STATUS_TBL_BUSY (1u << 1)

#define TG_COMMIT_GO (1u << 0)

/* Time base */
#define TG_REG_TB_CTRL 0x0100u
#define TG_REG_TB_SEC_LO 0x0104u
#define TG_REG_TB_SEC_HI 0x0108u
#define TG_REG_TB_NS 0x010Cu
#define TG_REG_TB_FRAC 0x0110u
#define TG_REG_TB_ADJUST_NS 0x0114u
#define TG_REG_TB_INCR_NS 0x0118u
#define TG_REG_TB_INCR_FRAC 0x011Cu
#define TG_REG_TB_PPS_CTRL 0x0120u
#define TG_REG_TB_PPS_SEC_LO 0x0124u
#define TG_REG_TB_PPS_SEC_HI 0x0128u
#define TG_REG_TB_PPS_NS 0x012Cu
#define TG_REG_TB_PPS_FRAC 0x0130u

#define TG_TB_CTRL_SNAPSHOT (1u << 0)
#define TG_TB_CTRL_STEP (1u << 1)
#define TG_TB_CTRL_ADJUST (1u << 2)
#define TG_TB_SEC_HI_MASK 0xFFFFu
#define TG_TB_INCR_NS_MASK 0xFFu

#define TG_PPS_OUT_EN (1u << 0)
#define TG_PPS_CAPTURE_VALID (1u << 1) /* write 1 to clear */
#define TG_PPS_WIDTH_SHIFT 16u
#define TG_PPS_WIDTH_MASK (0xFFFFu << TG_PPS_WIDTH_SHIFT)

/* Table commands */
#define TG_REG_TBL_CMD 0x0200u
#define TG_REG_TBL_STATUS 0x0204u
#define TG_REG_TBL_VID 0x0208u
#define TG_REG_TBL_KEY_LO 0x020Cu
#define TG_REG_TBL_KEY_HI 0x0210u
#define TG_REG_TBL_MAP_LO 0x0214u
#define TG_REG_TBL_MAP_HI 0x0218u
#define TG_REG_TBL_UNTAG_LO 0x021Cu
#define TG_REG_TBL_UNTAG_HI 0x0220u
#define TG_REG_TBL_PORT 0x0224u
#define TG_REG_TBL_INDEX 0x0228u

#define TG_TBL_CMD_OP_SHIFT 0u
#define TG_TBL_CMD_OP_MASK 0xFu
#define TG_TBL_CMD_TABLE_SHIFT 4u
#define TG_TBL_CMD_TABLE_MASK (3u << TG_TBL_CMD_TABLE_SHIFT)
#define TG_TBL_CMD_STATIC (1u << 8)
#define TG_TBL_CMD(op, table, is_static) \
  ((((uint32_t)(op)) & TG_TBL_CMD_OP_MASK) | (((uint32_t)(table)) << TG_TBL_CMD_TABLE_SHIFT) | \
   ((is_static) ? TG_TBL_CMD_STATIC : 0u))

#define TG_TBL_OP_NOP 0u
#define TG_TBL_OP_INSERT 1u
#define TG_TBL_OP_DELETE 2u
#define TG_TBL_OP_LOOKUP 3u
#define TG_TBL_OP_READ_INDEX 4u
#define TG_TBL_OP_VLAN_WRITE 5u
#define TG_TBL_OP_VLAN_READ 6u
#define TG_TBL_OP_FLUSH_DYNAMIC 7u

#define TG_TBL_UC 0u
#define TG_TBL_MC 1u
#define TG_TBL_VLAN 2u

#define TG_TBL_STATUS_BUSY (1u << 0)
#define TG_TBL_STATUS_DONE (1u << 1)
#define TG_TBL_STATUS_CODE_SHIFT 2u
#define TG_TBL_STATUS_CODE_MASK (7u << TG_TBL_STATUS_CODE_SHIFT)
#define TG_TBL_STATUS_ENTRY_VALID (1u << 8)
#define TG_TBL_STATUS_HIT (1u << 9)
#define TG_TBL_STATUS_STATIC (1u << 10)

#define TG_TBL_OK 0u
#define TG_TBL_NOT_FOUND 1u
#define TG_TBL_FULL 2u
#define TG_TBL_EXISTS 3u
#define TG_TBL_BAD_ARG 4u
#define TG_TBL_EMPTY 5u

#define TG_TBL_VID_MASK 0xFFFu
#define TG_TBL_KEY_HI_MASK 0xFFFFu
#define TG_TBL_MAP_HI_MASK 0x1u
#define TG_TBL_PORT_MASK 0x3Fu
#define TG_TBL_INDEX_MASK 0x3FFFu

/* Per-port block: port 0..NUM_PORTS, the last one the CPU */
#define TG_REG_PORT_BASE 0x1000u
#define TG_REG_PORT_STRIDE 0x40u
#define TG_REG_PORT_CTRL 0x00u
#define TG_REG_PORT_CFG 0x04u
#define TG_REG_PORT_MTU 0x08u
#define TG_REG_PORT_RX_COMP 0x0Cu
#define TG_REG_PORT_TX_COMP 0x10u
#define TG_REG_PORT_VID 0x14u
#define TG_REG_PORT_STATUS 0x18u
#define TG_PORT_REG(port, offset) \
  (TG_REG_PORT_BASE + (uint32_t)(port) * TG_REG_PORT_STRIDE + (offset))

#define TG_PORT_CTRL_ENABLE (1u << 0)
#define TG_PORT_CTRL_SOFT_RESET (1u << 1)

#define TG_PORT_CFG_SPEED_25G (1u << 0)
#define TG_PORT_CFG_CUT_THROUGH (1u << 1)
#define TG_PORT_CFG_TRAILER_SHIFT 2u
#define TG_PORT_CFG_TRAILER_MASK (3u << TG_PORT_CFG_TRAILER_SHIFT)
#define TG_PORT_CFG_PTP_CORR (1u << 4)
#define TG_PORT_CFG_LEARN (1u << 5)
#define TG_TRAILER_OFF 0u
#define TG_TRAILER_APPEND 1u
#define TG_TRAILER_REPLACE 2u

#define TG_PORT_MTU_MASK 0x3FFFu
#define TG_PORT_MTU_MIN 64u
#define TG_PORT_MTU_MAX 9216u
#define TG_PORT_VID_MASK 0xFFFu
#define TG_COMP_NS_SHIFT 16u /* [31:16] ns, [15:0] 2^-16 ns */

#define TG_PORT_STATUS_BUSY (1u << 0)

/* Counters: 64 bits each, read LO first (which latches HI), then HI */
#define TG_REG_CNT_BASE 0x4000u
#define TG_REG_CNT_STRIDE 0x100u
#define TG_CNT_LO(port, counter) \
  (TG_REG_CNT_BASE + (uint32_t)(port) * TG_REG_CNT_STRIDE + (uint32_t)(counter) * 8u)
#define TG_CNT_HI(port, counter) (TG_CNT_LO(port, counter) + 4u)

#define TG_CNT_RX_FRAMES 0u
#define TG_CNT_RX_BYTES 1u
#define TG_CNT_TX_FRAMES 2u
#define TG_CNT_TX_BYTES 3u
#define TG_CNT_RX_64 4u
#define TG_CNT_RX_65_127 5u
#define TG_CNT_RX_128_255 6u
#define TG_CNT_RX_256_511 7u
#define TG_CNT_RX_512_1023 8u
#define TG_CNT_RX_1024_1518 9u
#define TG_CNT_RX_1519_MAX 10u
#define TG_CNT_DROP_FCS 11u
#define TG_CNT_DROP_RUNT 12u
#define TG_CNT_DROP_OVERSIZE 13u
#define TG_CNT_DROP_CODE 14u
#define TG_CNT_DROP_VLAN 15u
#define TG_CNT_DROP_ADMISSION 16u
#define TG_CNT_DROP_CPU_LIMIT 17u
#define TG_CNT_DROP_DISABLED 18u
#define TG_CNT_TX_CUT 19u
#define TG_CNT_TX_STORED 20u
#define TG_CNT_TX_STOMPED 21u
#define TG_CNT_DECISION_STOMP 22u
#define TG_CNT_SPEED_HOLD 23u
#define TG_CNT_DROP_STOPPED 24u
#define TG_NUM_COUNTERS 25u

/* CPU stream formats */
#define TG_INJECT_LEN_MASK 0x3FFFu /* header word 0, frame length without FCS */
#define TG_INJECT_MAP_BIT 64u      /* destination port map from bit 64 up */
#define TG_INJECT_LEN_MIN 60u
#define TG_INJECT_LEN_MAX 9212u

#define TG_RX_HDR_REASON_SHIFT 0u
#define TG_RX_HDR_REASON_MASK 0xFu
#define TG_RX_HDR_PORT_SHIFT 8u
#define TG_RX_HDR_PORT_MASK 0x3Fu
#define TG_RX_HDR_VID_SHIFT 16u
#define TG_RX_HDR_VID_MASK 0xFFFu
#define TG_RX_HDR_LEN_SHIFT 32u
#define TG_RX_HDR_LEN_MASK 0x3FFFu
#define TG_RX_HDR_STAMP_BIT 48u /* seconds low 32, ns 32, fraction 16, from bit 48 up */

#define TG_EVENT_FLAG_BIT 127u
#define TG_EVENT_KIND_SHIFT 0u
#define TG_EVENT_KIND_MASK 0x7u
#define TG_EVENT_VID_SHIFT 3u
#define TG_EVENT_MAC_SHIFT 15u
#define TG_EVENT_PORT_SHIFT 63u
#define TG_EVENT_OLD_PORT_SHIFT 69u
#define TG_EVENT_LEARNED 1u
#define TG_EVENT_MOVED 2u
#define TG_EVENT_AGED 3u
#define TG_EVENT_TABLE_FULL 4u

#define TG_CPU_REASON_UC_MISS 1u
#define TG_CPU_REASON_MC_MISS 2u
#define TG_CPU_REASON_BCAST 3u
#define TG_CPU_REASON_IGMP 4u
#define TG_CPU_REASON_PTP 5u
#define TG_CPU_REASON_TABLE 6u
#define TG_CPU_REASON_INJECT 7u

#endif
