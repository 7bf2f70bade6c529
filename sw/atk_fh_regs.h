#ifndef ATK_FH_REGS_H
#define ATK_FH_REGS_H

#include <stdint.h>

#define ATK_FH_FIELD(value, shift, mask) (((uint32_t)(value) & (mask)) << (shift))
#define ATK_FH_GET(reg, shift, mask)     (((uint32_t)(reg) >> (shift)) & (mask))

/* GLOBAL REGISTERS */
#define ATK_FH_ID                 0x0000u
#define ATK_FH_VERSION            0x0004u
#define ATK_FH_BUILD0             0x0008u
#define ATK_FH_BUILD1             0x000Cu
#define ATK_FH_CONTROL            0x0010u
#define ATK_FH_STATUS             0x0014u
#define ATK_FH_IRQ_ENABLE         0x0018u
#define ATK_FH_IRQ_CAUSE          0x001Cu
#define ATK_FH_SNAPSHOT           0x0020u
#define ATK_FH_SCRATCH            0x0024u
#define ATK_FH_TICK               0x0030u
#define ATK_FH_RESYNC_STEP        0x0034u
#define ATK_FH_SWEEP_INTERVAL     0x0038u
#define ATK_FH_AGING_GUARD        0x003Cu
#define ATK_FH_FREE_CELLS         0x0040u

#define ATK_FH_ID_VALUE           0x41544B46u
#define ATK_FH_VERSION_VALUE      0x00010000u

#define ATK_FH_BUILD0_PORTS_SHIFT     0
#define ATK_FH_BUILD0_FEEDS_SHIFT     8
#define ATK_FH_BUILD0_BANKS_SHIFT     16
#define ATK_FH_BUILD0_DOMAINS_SHIFT   24
#define ATK_FH_BUILD0_MASK            0xFFu
#define ATK_FH_BUILD1_TEMPLATES_SHIFT 0
#define ATK_FH_BUILD1_TEMPLATES_MASK  0xFFu
#define ATK_FH_BUILD1_GROUPS_SHIFT    8
#define ATK_FH_BUILD1_GROUPS_MASK     0xFFu
#define ATK_FH_BUILD1_CELLS_SHIFT     16
#define ATK_FH_BUILD1_CELLS_MASK      0xFFFFu

#define ATK_FH_CONTROL_ENABLE     (1u << 0)

#define ATK_FH_STATUS_INIT_DONE        (1u << 0)
#define ATK_FH_STATUS_HIST_BUSY        (1u << 1)
#define ATK_FH_STATUS_SNAPSHOT_PENDING (1u << 2)

#define ATK_FH_IRQ_RING_ERROR(r)  (1u << (r))
#define ATK_FH_IRQ_INIT_DONE      (1u << 4)
#define ATK_FH_IRQ_ALL            0x1Fu

#define ATK_FH_SNAPSHOT_TAKE      (1u << 0)
#define ATK_FH_SNAPSHOT_CLEAR     (1u << 1)

#define ATK_FH_TICK_RESET           0x00029AABu
#define ATK_FH_RESYNC_STEP_RESET    0x000F4240u
#define ATK_FH_SWEEP_INTERVAL_RESET 0x0010u
#define ATK_FH_SWEEP_INTERVAL_MASK  0xFFFFu
#define ATK_FH_AGING_GUARD_RESET    0x00001800u
#define ATK_FH_FREE_CELLS_MASK      0xFFFFu

/* RINGS */
#define ATK_FH_NUM_RINGS          4
#define ATK_FH_RING_MATCH         0
#define ATK_FH_RING_AGED          1
#define ATK_FH_RING_GAP           2
#define ATK_FH_RING_OVERFLOW      3

#define ATK_FH_RING_BASE          0x0100u
#define ATK_FH_RING_STRIDE        0x40u
#define ATK_FH_RING(r)            (ATK_FH_RING_BASE + (uint32_t)(r) * ATK_FH_RING_STRIDE)
#define ATK_FH_RING_BASE_LO       0x00u
#define ATK_FH_RING_BASE_HI       0x04u
#define ATK_FH_RING_SIZE_LOG2     0x08u
#define ATK_FH_RING_CTRL          0x0Cu
#define ATK_FH_RING_CONS          0x10u
#define ATK_FH_RING_PROD          0x14u
#define ATK_FH_RING_STATUS        0x18u

