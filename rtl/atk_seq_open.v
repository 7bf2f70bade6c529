// Open packet of one line: context and keys of its messages and END, and its cut at the drain end.
`include "atk_seq_defs.vh"

module atk_seq_open (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    feed_enable,
    input  wire [   `ATK_TQ_W-1:0] now_tq,       // block time of the cycle after the port cycle
    input  wire                    cur_ctx,
    input  wire                    old_flush,    // the old session's drain has ended
    // event of the line, a cycle after the port
    input  wire                    ev_valid,
    input  wire [   `ATK_EV_W-1:0] ev_data,
    input  wire                    ev_abandon,
    // class of the cycle's start
    input  wire                    class_ctx,
    input  wire                    class_drop,
    input  wire                    class_far,
    input  wire [`ATK_SEQ_KEY_W-1:0] class_key,
    // messages and ends, two cycles after the port
    output reg                     msg_valid,
    output reg                     msg_ctx,
    output reg                     msg_drop,     // packet dropped or cut
    output reg                     msg_far,      // packet far below E
    output reg  [`ATK_SEQ_KEY_W-1:0] msg_key,
    output reg                     end_valid,
    // close of the packet, four cycles after the port, without its received flag
    output reg                     close_valid,
    output reg  [  `ATK_SQE_W-1:0] close_data
);

  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer KEY_W = `ATK_SEQ_KEY_W;

  wire [1:0] kind = ev_data[`ATK_EV_KIND];
  wire is_pkt = ev_valid && kind == `ATK_EV_PKT && !ev_data[`ATK_EV_HEARTBEAT];
  wire is_msg = ev_valid && kind == `ATK_EV_MSG;
  wire is_end = ev_valid && kind == `ATK_EV_END;

  // OPEN PACKET
  reg open_reg;
  reg open_ctx_reg;
  reg open_drop_reg;
  reg open_cut_reg;
  reg open_far_reg;
  reg [KEY_W-1:0] open_key_reg;
  reg [CNT_W-1:0] open_seen_reg;  // messages so far

  // The drain end cuts an old-session packet at its messages so far. An END
  // of the same cycle comes first, so its packet is not cut.
  wire cut = open_reg && !open_drop_reg && open_ctx_reg != cur_ctx && old_flush && !is_end;

  always @(posedge clk) begin
    if (rst) open_reg <= 1'b0;
    else if (is_pkt) open_reg <= 1'b1;
    else if (is_end) open_reg <= 1'b0;

    // A disable abandons the open packet, and its messages keep DROP to its END.
    if (is_pkt) begin
      open_ctx_reg  <= class_ctx;
      open_drop_reg <= class_drop || ev_abandon;
      open_far_reg  <= class_far;
      open_key_reg  <= class_key;
      open_seen_reg <= {CNT_W{1'b0}};
      open_cut_reg  <= 1'b0;
    end else begin
      if (!feed_enable) open_drop_reg <= 1'b1;
      if (cut) begin
        open_drop_reg <= 1'b1;
        open_cut_reg  <= 1'b1;
      end
      if (is_msg) open_seen_reg <= open_seen_reg + 1'b1;
    end
  end

  // EVENTS
  wire [CNT_W-1:0] end_messages = cut ? open_seen_reg : ev_data[`ATK_EV_INDEX];

  always @(posedge clk) begin
    if (rst) begin
      msg_valid <= 1'b0;
      end_valid <= 1'b0;
    end else begin
      msg_valid <= is_msg;
      end_valid <= (is_end && !open_cut_reg) || cut;
    end
    msg_ctx   <= open_ctx_reg;
    msg_drop  <= open_drop_reg || cut || !feed_enable;
    msg_far   <= open_far_reg;
    msg_key   <= open_key_reg + {{(KEY_W - CNT_W) {1'b0}}, ev_data[`ATK_EV_INDEX]};
  end

  // CLOSE
  // A cut is no truncation, because the payload is stored whole. The close
  // waits for the verdict stage's received flag, two cycles after the END
  // reaches the cursors.
  localparam integer CLOSE_STAGES = 3;

  reg [`ATK_SQE_W-1:0] close_stage;
  reg [CLOSE_STAGES-2:0] close_wait_reg;
  reg [`ATK_SQE_W-1:0] close_wait_data[0:CLOSE_STAGES-2];

  always @(*) begin
    close_stage = {`ATK_SQE_W{1'b0}};
    close_stage[`ATK_SQE_CTX] = open_ctx_reg;
    close_stage[`ATK_SQE_TRUNC] = !cut && ev_data[`ATK_EV_TRUNC];
    close_stage[`ATK_SQE_CUT] = cut;
    close_stage[`ATK_SQE_LATE] = is_end && open_cut_reg;
    close_stage[`ATK_SQE_COUNT] = end_messages;
    close_stage[`ATK_SQE_LAST] = open_key_reg + {{(KEY_W - CNT_W) {1'b0}}, end_messages} - 1'b1;
    close_stage[`ATK_SQE_TQ] = now_tq;
    close_stage[`ATK_SQE_FIRST] = open_key_reg;
  end

  always @(posedge clk) begin : closes
    integer stage;
    if (rst) begin
      close_wait_reg <= {(CLOSE_STAGES - 1) {1'b0}};
      close_valid <= 1'b0;
    end else begin
      close_wait_reg[0] <= is_end || cut;
      for (stage = 1; stage < CLOSE_STAGES - 1; stage = stage + 1) begin
        close_wait_reg[stage] <= close_wait_reg[stage-1];
      end
      close_valid <= close_wait_reg[CLOSE_STAGES-2];
    end
    close_wait_data[0] <= close_stage;
    for (stage = 1; stage < CLOSE_STAGES - 1; stage = stage + 1) begin
      close_wait_data[stage] <= close_wait_data[stage-1];
    end
    close_data <= close_wait_data[CLOSE_STAGES-2];
  end

endmodule
