/* =============================================================================
 * hrm_regs.h : register map of the reliable transport engine
 * ============================================================================= */

#ifndef HRM_REGS_H
#define HRM_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Identification
 * ----------------------------------------------------------------------------- */

#define HRM_ID_VALUE              0x48524D01u

#define HRM_REG_ID                0x0000u
#define HRM_REG_BUILD             0x0004u
#define HRM_REG_CTRL              0x0008u
#define HRM_REG_STATUS            0x000Cu
#define HRM_REG_IRQ_STATUS        0x0010u
#define HRM_REG_IRQ_ENABLE        0x0014u

/* BUILD: log2 sizes (rounded up), datapath code and MTU */
#define HRM_BUILD_CONN_LOG2_SHIFT 0
#define HRM_BUILD_CONN_LOG2_MASK  0x0000000Fu
#define HRM_BUILD_POOL_LOG2_SHIFT 4
#define HRM_BUILD_POOL_LOG2_MASK  0x000000F0u
#define HRM_BUILD_DWIN_LOG2_SHIFT 8
#define HRM_BUILD_DWIN_LOG2_MASK  0x00000F00u
#define HRM_BUILD_RWIN_LOG2_SHIFT 12
#define HRM_BUILD_RWIN_LOG2_MASK  0x0000F000u
#define HRM_BUILD_DATA_W_SHIFT    16
#define HRM_BUILD_DATA_W_MASK     0x00030000u
#define HRM_BUILD_DATA_W_256      0u
#define HRM_BUILD_DATA_W_512      1u
#define HRM_BUILD_DATA_W_1024     2u
#define HRM_BUILD_MTU_SHIFT       18
#define HRM_BUILD_MTU_MASK        0xFFFC0000u

#define HRM_CTRL_ENABLE_SHIFT     0
#define HRM_CTRL_ENABLE           0x00000001u

/* STATUS: init busy, the init-done flag of each store, free descriptors */
#define HRM_STATUS_INIT_BUSY      0x00000001u
#define HRM_STATUS_TX_INIT_DONE   0x00000002u
#define HRM_STATUS_RX_INIT_DONE   0x00000004u
#define HRM_STATUS_TMR_INIT_DONE  0x00000008u
#define HRM_STATUS_RUE_INIT_DONE  0x00000010u
#define HRM_STATUS_FREE_SHIFT     16
#define HRM_STATUS_FREE_MASK      0x1FFF0000u

/* IRQ_STATUS: bit 0 follows the event queue, bits 1 and 2 clear on a write
 * of one with byte 0 strobed. IRQ_ENABLE has the same layout. */
#define HRM_IRQ_EVT               0x00000001u
#define HRM_IRQ_OVERFLOW          0x00000002u
#define HRM_IRQ_CMD               0x00000004u
#define HRM_IRQ_MASK              0x00000007u

/* -----------------------------------------------------------------------------
 * Configuration
 * ----------------------------------------------------------------------------- */

#define HRM_REG_TIMER             0x0018u
#define HRM_REG_ACK_THR           0x001Cu
#define HRM_REG_ACK_DELAY         0x0020u
#define HRM_REG_OOS_IVL           0x0024u
#define HRM_REG_NACK_IVL          0x0028u
#define HRM_REG_RNR_MIN           0x002Cu
#define HRM_REG_RTO_MIN           0x0030u
#define HRM_REG_RTO_MAX           0x0034u
#define HRM_REG_TLP               0x0038u
#define HRM_REG_REORDER           0x003Cu
#define HRM_REG_TXN_TIMEOUT       0x0040u
#define HRM_REG_TGT_TIMEOUT       0x0044u
#define HRM_REG_RETRY_LIMIT       0x0048u
#define HRM_REG_RESERVE           0x004Cu
#define HRM_REG_PULL_CAP          0x0050u

/* Every field starts at bit 0; time registers use all 32 bits, in ns */
#define HRM_TIMER_TICK_SHIFT_MASK 0x0000001Fu
#define HRM_ACK_THR_MASK          0x000000FFu
#define HRM_TIME_MASK             0xFFFFFFFFu
#define HRM_RETRY_LIMIT_MASK      0x000000FFu
#define HRM_RESERVE_MASK          0x00001FFFu
#define HRM_PULL_CAP_MASK         0x00001FFFu