#define ATK_FH_RING_BASE_LO_MASK  0xFFFFFFE0u
#define ATK_FH_RING_SIZE_LOG2_MASK  0x1Fu
#define ATK_FH_RING_SIZE_LOG2_MIN   4u
#define ATK_FH_RING_SIZE_LOG2_MAX   20u
#define ATK_FH_RING_SIZE_LOG2_RESET 10u
#define ATK_FH_RING_CTRL_ENABLE   (1u << 0)
#define ATK_FH_RING_CTRL_RESTART  (1u << 1)
#define ATK_FH_RING_STATUS_ERROR  (1u << 0)
#define ATK_FH_RECORD_BYTES       32u

/* PORT TABLE */
#define ATK_FH_PORT_BASE          0x0200u
#define ATK_FH_PORT_STRIDE        0x10u
#define ATK_FH_PORT(p)            (ATK_FH_PORT_BASE + (uint32_t)(p) * ATK_FH_PORT_STRIDE)
#define ATK_FH_PORT_CTRL          0x0u
#define ATK_FH_PORT_BYTE_TIME     0x4u

#define ATK_FH_PORT_CTRL_ENABLE   (1u << 0)
#define ATK_FH_PORT_BYTE_TIME_MASK 0xFFFFFFu

/* HISTOGRAM READ WINDOW */
#define ATK_FH_HIST_SELECT        0x0400u
#define ATK_FH_HIST_DATA_LO       0x0408u
#define ATK_FH_HIST_DATA_HI       0x040Cu

#define ATK_FH_HIST_SELECT_WORD_SHIFT 0
#define ATK_FH_HIST_SELECT_WORD_MASK  0x7Fu
#define ATK_FH_HIST_SELECT_HIST_SHIFT 8
#define ATK_FH_HIST_SELECT_HIST_MASK  0x7Fu
#define ATK_FH_HIST_SELECT_VALUE(hist, word) \
  (ATK_FH_FIELD(hist, ATK_FH_HIST_SELECT_HIST_SHIFT, ATK_FH_HIST_SELECT_HIST_MASK) | \
   ATK_FH_FIELD(word, ATK_FH_HIST_SELECT_WORD_SHIFT, ATK_FH_HIST_SELECT_WORD_MASK))
#define ATK_FH_HIST_JOIN(n)       (n)
#define ATK_FH_HIST_SKEW(feed)    (64u + (uint32_t)(feed))
#define ATK_FH_HIST_WORD_BIN(n)   (n)
#define ATK_FH_HIST_WORD_COUNT    64u
#define ATK_FH_HIST_WORD_MIN      65u
#define ATK_FH_HIST_WORD_MAX      66u
#define ATK_FH_HIST_WORD_SUM      67u

/* FEED TABLE */
#define ATK_FH_FEED_BASE          0x1000u
#define ATK_FH_FEED_STRIDE        0x40u
#define ATK_FH_FEED(f)            (ATK_FH_FEED_BASE + (uint32_t)(f) * ATK_FH_FEED_STRIDE)
#define ATK_FH_FEED_CTRL          0x00u
#define ATK_FH_FEED_LINES         0x04u
#define ATK_FH_FEED_WINDOW        0x08u
#define ATK_FH_FEED_QUOTA         0x0Cu
#define ATK_FH_FEED_START_SEQ_LO  0x10u
#define ATK_FH_FEED_START_SEQ_HI  0x14u
#define ATK_FH_FEED_REORDER_TO    0x18u
#define ATK_FH_FEED_RECOVER_TO    0x1Cu
#define ATK_FH_FEED_SILENCE_TO    0x20u
#define ATK_FH_FEED_DRAIN_TO      0x24u
#define ATK_FH_FEED_CELLS         0x28u
#define ATK_FH_FEED_CELLS_PEAK    0x2Cu
#define ATK_FH_FEED_STATUS        0x30u

#define ATK_FH_FEED_CTRL_ENABLE   (1u << 0)
#define ATK_FH_FEED_CTRL_OUT_EN   (1u << 1)
#define ATK_FH_FEED_STATUS_ABANDONING (1u << 0)
#define ATK_FH_FEED_LINE_EN_SHIFT 0
#define ATK_FH_FEED_LINE_EN_MASK  0x7u
#define ATK_FH_FEED_LINE_EN_A     (1u << 0)
#define ATK_FH_FEED_LINE_EN_B     (1u << 1)
#define ATK_FH_FEED_LINE_EN_R     (1u << 2)
#define ATK_FH_FEED_PORT_A_SHIFT  4
#define ATK_FH_FEED_PORT_B_SHIFT  8
#define ATK_FH_FEED_PORT_R_SHIFT  12
#define ATK_FH_FEED_LANE_SHIFT    16
#define ATK_FH_FEED_PORT_MASK     0x7u
#define ATK_FH_FEED_WINDOW_MASK   0x7Fu
#define ATK_FH_FEED_WINDOW_MAX    64u
#define ATK_FH_FEED_ADM_QUOTA_SHIFT 0
#define ATK_FH_FEED_OUT_QUOTA_SHIFT 16
#define ATK_FH_FEED_QUOTA_MASK    0x7FFu
#define ATK_FH_FEED_CELLS_MASK    0x7FFu

