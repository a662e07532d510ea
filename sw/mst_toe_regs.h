#ifndef MST_TOE_REGS_H
#define MST_TOE_REGS_H

#include <stdint.h>

/* REGIONS */
#define MST_REG_GLOBAL   0x00000u
#define MST_REG_ARP      0x01000u
#define MST_REG_RX       0x02000u
#define MST_REG_SESSION  0x10000u
#define MST_REG_COMMAND  0x20000u
#define MST_REG_TEMPLATE 0x40000u
#define MST_REG_COUNTER  0x60000u
#define MST_REG_TRACE    0x70000u
#define MST_REG_DMA      0x80000u

/* GLOBAL */
#define MST_GLB_ID             0x000u
#define MST_GLB_VERSION        0x004u
#define MST_GLB_BUILD          0x008u
#define MST_GLB_CONTROL        0x00Cu
#define MST_GLB_LOCAL_MAC_LO   0x010u
#define MST_GLB_LOCAL_MAC_HI   0x014u
#define MST_GLB_LOCAL_IP       0x018u
#define MST_GLB_TICK_CYCLES    0x01Cu
#define MST_GLB_TS_PRESCALE    0x020u
#define MST_GLB_RTO_INIT       0x024u
#define MST_GLB_RTO_MIN        0x028u
#define MST_GLB_RTO_MAX        0x02Cu
#define MST_GLB_DELACK_TICKS   0x030u
#define MST_GLB_KEEPALIVE_IDLE 0x034u
#define MST_GLB_MSL_TICKS      0x038u
#define MST_GLB_SYN_RETRIES    0x03Cu
#define MST_GLB_STARVE_LIMIT   0x040u
#define MST_GLB_ORDER_RESERVE  0x044u
#define MST_GLB_IRQ_STATUS     0x048u
#define MST_GLB_IRQ_MASK       0x04Cu
#define MST_GLB_CYCLE_LO       0x050u
#define MST_GLB_CYCLE_HI       0x054u
#define MST_GLB_ISS_KEY0       0x058u
#define MST_GLB_ISS_KEY1       0x05Cu
#define MST_GLB_ISS_KEY2       0x060u
#define MST_GLB_ISS_KEY3       0x064u
#define MST_GLB_THR_TICK_CYCLES 0x068u /* bits 15:0, 64 or more */

#define MST_ID_VALUE           0x4D535430u
#define MST_BUILD_SPEC_EN      (1u << 0)
#define MST_BUILD_INSTR_EN     (1u << 1)
#define MST_CONTROL_TX_ENABLE  (1u << 0)
#define MST_CONTROL_RX_ENABLE  (1u << 1)
#define MST_IRQ_RX_RING        (1u << 0)
#define MST_IRQ_EVENT_RING     (1u << 1)
#define MST_IRQ_DMA_ERROR      (1u << 2)

/* ARP CACHE: 8 entries of 16 bytes */
#define MST_ARP_ENTRY(i)       (MST_REG_ARP + 16u * (uint32_t)(i))
#define MST_ARP_IP             0x0u
#define MST_ARP_MAC_LO         0x4u
#define MST_ARP_MAC_HI         0x8u
#define MST_ARP_VALID          0xCu

/* RECEIVE: reply limits and counters */
#define MST_RX_CACK_LIMIT      0x000u
#define MST_RX_CACK_INTERVAL   0x004u
#define MST_RX_RST_LIMIT       0x008u
#define MST_RX_RST_INTERVAL    0x00Cu
#define MST_RX_CACK_SENT       0x010u
#define MST_RX_CACK_DROPPED    0x014u
#define MST_RX_RST_SENT        0x018u
#define MST_RX_RST_DROPPED     0x01Cu
#define MST_RX_ENTRIES         0x020u /* bits 15:0, steps of RX_PROD since rst, kept by rst_bus */
#define MST_RX_FRAMES          0x100u
#define MST_RX_RUNT            0x104u
#define MST_RX_BAD             0x108u
#define MST_RX_DMAC            0x10Cu
#define MST_RX_ARP_REPLY       0x110u
#define MST_RX_ARP_REQUEST     0x114u
#define MST_RX_ARP_OTHER       0x118u
#define MST_RX_ETYPE           0x11Cu
#define MST_RX_IP_HDR          0x120u
#define MST_RX_IP_CSUM         0x124u
#define MST_RX_FRAG            0x128u
#define MST_RX_PROTO           0x12Cu
#define MST_RX_IP_DST          0x130u
#define MST_RX_TCP_HDR         0x134u
#define MST_RX_TCP_CSUM        0x138u
#define MST_RX_NO_SESSION      0x13Cu
#define MST_RX_VLAN            0x140u
#define MST_RX_CLOSED          0x144u
#define MST_RX_FIFO_FULL       0x148u
#define MST_RX_SUM_FULL        0x14Cu
#define MST_RX_ACCEPTED        0x150u