#define HRM_REG_RUE_FABRIC        0x0080u
#define HRM_REG_RUE_HOST          0x0084u
#define HRM_REG_RUE_AI            0x0088u
#define HRM_REG_RUE_BETA          0x008Cu
#define HRM_REG_RUE_MD_MAX        0x0090u
#define HRM_REG_RUE_CWND_MIN      0x0094u
#define HRM_REG_RUE_CWND_MAX      0x0098u
#define HRM_REG_RUE_REPATH        0x009Cu

#define HRM_RUE_FABRIC_MASK       0xFFFFFFFFu
#define HRM_RUE_HOST_MASK         0xFFFFFFFFu
#define HRM_RUE_AI_MASK           0x0000FFFFu
#define HRM_RUE_BETA_MASK         0x0000FFFFu
#define HRM_RUE_MD_MAX_MASK       0x0000FFFFu
#define HRM_RUE_CWND_MASK         0x003FFFFFu
#define HRM_RUE_REPATH_MASK       0x000000FFu

/* -----------------------------------------------------------------------------
 * Connection commands
 * ----------------------------------------------------------------------------- */

#define HRM_REG_CMD_ARG0          0x0100u
#define HRM_REG_CMD_ARG1          0x0104u
#define HRM_REG_CMD_ARG2          0x0108u
#define HRM_REG_CMD_ARG3          0x010Cu
#define HRM_REG_CMD_ARG4          0x0110u
#define HRM_REG_CMD_ARG5          0x0114u
#define HRM_REG_CMD_ARG6          0x0118u
#define HRM_REG_CMD_ARG7          0x011Cu
#define HRM_REG_CMD_ARG8          0x0120u
#define HRM_REG_CMD_ARG9          0x0124u
#define HRM_REG_CMD_ARG10         0x0128u
#define HRM_REG_CMD_ARG11         0x012Cu
#define HRM_REG_CMD               0x0140u
#define HRM_REG_CMD_STATUS        0x0144u
#define HRM_REG_QUERY0            0x0150u
#define HRM_REG_QUERY1            0x0154u
#define HRM_REG_QUERY2            0x0158u
#define HRM_REG_QUERY3            0x015Cu
#define HRM_REG_QUERY4            0x0160u

#define HRM_ARG0_CONN_SHIFT       0
#define HRM_ARG0_CONN_MASK        0x00003FFFu
#define HRM_ARG0_GEN_SHIFT        16
#define HRM_ARG0_GEN_MASK         0x00FF0000u
#define HRM_ARG0_ORDERED_SHIFT    24
#define HRM_ARG0_ORDERED          0x01000000u
#define HRM_ARG0_UNSYNC_SHIFT     25
#define HRM_ARG0_UNSYNC           0x02000000u
#define HRM_ARG1_REMOTE_INDEX_SHIFT 0
#define HRM_ARG1_REMOTE_INDEX_MASK 0x00FFFFFFu
#define HRM_ARG1_REMOTE_GEN_SHIFT 24
#define HRM_ARG1_REMOTE_GEN_MASK  0xFF000000u
#define HRM_ARG2_FLOW_LABEL_SHIFT 0
#define HRM_ARG2_FLOW_LABEL_MASK  0x000FFFFFu
#define HRM_ARG2_WEIGHT_SHIFT     24
#define HRM_ARG2_WEIGHT_MASK      0x0F000000u
#define HRM_ARG3_DATA_WIN_SHIFT   0
#define HRM_ARG3_DATA_WIN_MASK    0x000007FFu
#define HRM_ARG3_REQ_WIN_SHIFT    16
#define HRM_ARG3_REQ_WIN_MASK     0x01FF0000u
/* ARG4..ARG11: tx RSN, tx request PSN, tx push-data PSN, rx RSN, rx request
 * PSN, rx push-data PSN, tx pull-data PSN, rx pull-data PSN */