/* GROUP TABLE */
#define ATK_FH_NUM_GROUPS         64
#define ATK_FH_GROUP_BASE         0x2000u
#define ATK_FH_GROUP_STRIDE       0x10u
#define ATK_FH_GROUP(g)           (ATK_FH_GROUP_BASE + (uint32_t)(g) * ATK_FH_GROUP_STRIDE)
#define ATK_FH_GROUP_MAP          0x0u
#define ATK_FH_GROUP_UDP          0x4u
#define ATK_FH_GROUP_IP           0x8u

#define ATK_FH_GROUP_MAP_VALID    (1u << 0)
#define ATK_FH_GROUP_MAP_PORT_SHIFT 4
#define ATK_FH_GROUP_MAP_PORT_MASK  0x7u
#define ATK_FH_GROUP_MAP_LINE_SHIFT 8
#define ATK_FH_GROUP_MAP_LINE_MASK  0x3u
#define ATK_FH_GROUP_MAP_FEED_SHIFT 16
#define ATK_FH_GROUP_MAP_FEED_MASK  0x1Fu
#define ATK_FH_GROUP_UDP_MASK     0xFFFFu
#define ATK_FH_LINE_A             0u
#define ATK_FH_LINE_B             1u
#define ATK_FH_LINE_R             2u

/* TEMPLATE TABLE */
#define ATK_FH_TEMPLATE_BASE      0x3000u
#define ATK_FH_TEMPLATE_STRIDE    0x20u
#define ATK_FH_TEMPLATE(t)        (ATK_FH_TEMPLATE_BASE + (uint32_t)(t) * ATK_FH_TEMPLATE_STRIDE)
#define ATK_FH_TEMPLATE_MATCH     0x00u
#define ATK_FH_TEMPLATE_JOIN      0x04u
#define ATK_FH_TEMPLATE_FIELD(n)  (0x08u + 4u * (uint32_t)(n))

#define ATK_FH_TEMPLATE_MATCH_VALID      (1u << 0)
#define ATK_FH_TEMPLATE_MATCH_FEED_SHIFT 8
#define ATK_FH_TEMPLATE_MATCH_FEED_MASK  0x1Fu
#define ATK_FH_TEMPLATE_MATCH_TYPE_SHIFT 16
#define ATK_FH_TEMPLATE_MATCH_TYPE_MASK  0xFFu
#define ATK_FH_TEMPLATE_JOIN_DOMAIN_SHIFT 0
#define ATK_FH_TEMPLATE_JOIN_DOMAIN_MASK  0x3Fu
#define ATK_FH_TEMPLATE_JOIN_SLOT_SHIFT   8
#define ATK_FH_TEMPLATE_JOIN_SLOT_MASK    0x3u
#define ATK_FH_TEMPLATE_FIELD_OFF_SHIFT   0
#define ATK_FH_TEMPLATE_FIELD_OFF_MASK    0xFFu
#define ATK_FH_TEMPLATE_FIELD_LEN_SHIFT   16
#define ATK_FH_TEMPLATE_FIELD_LEN_MASK    0x3Fu
#define ATK_FH_TEMPLATE_KEY_BYTES         32u

/* DOMAIN TABLE */
#define ATK_FH_DOMAIN_BASE        0x4000u
#define ATK_FH_DOMAIN_STRIDE      0x20u
#define ATK_FH_DOMAIN(d)          (ATK_FH_DOMAIN_BASE + (uint32_t)(d) * ATK_FH_DOMAIN_STRIDE)
#define ATK_FH_DOMAIN_CTRL        0x00u
#define ATK_FH_DOMAIN_CONFIG      0x04u
#define ATK_FH_DOMAIN_WINDOW      0x08u
#define ATK_FH_DOMAIN_THRESHOLD   0x0Cu
#define ATK_FH_DOMAIN_SEED_LO     0x10u
#define ATK_FH_DOMAIN_SEED_HI     0x14u

