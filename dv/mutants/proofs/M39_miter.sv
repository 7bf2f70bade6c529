// Decide stage and the bank's sample FIFO beside copies whose js_slot_next defaults to one.
`include "atk_defs.vh"

// The sizes after NUM_WAYS are derived, as in the decide stage.
module M39_miter #(
    parameter integer NUM_BUCKETS = 8,
    parameter integer NUM_WAYS = 2,
    parameter integer BKT_W = (NUM_BUCKETS > 1) ? $clog2(NUM_BUCKETS) : 1,
    parameter integer SLOTS = 2 * NUM_WAYS,
    parameter integer SLOT_W = $clog2(SLOTS),
    parameter integer STASH = SLOTS,
    parameter integer ALL = SLOTS + STASH,
    parameter integer AUX_W = 2 * SLOT_W,
    parameter integer ENTRY_W = 3 + `ATK_FP_W + `ATK_DOMAIN_W + `ATK_TQ_W + `ATK_FEED_W +
        `ATK_MASK_W + BKT_W,
    parameter integer ROW_W = NUM_WAYS * ENTRY_W + NUM_WAYS * (NUM_WAYS - 1) / 2
) (
    input wire clk,
    input wire rst,
    input wire dec_valid,
    input wire [2-1:0] dec_kind,
    input wire [`ATK_JOP_W-1:0] dec_op,
    input wire [AUX_W-1:0] dec_aux,
    input wire [2 * BKT_W-1:0] dec_bkt_flat,
    input wire [2 * ROW_W-1:0] dec_row_flat,
    input wire [`ATK_MASK_W-1:0] dec_members,
    input wire [2-1:0] dec_fwd_flat,
    input wire [ALL-1:0] dec_eq,
    input wire [ALL-1:0] dec_within,
    input wire [ALL-1:0] dec_expired,
    input wire [ALL * `ATK_TQ_W-1:0] dec_delay_flat,
    input wire [NUM_WAYS * NUM_WAYS-1:0] dec_older,
    input wire dec_eq_b,
    input wire dec_within_b,
    input wire dec_expired_b,
    input wire [`ATK_TQ_W-1:0] dec_delay_b,
    input wire [NUM_WAYS-1:0] dec_older_b0,
    input wire [NUM_WAYS-1:0] dec_older_b1,
    input wire m_js_ready
);

  localparam integer JS_DEPTH = 8;
  localparam integer COUNT_W = $clog2(JS_DEPTH + 1);

  // GOLD COPY
  wire gold_wr_valid;
  wire [2 * BKT_W-1:0] gold_wr_bkt_flat;
  wire [2 * ROW_W-1:0] gold_wr_row_flat;
  wire [STASH * ENTRY_W-1:0] gold_stash_entry_flat;
  wire [2 * STASH * BKT_W-1:0] gold_stash_home_flat;
  wire [STASH * SLOTS * BKT_W-1:0] gold_stash_alt_flat;
  wire [STASH * SLOT_W-1:0] gold_stash_try_flat;
  wire [STASH-1:0] gold_busy_clear;
  wire gold_revisit_next;
  wire gold_out_valid;
  wire [2-1:0] gold_out_ring;
  wire [8-1:0] gold_out_kind;
  wire gold_out_shift;
  wire gold_out_complete;
  wire gold_out_inline;
  wire [ENTRY_W-1:0] gold_out_entry;
  wire [`ATK_FEED_W-1:0] gold_out_feed2;
  wire [32-1:0] gold_out_delay;
  wire gold_out_negate;
  wire gold_out_js_valid;
  wire [2-1:0] gold_out_js_slot;
  wire [`ATK_CB_W-1:0] gold_out_cnt;
  wire gold_js_ready;
  wire gold_js_valid;
  wire [2-1:0] gold_js_data;
  wire [COUNT_W-1:0] gold_js_count;

  atk_join_decide #(
      .NUM_BUCKETS(NUM_BUCKETS),
      .NUM_WAYS   (NUM_WAYS)
  ) gold (
      .clk(clk),
      .rst(rst),
      .dec_valid(dec_valid),
      .dec_kind(dec_kind),
      .dec_op(dec_op),
      .dec_aux(dec_aux),
      .dec_bkt_flat(dec_bkt_flat),
      .dec_row_flat(dec_row_flat),
      .dec_members(dec_members),
      .dec_fwd_flat(dec_fwd_flat),
      .dec_eq(dec_eq),
      .dec_within(dec_within),
      .dec_expired(dec_expired),
      .dec_delay_flat(dec_delay_flat),
      .dec_older(dec_older),
      .dec_eq_b(dec_eq_b),
      .dec_within_b(dec_within_b),
      .dec_expired_b(dec_expired_b),
      .dec_delay_b(dec_delay_b),
      .dec_older_b0(dec_older_b0),
      .dec_older_b1(dec_older_b1),
      .wr_valid(gold_wr_valid),
      .wr_bkt_flat(gold_wr_bkt_flat),
      .wr_row_flat(gold_wr_row_flat),
      .stash_entry_flat(gold_stash_entry_flat),
      .stash_home_flat(gold_stash_home_flat),
      .stash_alt_flat(gold_stash_alt_flat),
      .stash_try_flat(gold_stash_try_flat),
      .busy_clear(gold_busy_clear),
      .revisit_next(gold_revisit_next),
      .out_valid(gold_out_valid),
      .out_ring(gold_out_ring),
      .out_kind(gold_out_kind),
      .out_shift(gold_out_shift),
      .out_complete(gold_out_complete),
      .out_inline(gold_out_inline),
      .out_entry(gold_out_entry),
      .out_feed2(gold_out_feed2),
      .out_delay(gold_out_delay),
      .out_negate(gold_out_negate),
      .out_js_valid(gold_out_js_valid),
      .out_js_slot(gold_out_js_slot),
      .out_cnt(gold_out_cnt)
  );

  atk_fifo #(
      .WIDTH(2),
      .DEPTH(JS_DEPTH)
  ) gold_samples (
      .clk    (clk),
      .rst    (rst),
      .s_valid(gold_out_js_valid),
      .s_ready(gold_js_ready),
      .s_data (gold_out_js_slot),
      .m_valid(gold_js_valid),
      .m_ready(m_js_ready),
      .m_data (gold_js_data),
      .count  (gold_js_count)
  );

  // FAULT COPY
  wire fault_wr_valid;
  wire [2 * BKT_W-1:0] fault_wr_bkt_flat;
  wire [2 * ROW_W-1:0] fault_wr_row_flat;
  wire [STASH * ENTRY_W-1:0] fault_stash_entry_flat;
  wire [2 * STASH * BKT_W-1:0] fault_stash_home_flat;
  wire [STASH * SLOTS * BKT_W-1:0] fault_stash_alt_flat;
  wire [STASH * SLOT_W-1:0] fault_stash_try_flat;
  wire [STASH-1:0] fault_busy_clear;
  wire fault_revisit_next;
  wire fault_out_valid;
  wire [2-1:0] fault_out_ring;
  wire [8-1:0] fault_out_kind;
  wire fault_out_shift;
  wire fault_out_complete;
  wire fault_out_inline;
  wire [ENTRY_W-1:0] fault_out_entry;
  wire [`ATK_FEED_W-1:0] fault_out_feed2;
  wire [32-1:0] fault_out_delay;
  wire fault_out_negate;
  wire fault_out_js_valid;
  wire [2-1:0] fault_out_js_slot;
  wire [`ATK_CB_W-1:0] fault_out_cnt;
  wire fault_js_ready;
  wire fault_js_valid;
  wire [2-1:0] fault_js_data;
  wire [COUNT_W-1:0] fault_js_count;

  atk_join_decide_fault #(
      .NUM_BUCKETS(NUM_BUCKETS),
      .NUM_WAYS   (NUM_WAYS)
  ) fault (
      .clk(clk),
      .rst(rst),
      .dec_valid(dec_valid),
      .dec_kind(dec_kind),
      .dec_op(dec_op),
      .dec_aux(dec_aux),
      .dec_bkt_flat(dec_bkt_flat),
      .dec_row_flat(dec_row_flat),
      .dec_members(dec_members),
      .dec_fwd_flat(dec_fwd_flat),
      .dec_eq(dec_eq),
      .dec_within(dec_within),
      .dec_expired(dec_expired),
      .dec_delay_flat(dec_delay_flat),
      .dec_older(dec_older),
      .dec_eq_b(dec_eq_b),
      .dec_within_b(dec_within_b),
      .dec_expired_b(dec_expired_b),
      .dec_delay_b(dec_delay_b),
      .dec_older_b0(dec_older_b0),
      .dec_older_b1(dec_older_b1),
      .wr_valid(fault_wr_valid),
      .wr_bkt_flat(fault_wr_bkt_flat),
      .wr_row_flat(fault_wr_row_flat),
      .stash_entry_flat(fault_stash_entry_flat),
      .stash_home_flat(fault_stash_home_flat),
      .stash_alt_flat(fault_stash_alt_flat),
      .stash_try_flat(fault_stash_try_flat),
      .busy_clear(fault_busy_clear),
      .revisit_next(fault_revisit_next),
      .out_valid(fault_out_valid),
      .out_ring(fault_out_ring),
      .out_kind(fault_out_kind),
      .out_shift(fault_out_shift),
      .out_complete(fault_out_complete),
      .out_inline(fault_out_inline),
      .out_entry(fault_out_entry),
      .out_feed2(fault_out_feed2),
      .out_delay(fault_out_delay),
      .out_negate(fault_out_negate),
      .out_js_valid(fault_out_js_valid),
      .out_js_slot(fault_out_js_slot),
      .out_cnt(fault_out_cnt)
  );

  atk_fifo #(
      .WIDTH(2),
      .DEPTH(JS_DEPTH)
  ) fault_samples (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fault_out_js_valid),
      .s_ready(fault_js_ready),
      .s_data (fault_out_js_slot),
      .m_valid(fault_js_valid),
      .m_ready(m_js_ready),
      .m_data (fault_js_data),
      .count  (fault_js_count)
  );

  // RESET AND COMPARE
  // out_js_slot is left out of the compare, and the FIFO that takes it is compared instead.
  // verilator lint_off PROCASSINIT
  reg started = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (rst);
    if (started) begin
      assert ({
          gold_wr_valid, gold_wr_bkt_flat, gold_wr_row_flat, gold_stash_entry_flat,
          gold_stash_home_flat, gold_stash_alt_flat, gold_stash_try_flat, gold_busy_clear,
          gold_revisit_next, gold_out_valid, gold_out_ring, gold_out_kind, gold_out_shift,
          gold_out_complete, gold_out_inline, gold_out_entry, gold_out_feed2, gold_out_delay,
          gold_out_negate, gold_out_js_valid, gold_out_cnt, gold_js_ready, gold_js_valid,
          gold_js_data, gold_js_count
      } == {
          fault_wr_valid, fault_wr_bkt_flat, fault_wr_row_flat, fault_stash_entry_flat,
          fault_stash_home_flat, fault_stash_alt_flat, fault_stash_try_flat, fault_busy_clear,
          fault_revisit_next, fault_out_valid, fault_out_ring, fault_out_kind, fault_out_shift,
          fault_out_complete, fault_out_inline, fault_out_entry, fault_out_feed2, fault_out_delay,
          fault_out_negate, fault_out_js_valid, fault_out_cnt, fault_js_ready, fault_js_valid,
          fault_js_data, fault_js_count
      });
    end
  end

endmodule
