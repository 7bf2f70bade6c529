// Shared widths, field positions, record formats and encodings of atka-fh.
`ifndef ATK_DEFS_VH
`define ATK_DEFS_VH

// FIXED WIDTHS
// Internal buses carry identifiers at the width of the large build, so one
// field layout serves every build. Smaller builds leave the upper bits zero.
`define ATK_TS_W 64      // Q48.16 ns
`define ATK_TQ_W 40      // 0.25 ns units, modular
`define ATK_TQ_LSB 14      // tq = ts[53:14]
`define ATK_SEQ_W 64
`define ATK_SESSION_W 80
`define ATK_CNT16_W 16      // message count, index, offset, length
`define ATK_FEED_W 5
`define ATK_LINE_W 2
`define ATK_PORT_W 3
`define ATK_BANK_W 3
`define ATK_BUCKET_W 11
`define ATK_DOMAIN_W 6
`define ATK_SLOT_W 2
`define ATK_MASK_W 4
`define ATK_FP_W 48
`define ATK_CELL_W 10
`define ATK_CELLS_W 11      // a count of cells on the register map
`define ATK_LANE_W 3
`define ATK_DELAY_W 32      // signed, tq units
`define ATK_HIST_W 6       // join histogram index
`define ATK_REC_W 256
`define ATK_RING_W 2
`define ATK_TEMPLATE_W 6
`define ATK_GROUP_W 6
`define ATK_BYTE_TIME_W 24      // Q8.16 ns per byte
`define ATK_TICK_W 32      // Q16.16 ns per cycle

// LINES
`define ATK_LINE_A 2'd0
`define ATK_LINE_B 2'd1
`define ATK_LINE_R 2'd2

// SEQUENCED-UDP HEADER
`define ATK_SUDP_HDR_BYTES 20
`define ATK_MSG_LEN_BYTES 2

// INGRESS EVENT BUS (parser to sequencers and the port join path)
`define ATK_EV_PKT 2'd0    // packet header accepted and admitted
`define ATK_EV_MSG 2'd1    // one message complete
`define ATK_EV_END 2'd2    // packet end, complete or truncated
`define ATK_EV_REFUSED 2'd3    // packet refused by the feed's admission quota

`define ATK_EV_KIND 1:0
`define ATK_EV_FEED 6:2
`define ATK_EV_LINE 8:7
`define ATK_EV_HEARTBEAT 9     // PKT with count 0, no MSG or END follows
`define ATK_EV_TRUNC 10    // END: packet ended early
`define ATK_EV_CELL 20:11 // PKT: head cell
`define ATK_EV_TQ 60:21 // PKT, REFUSED: sof time, MSG: message time
`define ATK_EV_INDEX 76:61 // MSG: index in packet, END: valid messages
`define ATK_EV_COUNT 92:77 // PKT, REFUSED: message count
`define ATK_EV_SEQ 156:93 // PKT, REFUSED: first sequence number
`define ATK_EV_SESSION 236:157 // PKT, REFUSED: session
`define ATK_EV_W 237

// SEQUENCER VERDICTS (per feed and line, ATK_SEQ_LAT cycles after the MSG event)
`define ATK_SEQ_LAT 5
`define ATK_VD_DELIVER 2'd0
`define ATK_VD_DUP 2'd1
`define ATK_VD_HELD 2'd2
`define ATK_VD_DROP 2'd3

// SEQUENCER LIMITS
`define ATK_SEQ_WINDOW_MAX 64
`define ATK_SEQ_INDEX 80   // index entries a feed, both sessions and the insert stage
`define ATK_SEQ_HISTORY 16   // A/B skew history, packet starts a feed

// PACKET OUTCOME BUS (sequencer to buffer queue manager)
`define ATK_PO_CELL 9:0
`define ATK_PO_FIRST 25:10  // first delivered index
`define ATK_PO_COUNT 41:26  // delivered messages, zero frees the packet
`define ATK_PO_GAP 42     // a lost range precedes this packet
`define ATK_PO_RECOVERED 43
`define ATK_PO_HELD 44     // packet is held, not yet delivered
`define ATK_PO_LINE 46:45
`define ATK_PO_TRUNC 47     // packet ended before its count
`define ATK_PO_W 48

