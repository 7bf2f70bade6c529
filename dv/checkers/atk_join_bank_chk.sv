// Bound assertions of the join bank.
`include "atk_defs.vh"
module atk_join_bank_chk #(
    parameter integer JS_W = 40,
    parameter integer NUM_BUCKETS = 2048,
    parameter integer NUM_WAYS = 4
) (
    input logic            clk,
    input logic            rst,
    input logic            s_jop_valid,
    input logic            s_jop_ready,
    input logic            init_done,
    input logic            m_rec_valid,
    input logic            m_js_valid,
    input logic            m_js_ready,
    input logic [JS_W-1:0] m_js_data,
    input logic            take_lookup,
    input logic            take_sweep,
    input logic            take_reloc,
    input logic            issue_valid,
    input logic            bubble_reg,
    input logic            sweep_due,
    input logic            out_js_valid,
    input logic            js_fifo_ready,
    input logic [`ATK_CB_W-1:0] cnt_bank,
    input logic            sweep_room,
    input logic            js_room,
    input logic            queue_push,
    input logic            queue_ready,
    input logic            credit_take,
    input logic            credit_free,
    input logic            m_rec_wait,
    input logic [1:0]      m_rec_ring,
    input logic [3:0]      queue_count,
    input logic [3:0]      sweep_held_reg
);

  // INITIALIZATION
  a_no_op_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_jop_ready && !issue_valid);

  a_no_record_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !m_rec_valid);

  // ISSUE
  a_one_kind :
  assert property (@(posedge clk) disable iff (rst)
      !(take_lookup && take_sweep) && !(take_lookup && take_reloc) && !(take_sweep && take_reloc));

  a_lookup_is_handshake :
  assert property (@(posedge clk) disable iff (rst) take_lookup == (s_jop_valid && s_jop_ready));

  a_bubble_after_relocation :
  assert property (@(posedge clk) disable iff (rst) take_reloc |=> !issue_valid);

  a_guaranteed_sweep :
  assert property (@(posedge clk) disable iff (rst)
      init_done && sweep_due && sweep_room && !bubble_reg |-> take_sweep);

  a_idle_cycle_used :
  assert property (@(posedge clk) disable iff (rst)
      init_done && !bubble_reg && (sweep_room || s_jop_valid && js_room) |-> issue_valid);

  // A waiting sweeper never holds a lookup back.
  a_lookup_past_waiting_sweep :
  assert property (@(posedge clk) disable iff (rst)
      init_done && !bubble_reg && !sweep_room && js_room |-> s_jop_ready);

  // SWEEP RECORDS
  a_sweep_queue_never_full :
  assert property (@(posedge clk) disable iff (rst) queue_push |-> queue_ready);

  a_sweep_count_covers_queue :
  assert property (@(posedge clk) disable iff (rst)
      queue_count <= sweep_held_reg && sweep_held_reg <= 4'd8);

  a_sweep_record_has_credit :
  assert property (@(posedge clk) disable iff (rst) credit_take |-> credit_free);

  a_waiting_record_is_aged :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid && m_rec_wait |-> m_rec_ring == `ATK_RING_AGED);

  // SAMPLES
  a_sample_fifo_never_full :
  assert property (@(posedge clk) disable iff (rst) out_js_valid |-> js_fifo_ready);

  a_sample_held :
  assert property (@(posedge clk) disable iff (rst)
      m_js_valid && !m_js_ready |=> m_js_valid && $stable(m_js_data));

  // ENTRY ACCOUNT
  // Every insert adds an entry and every completion, aging or eviction takes
  // one away, so the count can never go below zero or past the two tables
  // and the stash. An entry that left twice, or a leak that fills the bank
  // without records, drives it out of that range.
  localparam int CAPACITY = 2 * NUM_BUCKETS * NUM_WAYS + 2 * NUM_WAYS;
  int live;

  always_ff @(posedge clk) begin
    if (rst) live <= 0;
    else
      live <= live + int'(cnt_bank[`ATK_CB_INSERTS]) - int'(cnt_bank[`ATK_CB_COMPLETIONS]) -
          int'(cnt_bank[`ATK_CB_AGED]) - int'(cnt_bank[`ATK_CB_EVICTED]);
  end

  a_entry_leaves_once :
  assert property (@(posedge clk) disable iff (rst) live >= 0 && live <= CAPACITY)
  else $error("%0d entries counted live from the counter pulses", live);

endmodule

bind atk_join_bank atk_join_bank_chk #(
    .JS_W       (`ATK_JS_W),
    .NUM_BUCKETS(NUM_BUCKETS),
    .NUM_WAYS   (NUM_WAYS)
) u_join_bank_chk (
    .clk          (clk),
    .rst          (rst),
    .s_jop_valid  (s_jop_valid),
    .s_jop_ready  (s_jop_ready),
    .init_done    (init_done),
    .m_rec_valid  (m_rec_valid),
    .m_js_valid   (m_js_valid),
    .m_js_ready   (m_js_ready),
    .m_js_data    (m_js_data),
    .take_lookup  (take_lookup),
    .take_sweep   (take_sweep),
    .take_reloc   (take_reloc),
    .issue_valid  (issue_valid),
    .bubble_reg   (bubble_reg),
    .sweep_due    (sweep_due),
    .out_js_valid (out_js_valid),
    .js_fifo_ready(js_fifo_ready),
    .cnt_bank     (cnt_bank),
    .sweep_room   (sweep_room),
    .js_room      (js_room),
    .queue_push   (queue_push),
    .queue_ready  (queue_ready),
    .credit_take  (credit_take),
    .credit_free  (credit_free),
    .m_rec_wait   (m_rec_wait),
    .m_rec_ring   (m_rec_ring),
    .queue_count  (queue_count),
    .sweep_held_reg(sweep_held_reg)
);
