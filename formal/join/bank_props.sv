// Bank proof harness at eight buckets of two ways against a one-operation-at-a-time model.
`include "atk_defs.vh"

module bank_props (
    input logic       clk,
    input logic       op_valid,
    input logic [1:0] op_key,    // keys 0 to 2
    input logic       op_slot,
    input logic [1:0] op_time,
    input logic [4:0] op_feed
);
  localparam int NUM_BUCKETS = 8;
  localparam int NUM_WAYS = 2;
  localparam int NUM_DOMAINS = 2;
  localparam int JOP_W = `ATK_JOP_W;
  localparam int DT_W = `ATK_DT_W;
  localparam int WINDOW = 1;
  localparam int LATENCY = 6;  // lookup taken to record and sample out

  logic rst = 1'b1;

  always_ff @(posedge clk) rst <= 1'b0;

  // DEVICE
  // Time stands at zero and every copy carries a time of 0 to 3, so no
  // entry is ever old enough for the sweeper.
  logic                        s_jop_ready;
  logic [           JOP_W-1:0] s_jop_data;
  logic [NUM_DOMAINS*DT_W-1:0] cfg_domain;
  logic                        m_rec_valid;
  logic [                 1:0] m_rec_ring;
  logic [               255:0] m_rec_data;
  logic                        m_js_valid;
  logic [       `ATK_JS_W-1:0] m_js_data;
  logic                        init_done;
  logic [       `ATK_CB_W-1:0] cnt_bank;

  always_comb begin
    cfg_domain = '0;
    cfg_domain[`ATK_DT_ENABLE] = 1'b1;
    cfg_domain[`ATK_DT_MEMBERS] = 4'b0011;
    cfg_domain[`ATK_DT_WINDOW] = 31'(WINDOW);
  end

  atk_join_bank #(
      .BANK       (0),
      .NUM_BUCKETS(NUM_BUCKETS),
      .NUM_WAYS   (NUM_WAYS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_bank (
      .clk               (clk),
      .rst               (rst),
      .s_jop_valid       (op_valid),
      .s_jop_ready       (s_jop_ready),
      .s_jop_data        (s_jop_data),
      .cfg_domain        (cfg_domain),
      .cfg_sweep_interval(16'd0),
      .cfg_aging_guard   (32'd0),
      .now_ts            (64'd0),
      .m_rec_valid       (m_rec_valid),
      .m_rec_ring        (m_rec_ring),
      .m_rec_data        (m_rec_data),
      .m_rec_wait        (),
      .m_rec_credit      (1'b0),
      .m_js_valid        (m_js_valid),
      .m_js_ready        (1'b1),
      .m_js_data         (m_js_data),
      .init_done         (init_done),
      .cnt_bank          (cnt_bank)
  );

  // OPERATIONS
  // Key 0 lives in buckets (0, 0), key 1 in (0, 1) and key 2 in (1, 0), so
  // every row is shared and no row ever fills.
  logic [1:0] key;

  assign key = (op_key == 2'd3) ? 2'd0 : op_key;

  always_comb begin
    s_jop_data = '0;
    s_jop_data[`ATK_JOP_FP] = 48'(key);
    s_jop_data[`ATK_JOP_SLOT] = 2'(op_slot);
    s_jop_data[`ATK_JOP_TQ] = 40'(op_time);
    s_jop_data[`ATK_JOP_FEED] = op_feed;
    s_jop_data[`ATK_JOP_BKT0] = (key == 2'd2) ? 11'd1 : 11'd0;
    s_jop_data[`ATK_JOP_BKT1] = (key == 2'd1) ? 11'd1 : 11'd0;
  end

  // ONE-OPERATION MODEL
  logic                        ref_valid   [3];
  logic        [          1:0] ref_time    [3];
  logic        [          4:0] ref_feed    [3];
  logic        [          3:0] ref_mask    [3];
  logic        [          1:0] ref_slot    [3];

  logic                        take;
  logic                        rec_next;
  logic        [          1:0] ring_next;
  logic        [        255:0] data_next;
  logic                        js_next;
  logic        [`ATK_JS_W-1:0] sample_next;
  logic        [          3:0] slot_bit;
  logic        [          3:0] mask;
  logic signed [          2:0] delay;

  assign take = op_valid & s_jop_ready;
  assign slot_bit = 4'b0001 << op_slot;

  always_comb begin
    rec_next = 1'b0;
    ring_next = `ATK_RING_MATCH;
    data_next = '0;
    js_next = 1'b0;
    sample_next = '0;
    mask = ref_mask[key] | slot_bit;
    delay = $signed({1'b0, op_time}) - $signed({1'b0, ref_time[key]});
    data_next[`ATK_REC_FP] = 48'(key);
    if (take && ref_valid[key]) begin
      if (delay > WINDOW || delay < -WINDOW) begin
        rec_next = 1'b1;
        ring_next = `ATK_RING_AGED;
        data_next[`ATK_REC_KIND] = `ATK_RK_UNMATCHED;
        data_next[`ATK_REC_FEED] = 8'(ref_feed[key]);
        data_next[`ATK_REC_MASK] = 8'(ref_mask[key]);
        data_next[`ATK_REC_TQ_FIRST] = 40'(ref_time[key]);
        data_next[`ATK_REC_DELAY] = 32'(delay);
        data_next[`ATK_RF_AGED_INLINE] = 1'b1;
      end else if ((ref_mask[key] & slot_bit) == 4'd0) begin
        rec_next = 1'b1;
        js_next = 1'b1;
        data_next[`ATK_REC_KIND] = `ATK_RK_MATCH;
        data_next[`ATK_REC_MASK] = 8'(mask);
        data_next[`ATK_RF_MATCH_COMPLETE] = 1'b1;  // two members
        if (delay < 0) begin
          data_next[`ATK_RF_MATCH_SHIFT] = 1'b1;
          data_next[`ATK_REC_FEED] = 8'(op_feed);
          data_next[`ATK_REC_FEED2] = 8'(ref_feed[key]);
          data_next[`ATK_REC_TQ_FIRST] = 40'(op_time);
          data_next[`ATK_REC_DELAY] = 32'(-delay);
          data_next[`ATK_REC_SHIFT] = 32'(-delay);
          sample_next = {32'(-delay), ref_slot[key], 6'd0};
        end else begin
          data_next[`ATK_REC_FEED] = 8'(ref_feed[key]);
          data_next[`ATK_REC_FEED2] = 8'(op_feed);
          data_next[`ATK_REC_TQ_FIRST] = 40'(ref_time[key]);
          data_next[`ATK_REC_DELAY] = 32'(delay);
          sample_next = {32'(delay), 1'b0, op_slot, 6'd0};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      if (rst) begin
        ref_valid[k] <= 1'b0;
      end else if (take && key == 2'(k)) begin
        if (!ref_valid[k] || delay > WINDOW || delay < -WINDOW) begin
          ref_valid[k] <= 1'b1;
          ref_time[k]  <= op_time;
          ref_feed[k]  <= op_feed;
          ref_mask[k]  <= slot_bit;
          ref_slot[k]  <= 2'(op_slot);
        end else if ((ref_mask[k] & slot_bit) == 4'd0) begin
          ref_valid[k] <= 1'b0;
        end
      end
    end
  end

  // EXPECTED OUTPUTS
  logic [  LATENCY-1:0] exp_rec;
  logic [          1:0] exp_ring  [LATENCY];
  logic [        255:0] exp_data  [LATENCY];
  logic [  LATENCY-1:0] exp_js;
  logic [`ATK_JS_W-1:0] exp_sample[LATENCY];

  always_ff @(posedge clk) begin
    if (rst) begin
      exp_rec <= '0;
      exp_js  <= '0;
    end else begin
      exp_rec <= {exp_rec[LATENCY-2:0], rec_next};
      exp_js  <= {exp_js[LATENCY-2:0], js_next};
    end
    exp_ring[0]   <= ring_next;
    exp_data[0]   <= data_next;
    exp_sample[0] <= sample_next;
    for (int s = 1; s < LATENCY; s++) begin
      exp_ring[s]   <= exp_ring[s-1];
      exp_data[s]   <= exp_data[s-1];
      exp_sample[s] <= exp_sample[s-1];
    end
  end

  // ENTRY ACCOUNT
  // Entries counted from the counter pulses, which leave with the records, so
  // they are compared with the model's live keys of LATENCY cycles before.
  logic signed [7:0] counted_live;
  logic        [1:0] model_live;
  logic        [1:0] model_live_past[LATENCY];
  logic signed [7:0] leaving;

  always_comb begin
    model_live = 2'(ref_valid[0]) + 2'(ref_valid[1]) + 2'(ref_valid[2]);
    leaving = 8'(cnt_bank[`ATK_CB_COMPLETIONS]) + 8'(cnt_bank[`ATK_CB_AGED]) + 8'(cnt_bank[`ATK_CB_EVICTED]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      counted_live <= 8'sd0;
      for (int s = 0; s < LATENCY; s++) model_live_past[s] <= 2'd0;
    end else begin
      counted_live <= counted_live + 8'(cnt_bank[`ATK_CB_INSERTS]) - leaving;
      model_live_past[0] <= model_live;
      for (int s = 1; s < LATENCY; s++) model_live_past[s] <= model_live_past[s-1];
    end
  end

  // PROPERTIES
  always_comb begin
    if (!rst) begin
      assert (counted_live == 8'(model_live_past[LATENCY-1]));
      assert (m_rec_valid == exp_rec[LATENCY-1]);
      if (m_rec_valid) begin
        assert (m_rec_ring == exp_ring[LATENCY-1]);
        assert (m_rec_data == exp_data[LATENCY-1]);
      end
      assert (m_js_valid == exp_js[LATENCY-1]);
      if (m_js_valid) assert (m_js_data == exp_sample[LATENCY-1]);
    end
  end

  // REACHED CASES
  always_comb begin
    if (!rst) begin
      cover (m_rec_valid && m_rec_data[`ATK_RF_MATCH_SHIFT] && m_rec_ring == `ATK_RING_MATCH);
      cover (m_rec_valid && m_rec_ring == `ATK_RING_AGED);
    end
  end
endmodule