/* SESSIONS: 256 bytes each */
#define MST_SESSION(s)         (MST_REG_SESSION + 256u * (uint32_t)(s))
#define MST_SES_PEER_IP        0x00u
#define MST_SES_PORTS          0x04u /* peer port 31:16, local port 15:0 */
#define MST_SES_VLAN           0x08u /* bit 16 present, 15:0 TCI */
#define MST_SES_OPTIONS        0x0Cu /* 15:0 MSS, 19:16 window scale (15 none), 20 timestamps */
#define MST_SES_MODE           0x10u /* bit 0 speculative */
#define MST_SES_RX_QUOTA       0x14u
#define MST_SES_NEXT_HOP       0x18u
#define MST_SES_ENABLE         0x1Cu
#define MST_SES_THR_EN         0x20u /* bit 0, writable in every state like every THR_* register */
#define MST_SES_THR_BURST      0x24u /* bits 9:0, 1 to 1,023 tokens */
#define MST_SES_THR_PERIOD     0x28u /* bits 15:0, 1 to 65,535 throttle ticks per token */
#define MST_SES_THR_HOST       0x2Cu /* bit 0, host segments take tokens too */
#define MST_SES_STATE          0x40u
#define MST_SES_SND_UNA        0x44u
#define MST_SES_RCV_NXT        0x48u
#define MST_SES_SND_WND        0x4Cu
#define MST_SES_CWND           0x50u
#define MST_SES_SRTT           0x54u
#define MST_SES_RTO            0x58u
#define MST_SES_PEER_MAC_LO    0x5Cu
#define MST_SES_PEER_MAC_HI    0x60u
#define MST_SES_SEND_MSS       0x64u
#define MST_SES_HOST_SEGMENTS  0x68u /* host segments taken for sending since the open */
#define MST_SES_HOST_BYTES     0x6Cu /* their payload bytes */
#define MST_SES_HOST_DESCRIPTORS 0x70u /* transmit descriptors finished since the open */
#define MST_SES_THR_TOKENS     0x74u /* free count of the throttle, bits 9:0 */

/* TCP STATES */
#define MST_STATE_CLOSED       0u
#define MST_STATE_LISTEN       1u
#define MST_STATE_SYN_SENT     2u
#define MST_STATE_SYN_RCVD     3u
#define MST_STATE_ESTABLISHED  4u
#define MST_STATE_FIN_WAIT_1   5u
#define MST_STATE_FIN_WAIT_2   6u
#define MST_STATE_CLOSE_WAIT   7u
#define MST_STATE_CLOSING      8u
#define MST_STATE_LAST_ACK     9u
#define MST_STATE_TIME_WAIT    10u

/* SESSION COMMANDS */
#define MST_CMD                (MST_REG_COMMAND + 0x000u)
#define MST_CMD_ARG            (MST_REG_COMMAND + 0x004u)
#define MST_CMD_OPEN           1u
#define MST_CMD_LISTEN         2u
#define MST_CMD_CLOSE          3u
#define MST_CMD_ABORT          4u
#define MST_CMD_CREDIT         5u
#define MST_CMD_WORD(code, session, use_iss) \
  ((uint32_t)(code) | ((uint32_t)(session) << 8) | ((use_iss) ? (1u << 16) : 0u))

/* TEMPLATE WINDOW */
#define MST_TPL_SELECT         0x000u
#define MST_TPL_CMD            0x004u
#define MST_TPL_STATUS         0x008u
#define MST_TPL_LEN            0x00Cu
#define MST_TPL_BODYLEN        0x010u
#define MST_TPL_TRAILER        0x014u
#define MST_TPL_BALANCE        0x018u
#define MST_TPL_SUMS           0x01Cu
#define MST_TPL_FIELD(f)       (0x020u + 16u * (uint32_t)(f))
#define MST_TPL_LIMIT_LO(f)    (0x024u + 16u * (uint32_t)(f))
#define MST_TPL_LIMIT_HI(f)    (0x028u + 16u * (uint32_t)(f))
#define MST_TPL_PAYLOAD        0x100u
#define MST_TPL_CMD_COMMIT     1u
#define MST_TPL_CMD_INVALIDATE 2u
#define MST_TPL_ENABLE         (1u << 31)
#define MST_TPL_KIND_BIN_BE    0u
#define MST_TPL_KIND_BIN_LE    1u
#define MST_TPL_KIND_ASCII     2u
#define MST_TPL_FIELD_WORD(offset, width, kind, scale) \
  (MST_TPL_ENABLE | ((uint32_t)(scale) << 20) | ((uint32_t)(kind) << 16) | \
   ((uint32_t)(width) << 8) | (uint32_t)(offset))

