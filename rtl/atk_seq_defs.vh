// Widths, buses and fields inside one sequencer.
`ifndef ATK_SEQ_DEFS_VH
`define ATK_SEQ_DEFS_VH

`include "atk_defs.vh"

// SIZES
`define ATK_SEQ_LINES 3
`define ATK_SEQ_KEY_W 33         // number minus the context's base, modular
`define ATK_SEQ_ENTRIES 80       // index entries, both contexts
`define ATK_SEQ_ENTRY_W 7
`define ATK_SEQ_INTERVALS 80     // coverage list, shared by the contexts
`define ATK_SEQ_INTERVAL_W 7
`define ATK_SEQ_SLOTS_W 7        // window slots taken, 0 to 64
`define ATK_SEQ_COUNT_W 7        // index entries in use, 0 to 80
`define ATK_SEQ_QUEUE 8          // ENDs waiting for the engine
`define ATK_SEQ_QUEUE_W 4
`define ATK_SEQ_FREE_RESERVE 8   // free entries below which a drain ends early
`define ATK_SEQ_FAR 16           // a start this many bits below E is far

// START CLASSES
`define ATK_SQC_SEQUENCED 2'd0
`define ATK_SQC_STALE 2'd1
`define ATK_SQC_FAULT 2'd2       // 2^31 or more above E
`define ATK_SQC_FOREIGN 2'd3     // admitted before a disable, outcome only

// START BUS, session stage to the engine, one a cycle for the block
`define ATK_SQS_KIND 1:0         // ATK_EV_PKT or ATK_EV_REFUSED
`define ATK_SQS_HEARTBEAT 2
`define ATK_SQS_LINE 4:3
`define ATK_SQS_CTX 5
`define ATK_SQS_CLASS 7:6
`define ATK_SQS_FAR 8            // first number far below E, every message DUP
`define ATK_SQS_CHANGE 9         // this event opened the context
`define ATK_SQS_KEY 42:10        // first key
`define ATK_SQS_LAST 75:43       // announced last key, f + n - 1
`define ATK_SQS_COUNT 91:76
`define ATK_SQS_CELL 101:92
`define ATK_SQS_PACKET_TQ 141:102  // tq of the PKT event
`define ATK_SQS_START_TQ 181:142   // now_tq of the cycle after the port cycle
`define ATK_SQS_FIRST 245:182    // full first number, for records and skew
`define ATK_SQS_W 246

// CLOSE BUS, message path to the event queue, one a line
`define ATK_SQE_CTX 0
`define ATK_SQE_TRUNC 1
`define ATK_SQE_CUT 2            // closed at the drain end
`define ATK_SQE_LATE 3           // END of a packet cut before it
`define ATK_SQE_RECEIVED 4       // a message of the packet was received
`define ATK_SQE_COUNT 20:5       // valid messages
`define ATK_SQE_LAST 53:21       // last valid key
`define ATK_SQE_TQ 93:54         // event time, reveal of a truncation
`define ATK_SQE_FIRST 126:94     // first key of the packet
`define ATK_SQE_W 127

// LINE PACKET, the engine's view of each line's open packet
`define ATK_SQP_ENTRY_VALID 0    // the packet holds an entry
`define ATK_SQP_ENTRY 7:1
`define ATK_SQP_CELL 17:8
`define ATK_SQP_LAST 50:18       // announced last key
`define ATK_SQP_PACKET_TQ 90:51
`define ATK_SQP_HELD 91
`define ATK_SQP_W 92

// QUEUE ENTRY, a close with the packet it closes
`define ATK_SQQ_LINE 1:0
`define ATK_SQQ_PACKET 93:2
`define ATK_SQQ_CLOSE 220:94     // close bus fields
`define ATK_SQQ_W 221

// ISSUED EVENTS, one of the start, queue entry and step buses
`define ATK_SQK_START 2'd0
`define ATK_SQK_END 2'd1
`define ATK_SQK_STEP 2'd2
`define ATK_SQX_W 246

// STEP BUS, holes and session to the engine
`define ATK_SQT_CTX 0
`define ATK_SQT_REASON 3:1       // ATK_LR_*
`define ATK_SQT_TO 36:4          // last key to declare
`define ATK_SQT_W 37

// DECISION BUS, engine to the message path, session, skew and counters
`define ATK_SQD_LINE 1:0
`define ATK_SQD_CTX 2
`define ATK_SQD_KIND 4:3
`define ATK_SQD_HEARTBEAT 5
`define ATK_SQD_DROP 6           // every message DROP
`define ATK_SQD_HELD 7           // early, first copies HELD
`define ATK_SQD_ENTRY_VALID 8
`define ATK_SQD_ENTRY 15:9
`define ATK_SQD_REORDER 16       // reorder drop
`define ATK_SQD_DUPLICATE 17     // duplicate packet, no entry
`define ATK_SQD_LATE_RECOVERY 18
`define ATK_SQD_COPY 19
`define ATK_SQD_SETTLED 20       // first number settled at the start
`define ATK_SQD_LOSS 21          // the start or refusal posts a loss
`define ATK_SQD_REVEAL_VALID 22  // an older early entry above reveals it
`define ATK_SQD_REVEAL_ENTRY 29:23
`define ATK_SQD_W 30