// JOIN OPERATION (port to crossbar to bank)
`define ATK_JOP_FP 47:0
`define ATK_JOP_DOMAIN 53:48
`define ATK_JOP_SLOT 55:54
`define ATK_JOP_TQ 95:56
`define ATK_JOP_FEED 100:96
`define ATK_JOP_BKT0 111:101
`define ATK_JOP_BKT1 122:112
`define ATK_JOP_BANK 125:123
`define ATK_JOP_RSVD 126  // reserved, zero
`define ATK_JOP_W 127

// STATISTICS SAMPLES
`define ATK_JS_DOMAIN 5:0    // join sample, bank to statistics
`define ATK_JS_SLOT 7:6
`define ATK_JS_DELAY 39:8   // delay >= 0
`define ATK_JS_W 40
`define ATK_SK_FEED 4:0    // A/B skew sample, sequencer to statistics
`define ATK_SK_SKEW 36:5   // signed, A leading positive
`define ATK_SK_W 37

// RECORDS (32 bytes, little endian, bit 0 is bit 0 of byte 0)
`define ATK_RK_MATCH 8'd1
`define ATK_RK_UNMATCHED 8'd2
`define ATK_RK_EVICTED 8'd3
`define ATK_RK_GAP 8'd4
`define ATK_RK_LOST 8'd5
`define ATK_RK_REFUSED 8'd6
`define ATK_RK_REORDER 8'd7

`define ATK_RING_MATCH 2'd0
`define ATK_RING_AGED 2'd1
`define ATK_RING_GAP 2'd2
`define ATK_RING_OVERFLOW 2'd3

`define ATK_REC_KIND 7:0
`define ATK_REC_FLAGS 15:8   // per kind
`define ATK_REC_FEED 23:16  // match and entry records: first feed
`define ATK_REC_FEED2 31:24  // match: late feed; sequencer records: line
`define ATK_REC_DOMAIN 39:32
`define ATK_REC_MASK 47:40
`define ATK_REC_PORT 55:48
// join records
`define ATK_REC_FP 111:64
`define ATK_REC_TQ_FIRST 167:128
`define ATK_REC_DELAY 223:192 // match: delay, entry: age at removal
`define ATK_REC_SHIFT 255:224 // match: first time moved back by
// sequencer and buffer records
`define ATK_REC_SEQ_FIRST 127:64
`define ATK_REC_SEQ_LAST 191:128 // inclusive; refusal and reorder drop: count in 143:128
`define ATK_REC_TQ_EVENT 231:192

// record flag bits, as record bit positions inside ATK_REC_FLAGS
`define ATK_RF_MATCH_SHIFT    8    // earlier copy took over as first
`define ATK_RF_MATCH_COMPLETE 9    // mask reached the domain's members
`define ATK_RF_AGED_INLINE    8    // unmatched: aged by a hit outside the window
`define ATK_RF_LOST_REASON    10:8 // lost: reason code
`define ATK_LR_TIMEOUT        3'd0
`define ATK_LR_WINDOW         3'd1
`define ATK_LR_QUOTA          3'd2
`define ATK_LR_SESSION        3'd3
`define ATK_LR_IMMEDIATE      3'd4 // reorder window and timeouts are zero
`define ATK_RF_REFUSE_QUOTA   8    // refusal: feed quota, else no free cells