/* COUNTERS: 0x40 bytes per session, 8 bytes per counter */
#define MST_COUNTER(s, i)      (MST_REG_COUNTER + 0x40u * (uint32_t)(s) + 8u * (uint32_t)(i))
#define MST_CNT_ARMS           0u
#define MST_CNT_COMMITS        1u
#define MST_CNT_ABORTS         2u
#define MST_CNT_LATE_MISSES    3u
#define MST_CNT_RETRANSMITS    4u
#define MST_CNT_THROTTLED      5u /* ARMs refused with MST_ST_REJ_THROTTLED */
#define MST_CNT_CTRL           (MST_REG_COUNTER + 0x1000u)
#define MST_CNT_CYCLE_LO       (MST_REG_COUNTER + 0x1008u)
#define MST_CNT_CYCLE_HI       (MST_REG_COUNTER + 0x100Cu)
#define MST_CNT_RECORD_DROPS   (MST_REG_COUNTER + 0x1010u)
#define MST_CNT_CONTEXT_LOSSES (MST_REG_COUNTER + 0x1014u)

/* TRACE BUFFER */
#define MST_TRC_CTRL           0x00u
#define MST_TRC_STATUS         0x04u
#define MST_TRC_PRE            0x08u
#define MST_TRC_WRITE_INDEX    0x0Cu
#define MST_TRC_FILL           0x10u
#define MST_TRC_TRIG_INDEX     0x14u
#define MST_TRC_DROPS          0x18u
#define MST_TRC_ENABLE         0x20u
#define MST_TRC_MASK           0x24u
#define MST_TRC_SESSION        0x28u
#define MST_TRC_FIRST_LIMIT    0x2Cu
#define MST_TRC_LAST_LIMIT     0x30u
#define MST_TRC_SEQ            0x34u
#define MST_TRC_WINDOW         0x38u
#define MST_TRC_READ_INDEX     0x40u
#define MST_TRC_DATA(i)        (0x44u + 4u * (uint32_t)(i))

#define MST_TRC_EVT_ARM        0u
#define MST_TRC_EVT_COMMIT     1u
#define MST_TRC_EVT_ABORT      2u
#define MST_TRC_EVT_LATE_MISS  3u
#define MST_TRC_EVT_SENT       4u
#define MST_TRC_EVT_REJECT     5u
#define MST_TRC_EVT_FIRST_WORD 6u
#define MST_TRC_EVT_LAST_WORD  7u
#define MST_TRC_EVT_RETX       8u

/* DMA */
#define MST_DMA_CONTROL        0x000u
#define MST_DMA_STATUS         0x004u
#define MST_DMA_EVT_DROPS      0x008u
#define MST_DMA_H2C_BASE_LO    0x010u
#define MST_DMA_H2C_BASE_HI    0x014u
#define MST_DMA_H2C_SIZE       0x018u
#define MST_DMA_H2C_PROD       0x01Cu
#define MST_DMA_H2C_CONS       0x020u
#define MST_DMA_RX_BASE_LO     0x030u
#define MST_DMA_RX_BASE_HI     0x034u
#define MST_DMA_RX_SIZE        0x038u
#define MST_DMA_RX_PROD        0x03Cu
#define MST_DMA_RX_CONS        0x040u
#define MST_DMA_EVT_BASE_LO    0x050u
#define MST_DMA_EVT_BASE_HI    0x054u
#define MST_DMA_EVT_SIZE       0x058u
#define MST_DMA_EVT_PROD       0x05Cu
#define MST_DMA_EVT_CONS       0x060u

#define MST_DMA_RX_ENTRY_BYTES 2048u
#define MST_DMA_EVT_ENTRY_BYTES 32u
#define MST_DMA_H2C_DESC_BYTES 16u
/* base bits 31:0 that must be 0, else the write gets SLVERR */
#define MST_DMA_H2C_BASE_ALIGN_MASK 0x0000000Fu
#define MST_DMA_RX_BASE_ALIGN_MASK  0x000007FFu
#define MST_DMA_EVT_BASE_ALIGN_MASK 0x0000001Fu
#define MST_RX_FLAG_WRITE_ERROR (1u << 0) /* a payload write of the entry got an error response */

struct mst_h2c_descriptor {
  uint64_t address; /* 16-byte aligned */
  uint16_t length;
  uint8_t session;
  uint8_t flags;
  uint32_t reserved;
};

struct mst_rx_header {
  uint16_t length;
  uint8_t session;
  uint8_t flags; /* MST_RX_FLAG_* */
  uint32_t sequence;
  uint64_t reserved1;
};

struct mst_event_record {
  uint8_t type; /* 1 state change, 2 transmit completion, 3 order record */
  uint8_t session;
  uint8_t status;
  uint8_t template_index;
  uint16_t order_id;
  uint16_t reserved;
  uint64_t arm_time;
  uint64_t first_word_time;
  uint64_t last_word_time;
};

/* ORDER STATUS CODES on the strategy port */
#define MST_ST_SENT            0u
#define MST_ST_ABORTED         1u
#define MST_ST_LATE_MISS       2u
#define MST_ST_RANGE           3u
#define MST_ST_SESSION_RESET   4u
#define MST_ST_REJ_TAG         8u
#define MST_ST_REJ_SESSION     9u
#define MST_ST_REJ_TEMPLATE    10u
#define MST_ST_REJ_BLOCKS      11u
#define MST_ST_REJ_WAITING     12u
#define MST_ST_PROTOCOL        13u
#define MST_ST_REJ_THROTTLED   14u

#endif
