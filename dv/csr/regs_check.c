#include "atk_fh_regs.h"

/* Spot values from the register map, so the header and the document cannot drift apart. */
_Static_assert(ATK_FH_SCRATCH == 0x024u, "SCRATCH");
_Static_assert(ATK_FH_AGING_GUARD == 0x03Cu, "AGING_GUARD");
_Static_assert(ATK_FH_FREE_CELLS == 0x040u, "FREE_CELLS");
_Static_assert(ATK_FH_TICK_RESET == 0x00029AABu, "TICK reset");
_Static_assert(ATK_FH_STATUS_SNAPSHOT_PENDING == 0x4u, "STATUS SNAPSHOT_PENDING");
_Static_assert(ATK_FH_RING(3) + ATK_FH_RING_STATUS == 0x1D8u, "ring 3 STATUS");
_Static_assert(ATK_FH_PORT(7) + ATK_FH_PORT_BYTE_TIME == 0x274u, "port 7 BYTE_TIME");
_Static_assert(ATK_FH_FEED(31) + ATK_FH_FEED_SILENCE_TO == 0x17E0u, "feed 31 SILENCE_TO");
_Static_assert(ATK_FH_FEED(31) + ATK_FH_FEED_DRAIN_TO == 0x17E4u, "feed 31 DRAIN_TO");
_Static_assert(ATK_FH_FEED(0) + ATK_FH_FEED_CELLS == 0x1028u, "feed 0 CELLS");
_Static_assert(ATK_FH_FEED(31) + ATK_FH_FEED_CELLS_PEAK == 0x17ECu, "feed 31 CELLS_PEAK");
_Static_assert(ATK_FH_FEED_CELLS_MASK == 0x7FFu, "CELLS field");
_Static_assert(ATK_FH_FEED(31) + ATK_FH_FEED_STATUS == 0x17F0u, "feed 31 STATUS");
_Static_assert(ATK_FH_FEED_STATUS_ABANDONING == 0x1u, "feed STATUS ABANDONING");
_Static_assert(ATK_FH_GROUP(63) + ATK_FH_GROUP_IP == 0x23F8u, "group 63 IP");
_Static_assert(ATK_FH_TEMPLATE(63) + ATK_FH_TEMPLATE_FIELD(3) == 0x37F4u, "template 63 FIELD3");
_Static_assert(ATK_FH_DOMAIN(63) + ATK_FH_DOMAIN_SEED_HI == 0x47F4u, "domain 63 SEED_HI");
_Static_assert(ATK_FH_PAIR(63, 3) == 0x53FCu, "pair map 255");
_Static_assert(ATK_FH_CNT_RING(3, ATK_FH_CR_FILTERED) == 0x8170u, "ring 3 FILTERED");
_Static_assert(ATK_FH_CNT_PORT(7, ATK_FH_CP_JOINED) == 0x87D8u, "port 7 JOINED");
_Static_assert(ATK_FH_CNT_FEED(31, ATK_FH_CF_OUT_DISCARD) == 0x9FE0u, "feed 31 OUT_DISCARD");
_Static_assert(ATK_FH_CNT_BANK(7, ATK_FH_CB_STATS_HOLD) == 0xA1F8u, "bank 7 STATS_HOLD");
_Static_assert(ATK_FH_HIST_SELECT_VALUE(ATK_FH_HIST_SKEW(31), ATK_FH_HIST_WORD_SUM) == 0x5F43u,
               "histogram select");
_Static_assert(ATK_FH_FIELD(5, ATK_FH_GROUP_MAP_FEED_SHIFT, ATK_FH_GROUP_MAP_FEED_MASK) == 0x50000u,
               "group feed field");