#define ATK_FH_DOMAIN_CTRL_ENABLE          (1u << 0)
#define ATK_FH_DOMAIN_CONFIG_MEMBERS_SHIFT 0
#define ATK_FH_DOMAIN_CONFIG_MEMBERS_MASK  0xFu
#define ATK_FH_DOMAIN_CONFIG_SAMPLE_K_SHIFT 8
#define ATK_FH_DOMAIN_CONFIG_SAMPLE_K_MASK  0x1Fu
#define ATK_FH_DOMAIN_SAMPLE_OFF           31u
#define ATK_FH_DOMAIN_WINDOW_MASK          0x7FFFFFFFu

/* PAIR MAP */
#define ATK_FH_PAIR_BASE          0x5000u
#define ATK_FH_PAIR(d, slot)      (ATK_FH_PAIR_BASE + ((uint32_t)(d) * 4u + (uint32_t)(slot)) * 4u)
#define ATK_FH_PAIR_VALID         (1u << 0)
#define ATK_FH_PAIR_HIST_SHIFT    8
#define ATK_FH_PAIR_HIST_MASK     0x3Fu

/* COUNTER SHADOWS */
#define ATK_FH_CNT_LO             0x0u
#define ATK_FH_CNT_HI             0x4u
#define ATK_FH_CNT_HI_MASK        0xFFFFu
#define ATK_FH_CNT_MAX            0xFFFFFFFFFFFFull

#define ATK_FH_CNT_GLOB(c)        (0x8000u + (uint32_t)(c) * 8u)
#define ATK_FH_CNT_RING(r, c)     (0x8100u + (uint32_t)(r) * 0x20u + (uint32_t)(c) * 8u)
#define ATK_FH_CNT_PORT(p, c)     (0x8400u + (uint32_t)(p) * 0x80u + (uint32_t)(c) * 8u)
#define ATK_FH_CNT_FEED(f, c)     (0x9000u + (uint32_t)(f) * 0x80u + (uint32_t)(c) * 8u)
#define ATK_FH_CNT_BANK(b, c)     (0xA000u + (uint32_t)(b) * 0x40u + (uint32_t)(c) * 8u)

#define ATK_FH_CG_TIME_STEPS      0
#define ATK_FH_CG_COUNT           1

#define ATK_FH_CR_WRITTEN         0
#define ATK_FH_CR_DROPPED         1
#define ATK_FH_CR_FILTERED        2
#define ATK_FH_CR_COUNT           3

#define ATK_FH_CP_FRAMES          0
#define ATK_FH_CP_PACKETS         1
#define ATK_FH_CP_MESSAGES        2
#define ATK_FH_CP_HEARTBEATS      3
#define ATK_FH_CP_IGNORED         4
#define ATK_FH_CP_MALFORMED       5
#define ATK_FH_CP_GROUP_MISS      6
#define ATK_FH_CP_MISROUTED       7
#define ATK_FH_CP_TRUNCATED       8
#define ATK_FH_CP_REFUSED         9
#define ATK_FH_CP_NO_TEMPLATE     10
#define ATK_FH_CP_JOINED          11
#define ATK_FH_CP_COUNT           12

#define ATK_FH_CF_DELIVERED       0
#define ATK_FH_CF_DUPLICATE       1
#define ATK_FH_CF_HELD            2
#define ATK_FH_CF_GAPS            3
#define ATK_FH_CF_LOST            4
#define ATK_FH_CF_STALE           5
#define ATK_FH_CF_SESSIONS        6
#define ATK_FH_CF_REORDER         7
#define ATK_FH_CF_LATE_RECOV      8
#define ATK_FH_CF_SKEW            9
#define ATK_FH_CF_OUT_PACKETS     10
#define ATK_FH_CF_OUT_DROP        11
#define ATK_FH_CF_OUT_DISCARD     12
#define ATK_FH_CF_COUNT           13

#define ATK_FH_CB_OPS             0
#define ATK_FH_CB_MATCHES         1
#define ATK_FH_CB_DUPLICATES      2
#define ATK_FH_CB_INSERTS         3
#define ATK_FH_CB_COMPLETIONS     4
#define ATK_FH_CB_AGED            5
#define ATK_FH_CB_EVICTED         6
#define ATK_FH_CB_STATS_HOLD      7
#define ATK_FH_CB_COUNT           8

/* AXI4-LITE RESPONSES */
#define ATK_FH_RESP_OKAY          0u
#define ATK_FH_RESP_SLVERR        2u
#define ATK_FH_RESP_DECERR        3u

#endif