#define HRM_ARG_SEQ_SHIFT         0
#define HRM_ARG_SEQ_MASK          0x00FFFFFFu

/* CMD: a write with byte 0 strobed starts the command, reads return 0 */
#define HRM_CMD_OP_SHIFT          0
#define HRM_CMD_OP_MASK           0x00000003u
#define HRM_CMD_SETUP             0u
#define HRM_CMD_TEARDOWN          1u
#define HRM_CMD_QUERY             2u

/* CMD_STATUS: busy, done, error and its reason, command last started */
#define HRM_CMD_STATUS_BUSY       0x00000001u
#define HRM_CMD_STATUS_DONE       0x00000002u
#define HRM_CMD_STATUS_ERROR      0x00000004u
#define HRM_CMD_STATUS_CODE_SHIFT 4
#define HRM_CMD_STATUS_CODE_MASK  0x000000F0u
#define HRM_CMD_STATUS_OP_SHIFT   8
#define HRM_CMD_STATUS_OP_MASK    0x00000300u

/* Refusal reasons, in CMD_STATUS and in EVT_CMD_ERR events */
#define HRM_CMD_ERR_NONE          0u
#define HRM_CMD_ERR_INIT          1u
#define HRM_CMD_ERR_BUSY          2u
#define HRM_CMD_ERR_STATE         3u
#define HRM_CMD_ERR_ARG           4u

/* QUERY0: states, idle flags, scheduler state and generations */
#define HRM_QUERY0_TX_STATE_SHIFT 0
#define HRM_QUERY0_TX_STATE_MASK  0x00000003u
#define HRM_QUERY0_RX_STATE_SHIFT 2
#define HRM_QUERY0_RX_STATE_MASK  0x0000000Cu
#define HRM_QUERY0_ORDERED_SHIFT  4
#define HRM_QUERY0_ORDERED        0x00000010u
#define HRM_QUERY0_RX_IDLE_SHIFT  5
#define HRM_QUERY0_RX_IDLE        0x00000020u
#define HRM_QUERY0_TX_IDLE_SHIFT  6
#define HRM_QUERY0_TX_IDLE        0x00000040u
#define HRM_QUERY0_SCHED_SHIFT    8
#define HRM_QUERY0_SCHED_MASK     0x00000700u
#define HRM_QUERY0_TX_GEN_SHIFT   16
#define HRM_QUERY0_TX_GEN_MASK    0x00FF0000u
#define HRM_QUERY0_RX_GEN_SHIFT   24
#define HRM_QUERY0_RX_GEN_MASK    0xFF000000u
/* QUERY1..QUERY4: receive side expected RSN, request base, push-data base,
 * pull-data base */
#define HRM_QUERY1_RX_RSN_MASK    0x00FFFFFFu
#define HRM_QUERY2_RX_REQ_BASE_MASK 0x00FFFFFFu
#define HRM_QUERY3_RX_DATA_BASE_MASK 0x00FFFFFFu
#define HRM_QUERY4_RX_PDATA_BASE_MASK 0x00FFFFFFu

#define HRM_SCHED_IDLE            0u
#define HRM_SCHED_RING            1u
#define HRM_SCHED_PACER           2u
#define HRM_SCHED_BLOCKED         3u
#define HRM_SCHED_PICK            4u

#define HRM_CONN_CLOSED           0u
#define HRM_CONN_OPEN             1u
#define HRM_CONN_UNSYNC           2u
#define HRM_CONN_ERROR            3u

/* -----------------------------------------------------------------------------
 * Error events
 * ----------------------------------------------------------------------------- */

#define HRM_REG_EVT_COUNT         0x0200u
#define HRM_REG_EVT_DATA          0x0204u

#define HRM_EVT_COUNT_SHIFT       0
#define HRM_EVT_COUNT_MASK        0x0000007Fu
#define HRM_EVT_COUNT_OVERFLOW    0x80000000u