// LOSS BUS, engine to the R stage
`define ATK_SQL_CTX 0
`define ATK_SQL_REASON 3:1
`define ATK_SQL_TO 36:4          // upper end, inclusive; the range starts at R + 1
`define ATK_SQL_DECLARER 37      // a window-full start, one of the revealing items
`define ATK_SQL_LINE 39:38       // declaring start
`define ATK_SQL_PACKET_TQ 79:40
`define ATK_SQL_START_TQ 119:80
`define ATK_SQL_LOWEST_SENT 120  // the start names L as its decision saw it
`define ATK_SQL_LOWEST_VALID 121
`define ATK_SQL_LOWEST_ENTRY 128:122
`define ATK_SQL_W 129

// INSERT BUS, decide stage to the index
`define ATK_SQI_ENTRY 6:0
`define ATK_SQI_CTX 7
`define ATK_SQI_FIRST 40:8
`define ATK_SQI_LAST 73:41       // announced last key
`define ATK_SQI_SLOT 74          // takes its first number's window slot
`define ATK_SQI_HELD 75          // early at its start
`define ATK_SQI_W 76

// CLOSE WRITE BUS, decide stage to the index
`define ATK_SQW_ENTRY 6:0
`define ATK_SQW_LAST 39:7        // last valid key
`define ATK_SQW_FREE 40          // nothing received, or the feed is disabled: the entry leaves
`define ATK_SQW_TRUNC 41
`define ATK_SQW_CUT 42           // closed at the drain end, its END still to come
`define ATK_SQW_LATE 43          // the END of a cut packet, nothing else changes
`define ATK_SQW_HEIR_VALID 44    // the slot passes to another entry
`define ATK_SQW_HEIR_ENTRY 51:45
`define ATK_SQW_W 52

// FREE BUS, count-0 outcomes of packets at their END, engine to the outcomes
`define ATK_SQF_LINE 1:0
`define ATK_SQF_CELL 11:2
`define ATK_SQF_TRUNC 12
`define ATK_SQF_HELD 13
`define ATK_SQF_W 14

// TRUNCATION BUS, engine to the holes unit
`define ATK_SQU_CTX 0
`define ATK_SQU_LINE 2:1
`define ATK_SQU_KEY 35:3         // announced end plus one, as a heartbeat
`define ATK_SQU_TQ 75:36         // event time of the END
`define ATK_SQU_PACKET_TQ 115:76
`define ATK_SQU_W 116

// L OF THE FRONT CONTEXT, summary to the engine and the holes
`define ATK_SQM_VALID 0
`define ATK_SQM_ENDED 1
`define ATK_SQM_ENTRY 8:2
`define ATK_SQM_KEY 41:9
`define ATK_SQM_W 42

// OPEN PACKET AT THE RUN, engine to the R stage, one a line
`define ATK_SQO_VALID 0          // took an entry, its END not yet decided
`define ATK_SQO_CTX 1
`define ATK_SQO_LAST 34:2        // announced last key
`define ATK_SQO_FIRST 67:35
`define ATK_SQO_HELD 68         // the entry was early
`define ATK_SQO_W 69

// SLOT TABLE ROW
`define ATK_SQR_CELL 9:0
`define ATK_SQR_LINE 11:10
`define ATK_SQR_HELD 12
`define ATK_SQR_START_TQ 52:13
`define ATK_SQR_PACKET_TQ 92:53
`define ATK_SQR_REVEAL_TQ 132:93       // start time of the revealing entry
`define ATK_SQR_REVEAL_LINE 134:133
`define ATK_SQR_REVEAL_PACKET_TQ 174:135
`define ATK_SQR_W 175

`endif
