// Field layout of the coverage list's intervals, the lines' cursors and the list changes.
`ifndef ATK_SEQ_LIST_VH
`define ATK_SEQ_LIST_VH

`include "atk_seq_defs.vh"

`define ATK_SEQ_CONTEXTS 2
`define ATK_SEQ_TIMEOUT_W 32   // reorder and recovery timeouts, ns
`define ATK_SEQ_HOLES 4        // hole records waiting to be sent
`define ATK_SEQ_HOLES_W 3

// INTERVAL
// An interval holds the received numbers lo to end - 1.
`define ATK_SQLI_END 32:0
`define ATK_SQLI_LO 65:33
`define ATK_SQLI_SLOT 72:66
`define ATK_SQLI_VALID 73
`define ATK_SQLI_W 74

// CURSOR
// A head cursor stands in the run below R + 1 and reads its end and next
// interval from the context (R + 1 and the first interval).
`define ATK_SQLC_NEXT 73:0      // interval after the cursor's
`define ATK_SQLC_END 106:74     // one past the cursor's interval
`define ATK_SQLC_SLOT 113:107
`define ATK_SQLC_HEAD 114
`define ATK_SQLC_W 115

// LIST CHANGE
// One a line and cycle. A grow moves an interval's end, a grow at the head
// moves R + 1, and a make takes the line's spare slot as a new interval
// after the head or after the slot AFTER, linked to NEXT. A change whose
// new end reaches the next interval absorbs it, so no two intervals touch.
`define ATK_SQLX_GROW 0
`define ATK_SQLX_MAKE 1
`define ATK_SQLX_HEAD 2         // at the head of the context
`define ATK_SQLX_CTX 3
`define ATK_SQLX_SLOT 10:4      // interval grown, or the new interval
`define ATK_SQLX_LO 43:11       // the received number
`define ATK_SQLX_END 76:44      // the received number plus one
`define ATK_SQLX_AFTER 83:77
`define ATK_SQLX_NEXT_VALID 84
`define ATK_SQLX_NEXT 91:85
`define ATK_SQLX_ABSORB 92       // the new end reaches the next interval, GONE
`define ATK_SQLX_GONE 99:93
`define ATK_SQLX_KEEP 106:100    // the slot that GONE joins
`define ATK_SQLX_JOINED 107      // this change's interval joins a lower one
`define ATK_SQLX_REACH 140:108   // end of the joined interval
`define ATK_SQLX_LINK_VALID 141  // its link
`define ATK_SQLX_LINK 148:142
`define ATK_SQLX_W 149

// HOLE RECORD
// A gap record, a lost record or both for the numbers FROM to TO of one
// context, with the hole's revealing item.
`define ATK_SQLH_GAP 0
`define ATK_SQLH_LOST 1
`define ATK_SQLH_REASON 4:2    // ATK_LR code of the lost record
`define ATK_SQLH_CTX 5
`define ATK_SQLH_FROM 38:6
`define ATK_SQLH_TO 71:39      // inclusive
`define ATK_SQLH_LINE 73:72
`define ATK_SQLH_TQ 113:74     // packet time of the revealing item
`define ATK_SQLH_W 114

`endif
