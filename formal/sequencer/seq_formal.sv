`include "atk_defs.vh"

module seq_formal (
    input logic                           clk,
    input logic [                    1:0] ev_valid,
    input logic [       2*`ATK_EV_W-1:0] ev_data,
    input logic [                   63:0] now_ts,
    input logic                           po_ready,
    input logic [                    1:0] session_pick,
    input logic [                    1:0] timeout_pick,
    input logic [                    1:0] window_pick
);

  localparam int SEQ_W = 8;
  localparam int FEED = 1;
  localparam int MAX_COUNT = 3;

  // RESET
  logic rst = 1'b1;
  always_ff @(posedge clk) rst <= 1'b0;

  // CONFIGURATION: A and R on port 0, B on port 1, start number 1
  logic [`ATK_FT_W-1:0] cfg_feed;
  always_comb begin
    cfg_feed = '0;
    cfg_feed[`ATK_FT_ENABLE] = 1'b1;
    cfg_feed[`ATK_FT_LINE_EN] = 3'b111;
    cfg_feed[`ATK_FT_PORT_A] = 3'd0;
    cfg_feed[`ATK_FT_PORT_B] = 3'd1;
    cfg_feed[`ATK_FT_PORT_R] = 3'd0;
    cfg_feed[`ATK_FT_START_SEQ] = 64'd1;
    cfg_feed[`ATK_FT_SILENCE_TO] = 32'd0;
    cfg_feed[`ATK_FT_REORDER_TO] = {31'd0, timeout_pick[0]};
    cfg_feed[`ATK_FT_RECOVER_TO] = {31'd0, timeout_pick[1]};
    cfg_feed[`ATK_FT_WINDOW] = (window_pick == 2'd0) ? 7'd0 : {5'd0, window_pick} + 7'd1;
  end

  // the timeouts and the window (0, 2, 3 or 4) are fixed for a run, and time is free
  always_ff @(posedge clk) begin
    if (!rst) assume (timeout_pick == $past(timeout_pick) && window_pick == $past(window_pick));
  end

`ifdef ATK_FORMAL_IMMEDIATE
  // holes declared at once only
  always_comb assume (timeout_pick == 2'd0);
`endif

  logic [2:0] vd_valid;
  logic [5:0] vd_data;
  logic po_valid;
  logic [`ATK_PO_W-1:0] po_data;
  logic rec_valid;
  logic [1:0] rec_ring;
  logic [255:0] rec_data;
  logic sk_valid;
  logic [`ATK_SK_W-1:0] sk_data;
  logic [`ATK_CF_W-1:0] cnt_feed;

  atk_sequencer #(
      .FEED     (FEED),
      .NUM_PORTS(2),
      .SEQ_W    (SEQ_W)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .s_ev_valid (ev_valid),
      .s_ev_data  (ev_data),
      .cfg_feed   (cfg_feed),
      .now_ts     (now_ts),
      .m_vd_valid (vd_valid),
      .m_vd_data  (vd_data),
      .m_po_valid (po_valid),
      .m_po_ready (po_ready),
      .m_po_data  (po_data),
      .m_rec_valid(rec_valid),
      .m_rec_ring (rec_ring),
      .m_rec_data (rec_data),
      .m_sk_valid (sk_valid),
      .m_sk_data  (sk_data),
      .cnt_feed   (cnt_feed)
  );

  // LEGAL EVENTS
  // Every line follows PKT, MSG in index order, END. Numbers stay small so
  // that nothing wraps within the depth.
  logic       open_reg [3];
  logic [1:0] count_reg[3];
  logic [1:0] index_reg[3];
  logic [SEQ_W-1:0] first_reg[3];

  logic [`ATK_EV_W-1:0] ev[2];
  assign ev[0] = ev_data[0+:`ATK_EV_W];
  assign ev[1] = ev_data[`ATK_EV_W+:`ATK_EV_W];

  logic [15:0] ev_count[2];
  logic [63:0] ev_seq[2];
  assign ev_count[0] = ev[0][`ATK_EV_COUNT];
  assign ev_count[1] = ev[1][`ATK_EV_COUNT];
  assign ev_seq[0] = ev[0][`ATK_EV_SEQ];
  assign ev_seq[1] = ev[1][`ATK_EV_SEQ];

  function automatic int line_of(int port);
    return int'(ev[port][`ATK_EV_LINE]);
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      if (ev_valid[p]) begin
        assume (ev[p][`ATK_EV_FEED] == 5'(FEED));
        assume (p == 0 ? (ev[p][`ATK_EV_LINE] == `ATK_LINE_A || ev[p][`ATK_EV_LINE] == `ATK_LINE_R)
                       : ev[p][`ATK_EV_LINE] == `ATK_LINE_B);
        assume (ev[p][`ATK_EV_KIND] != 2'd3);
        assume (ev[p][`ATK_EV_SESSION] == 80'd1 || ev[p][`ATK_EV_SESSION] == 80'd2);
        assume (ev[p][`ATK_EV_SEQ] < 64'd64);
        assume (ev[p][`ATK_EV_COUNT] <= 16'(MAX_COUNT));
        case (ev[p][`ATK_EV_KIND])
          `ATK_EV_PKT: begin
            assume (!open_reg[line_of(p)]);
            assume (ev[p][`ATK_EV_HEARTBEAT] == (ev[p][`ATK_EV_COUNT] == 16'd0));
          end
          `ATK_EV_MSG: begin
            assume (open_reg[line_of(p)]);
            assume (ev[p][`ATK_EV_INDEX] == 16'(index_reg[line_of(p)]));
            assume (index_reg[line_of(p)] < count_reg[line_of(p)]);
          end
          default: begin
            assume (open_reg[line_of(p)]);
            assume (ev[p][`ATK_EV_INDEX] == 16'(index_reg[line_of(p)]));
            assume (ev[p][`ATK_EV_TRUNC] == (index_reg[line_of(p)] < count_reg[line_of(p)]));
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (!rst && ev_valid[p]) begin
        case (ev[p][`ATK_EV_KIND])
          `ATK_EV_PKT: begin
            open_reg[line_of(p)] <= !ev[p][`ATK_EV_HEARTBEAT];
            count_reg[line_of(p)] <= ev_count[p][1:0];
            index_reg[line_of(p)] <= 2'd0;
            first_reg[line_of(p)] <= ev_seq[p][SEQ_W-1:0];
          end
          `ATK_EV_MSG: index_reg[line_of(p)] <= index_reg[line_of(p)] + 2'd1;
          default: open_reg[line_of(p)] <= 1'b0;
        endcase
      end
    end
    if (rst) begin
      for (int l = 0; l < 3; l++) open_reg[l] <= 1'b0;
    end
  end

  // MESSAGE NUMBERS ALONG THE VERDICT DELAY
  logic [SEQ_W-1:0] number_pipe[`ATK_SEQ_LAT][3];
  always_ff @(posedge clk) begin
    for (int l = 0; l < 3; l++) number_pipe[0][l] <= 'x;
    for (int p = 0; p < 2; p++) begin
      if (ev_valid[p] && ev[p][`ATK_EV_KIND] == `ATK_EV_MSG)
        number_pipe[0][line_of(p)] <= first_reg[line_of(p)] + SEQ_W'(ev[p][`ATK_EV_INDEX]);
    end
    for (int s = 1; s < `ATK_SEQ_LAT; s++) number_pipe[s] <= number_pipe[s-1];
  end

  // ACCOUNTING
  // Every number of a session from its first expected one is delivered or
  // inside one hole, in increasing order, so a running count covers both.
  logic [SEQ_W:0] account_reg;
  logic hole_reg;
  logic [SEQ_W-1:0] hole_first_reg, hole_next_reg;
  logic change_reg;
  logic [SEQ_W-1:0] change_expected_reg;
  logic account_valid_reg;

  // a window loss past the heartbeat mark comes as two records, one after the other
  always_ff @(posedge clk) begin
    hole_reg <= dut.u_holes.u_records.hole && dut.u_holes.u_records.hole_lost;
    hole_first_reg <= dut.expected_reg;
    hole_next_reg <= (dut.u_holes.u_records.more && dut.u_holes.u_records.more_reason != `ATK_LR_SESSION)
        ? dut.u_holes.u_records.more_next : dut.u_holes.u_records.hole_next;
    change_reg <= dut.session_change;
    change_expected_reg <= dut.expected_next;
  end

  logic [SEQ_W:0] account_after_hole;
  always_comb begin
    account_after_hole = account_reg;
    if (hole_reg) account_after_hole = {1'b0, hole_next_reg};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      account_valid_reg <= 1'b0;
    end else begin
      if (account_valid_reg && hole_reg) assert ({1'b0, hole_first_reg} == account_reg);
      if (account_valid_reg && hole_reg) assert (hole_next_reg > hole_first_reg);
      for (int l = 0; l < 3; l++) begin
        if (vd_valid[l] && vd_data[l*2+:2] == `ATK_VD_DELIVER && account_valid_reg)
          assert ({1'b0, number_pipe[`ATK_SEQ_LAT-1][l]} == account_after_hole);
      end
      account_reg <= account_after_hole;
      for (int l = 0; l < 3; l++) begin
        if (vd_valid[l] && vd_data[l*2+:2] == `ATK_VD_DELIVER)
          account_reg <= {1'b0, number_pipe[`ATK_SEQ_LAT-1][l]} + 1'b1;
      end
      if (change_reg) begin
        account_valid_reg <= 1'b1;
        account_reg <= {1'b0, change_expected_reg};
      end
    end
  end

  logic [2:0] deliver_bits;
  always_comb begin
    for (int l = 0; l < 3; l++) deliver_bits[l] = vd_valid[l] && vd_data[l*2+:2] == `ATK_VD_DELIVER;
  end

  always_ff @(posedge clk) begin
    if (!rst) assert ((deliver_bits & (deliver_bits - 3'd1)) == 3'd0);
  end

  // REACHABILITY
  // The cover task shows that the depth of the proof reaches a hole opened by
  // a heartbeat and closed by each of its timeouts.
  logic [2:0] lost_reason;
  assign lost_reason = dut.u_holes.u_records.hole_reason;

  always_ff @(posedge clk) begin
    if (!rst) begin
      cover (dut.u_holes.u_records.hole && !dut.u_holes.u_records.hole_lost);
      cover (dut.u_holes.u_records.hole && dut.u_holes.u_records.hole_lost
             && lost_reason == `ATK_LR_TIMEOUT);
    end
  end

endmodule