// CONFIGURATION TABLE ENTRIES (CSR to units, flat vectors of entries)
// group table, 64 entries
`define ATK_GT_VALID 0
`define ATK_GT_PORT 3:1
`define ATK_GT_LINE 5:4
`define ATK_GT_FEED 10:6
`define ATK_GT_UDP 26:11
`define ATK_GT_IP 58:27
`define ATK_GT_W 59
// feed table, one entry a feed
`define ATK_FT_ENABLE 0
`define ATK_FT_LINE_EN 3:1    // A, B, recovery
`define ATK_FT_PORT_A 6:4
`define ATK_FT_PORT_B 9:7
`define ATK_FT_PORT_R 12:10
`define ATK_FT_LANE 15:13
`define ATK_FT_OUT_EN 16
`define ATK_FT_WINDOW 23:17  // reorder window in packets, 0 to 64
`define ATK_FT_ADM_QUOTA 34:24  // cells
`define ATK_FT_OUT_QUOTA 45:35  // cells
`define ATK_FT_START_SEQ 109:46 // first number of a new session
`define ATK_FT_REORDER_TO 141:110 // ns, 0 declares holes at once
`define ATK_FT_RECOVER_TO 173:142 // ns
`define ATK_FT_SILENCE_TO 205:174 // ns, previous session taken back after
`define ATK_FT_DRAIN_TO 237:206 // ns, old session kept open after a change
`define ATK_FT_W 238
// template table, 64 entries
`define ATK_TT_VALID 0
`define ATK_TT_FEED 5:1
`define ATK_TT_TYPE 13:6
`define ATK_TT_DOMAIN 19:14
`define ATK_TT_SLOT 21:20
`define ATK_TT_OFF0 29:22  // field offsets from the type byte
`define ATK_TT_LEN0 35:30  // field lengths, 0 unused, total <= 32
`define ATK_TT_OFF1 43:36
`define ATK_TT_LEN1 49:44
`define ATK_TT_OFF2 57:50
`define ATK_TT_LEN2 63:58
`define ATK_TT_OFF3 71:64
`define ATK_TT_LEN3 77:72
`define ATK_TT_W 78
// domain table, one entry a domain
`define ATK_DT_ENABLE 0
`define ATK_DT_MEMBERS 4:1
`define ATK_DT_SAMPLE_K 9:5    // one in 2^k, 31 disables sampling
`define ATK_DT_WINDOW 40:10  // tq units, inclusive
`define ATK_DT_THRESHOLD 72:41  // tq units
`define ATK_DT_SEED 136:73
`define ATK_DT_W 137
// pair map, one entry per (domain, slot), index domain * 4 + slot
`define ATK_PM_VALID 0
`define ATK_PM_HIST 6:1
`define ATK_PM_W 7
// port table, one entry a port
`define ATK_PT_ENABLE 0
`define ATK_PT_BYTE_TIME 24:1
`define ATK_PT_W 25

// COUNTER EVENTS (unit to CSR, one bit a pulse unless noted)
// per port, from the parser and the port join path
`define ATK_CP_FRAMES 0
`define ATK_CP_PACKETS 1
`define ATK_CP_MESSAGES 2
`define ATK_CP_HEARTBEATS 3
`define ATK_CP_IGNORED 4
`define ATK_CP_MALFORMED 5
`define ATK_CP_GROUP_MISS 6
`define ATK_CP_MISROUTED 7
`define ATK_CP_TRUNCATED 8
`define ATK_CP_REFUSED 9
`define ATK_CP_NO_TEMPLATE 10
`define ATK_CP_JOINED 11
`define ATK_CP_W 12
// per feed, from the sequencer
`define ATK_CF_DELIVERED 1:0   // messages, 0 to 3 a cycle
`define ATK_CF_DUPLICATE 3:2   // messages, 0 to 3 a cycle
`define ATK_CF_HELD 4     // packets
`define ATK_CF_GAPS 5
`define ATK_CF_LOST 6     // lost records
`define ATK_CF_STALE 7     // packets of the previous session
`define ATK_CF_SESSIONS 8
`define ATK_CF_REORDER 9     // reorder drops
`define ATK_CF_LATE_RECOV 10
`define ATK_CF_SKEW 11
`define ATK_CF_W 12
// per feed, from the output lanes
`define ATK_CO_PACKETS 0
`define ATK_CO_OUT_DROP 1
`define ATK_CO_DISCARD 2     // output disabled
`define ATK_CO_W 3
// per bank
`define ATK_CB_OPS 0
`define ATK_CB_MATCHES 1
`define ATK_CB_DUPLICATES 2
`define ATK_CB_INSERTS 3
`define ATK_CB_COMPLETIONS 4
`define ATK_CB_AGED 5
`define ATK_CB_EVICTED 6
`define ATK_CB_STATS_HOLD 7
`define ATK_CB_W 8
// per ring
`define ATK_CR_WRITTEN 0
`define ATK_CR_DROPPED 1
`define ATK_CR_FILTERED 2
`define ATK_CR_W 3
// global
`define ATK_CG_TIME_STEP 0
`define ATK_CG_W 1

`endif