/* EVT_DATA: one event per read, 0 when the queue is empty */
#define HRM_EVT_INFO_SHIFT        0
#define HRM_EVT_INFO_MASK         0x00003FFFu
#define HRM_EVT_CONN_SHIFT        14
#define HRM_EVT_CONN_MASK         0x0FFFC000u
#define HRM_EVT_KIND_SHIFT        28
#define HRM_EVT_KIND_MASK         0xF0000000u

#define HRM_EVT_NONE              0u
#define HRM_EVT_RETRY_LIMIT       1u
#define HRM_EVT_HOST_READ         2u
#define HRM_EVT_SEC_ERR           3u
#define HRM_EVT_STALE_GEN         4u
#define HRM_EVT_CMD_ERR           5u

/* Info of EVT_CMD_ERR: command written, refusal reason */
#define HRM_EVT_CMD_OP_SHIFT      0
#define HRM_EVT_CMD_OP_MASK       0x00000003u
#define HRM_EVT_CMD_CODE_SHIFT    2
#define HRM_EVT_CMD_CODE_MASK     0x0000003Cu

/* Info of EVT_HOST_READ: descriptor, descriptor kind (0 push, 2 pull
 * response) */
#define HRM_EVT_HOST_DESC_SHIFT   0
#define HRM_EVT_HOST_DESC_MASK    0x00000FFFu
#define HRM_EVT_HOST_KIND_SHIFT   12
#define HRM_EVT_HOST_KIND_MASK    0x00003000u

/* Info of EVT_STALE_GEN: generation the packet carried */
#define HRM_EVT_GEN_SHIFT         0
#define HRM_EVT_GEN_MASK          0x000000FFu

/* -----------------------------------------------------------------------------
 * Resource levels, back at their reset values once the block is idle
 * ----------------------------------------------------------------------------- */

#define HRM_REG_RES_TIMER         0x0300u
#define HRM_REG_RES_RNR           0x0304u
#define HRM_REG_RES_TGT           0x0308u
#define HRM_REG_RES_TGT_BUF       0x030Cu
#define HRM_REG_RES_PD_BUF        0x0310u

#define HRM_RES_TIMER_ARMED_MASK  0x0000FFFFu
#define HRM_RES_RNR_USED_MASK     0x0000FFFFu
#define HRM_RES_TGT_SLOTS_SHIFT   0
#define HRM_RES_TGT_SLOTS_MASK    0x000000FFu
#define HRM_RES_TGT_CIE_SHIFT     8
#define HRM_RES_TGT_CIE_MASK      0x0000FF00u
#define HRM_RES_TGT_CREDITS_SHIFT 16
#define HRM_RES_TGT_CREDITS_MASK  0x00FF0000u
/* TGT_BUF and PD_BUF: free beats and free packets of the class */
#define HRM_RES_BUF_BEATS_SHIFT   0
#define HRM_RES_BUF_BEATS_MASK    0x000007FFu
#define HRM_RES_BUF_PKTS_SHIFT    16
#define HRM_RES_BUF_PKTS_MASK     0x003F0000u

/* -----------------------------------------------------------------------------
 * Statistics: 64-bit counters, low word first; reading the low word
 * latches the high word
 * ----------------------------------------------------------------------------- */

#define HRM_REG_STAT_BASE         0x0400u
#define HRM_REG_STAT_LO(i)        (HRM_REG_STAT_BASE + 8u * (uint32_t)(i))
#define HRM_REG_STAT_HI(i)        (HRM_REG_STAT_BASE + 8u * (uint32_t)(i) + 4u)

enum hrm_stat {
  HRM_ST_TX_PKTS = 0,
  HRM_ST_RX_PKTS,
  HRM_ST_RETX,
  HRM_ST_RTO,
  HRM_ST_TLP,
  HRM_ST_NACK_TX,
  HRM_ST_NACK_RX,
  HRM_ST_DUP_DROP,
  HRM_ST_WIN_DROP,
  HRM_ST_STALE_DROP,
  HRM_ST_SEC_DROP,
  HRM_ST_ADMIT_REFUSE,
  HRM_ST_ACK_TX,
  HRM_ST_CPL_ERR,
  HRM_ST_RUE_EVT,
  HRM_ST_TMR_STALE,
  HRM_ST_NUM
};

#endif
