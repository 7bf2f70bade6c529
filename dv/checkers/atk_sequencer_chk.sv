`include "atk_defs.vh"

module atk_sequencer_chk #(
    parameter int INDEX_DEPTH = 80
) (
    input logic                 clk,
    input logic                 rst,
    input logic [`ATK_FT_W-1:0] cfg_reg,
    // events at the line stage and at the decoded stage
    input logic [          2:0] ev_valid,
    input logic [        710:0] ev_data,
    input logic [          2:0] pkt_valid,
    input logic [          2:0] pkt_drop,
    input logic [          2:0] pkt_ctx,
    input logic [         98:0] pkt_key,
    input logic [         29:0] pkt_cell,
    input logic [          2:0] msg_valid,
    input logic [          2:0] msg_ctx,
    input logic [         98:0] msg_key,
    input logic                 init_valid,
    input logic                 init_ctx,
    // outputs
    input logic [          2:0] m_vd_valid,
    input logic [          5:0] m_vd_data,
    input logic                 m_po_valid,
    input logic                 m_po_ready,
    input logic [`ATK_PO_W-1:0] m_po_data,
    // losses and releases
    input logic                 loss_now,
    input logic                 loss_now_ctx,
    input logic [         32:0] loss_now_to,
    input logic [         65:0] expected_key,
    input logic                 front_ctx,
    // bounds
    input logic [          6:0] held_count,
    input logic                 list_full,
    input logic [          2:0] list_make,
    input logic                 rec_drop_full
);

  localparam int K_W = 33;

  // VERDICT LATENCY
  // A MSG taken at the line stage gets its verdict three cycles later, which
  // is ATK_SEQ_LAT after the port.
  logic [2:0] msg_taken;
  always_comb begin
    for (int line = 0; line < 3; line++)
    msg_taken[line] = ev_valid[line] && ev_data[line*`ATK_EV_W+:2] == `ATK_EV_MSG;
  end

  a_verdict_latency :
  assert property (@(posedge clk) disable iff (rst) m_vd_valid == $past(
      msg_taken, `ATK_SEQ_LAT - 1
  ))
  else $error("verdict not ATK_SEQ_LAT cycles after its message");

  // OUTCOME HANDSHAKE
  a_po_hold :
  assert property (@(posedge clk) disable iff (rst) m_po_valid && !m_po_ready |=> m_po_valid)
  else $error("outcome withdrawn before it was taken");

  a_po_stable :
  assert property (@(posedge clk) disable iff (rst) m_po_valid && !m_po_ready |=> $stable(
      m_po_data
  ))
  else $error("outcome changed before it was taken");

  // BOUNDS
  a_window :
  assert property (@(posedge clk) disable iff (rst) held_count <= cfg_reg[`ATK_FT_WINDOW] + 7'd1)
  else $error("held packets %0d past the window", held_count);

  a_list_room :
  assert property (@(posedge clk) disable iff (rst) |list_make |-> !list_full)
  else $error("coverage list without a spare slot");

  a_drop_queue :
  assert property (@(posedge clk) disable iff (rst) !rec_drop_full)
  else $error("reorder-drop record lost to a full queue");

  // NUMBERS
  // Numbers are tracked as keys of a context and its set-up count. A number
  // is joined (DELIVER or HELD on A or B) at most once; a streamed run starts
  // above the previous one; no number is both streamed and lost or lost
  // twice.
  int epoch  [2];
  bit joined [string];
  bit settled[string];  // streamed or lost
  typedef struct {
    int epoch;
    bit ctx;
    logic [K_W-1:0] key;
  } packet_t;
  packet_t cells[int];
  logic [K_W-1:0] stream_end[2];
  bit stream_seen[2];
  bit joined_twice;
  bit settled_twice;
  bit stream_back;

  function automatic string name_of(bit ctx, int era, logic [K_W-1:0] key);
    return $sformatf("%0d.%0d.%0h", ctx, era, key);
  endfunction

  logic [2:0] msg_ctx_d1, msg_ctx_d2;
  logic [98:0] msg_key_d1, msg_key_d2;

  always_ff @(posedge clk) begin
    msg_ctx_d1 <= msg_ctx;
    msg_ctx_d2 <= msg_ctx_d1;
    msg_key_d1 <= msg_key;
    msg_key_d2 <= msg_key_d1;
  end

  always_ff @(posedge clk) begin
    joined_twice  <= 1'b0;
    settled_twice <= 1'b0;
    stream_back   <= 1'b0;
    if (rst) begin
      joined.delete();
      settled.delete();
      cells.delete();
      epoch[0] <= 0;
      epoch[1] <= 0;
      stream_seen[0] <= 1'b0;
      stream_seen[1] <= 1'b0;
    end else begin
      if (init_valid) begin
        epoch[init_ctx] <= epoch[init_ctx] + 1;
        stream_seen[init_ctx] <= 1'b0;
      end
      for (int line = 0; line < 3; line++) begin
        if (pkt_valid[line] && !pkt_drop[line]) begin
          packet_t item;
          item.epoch = epoch[pkt_ctx[line]];
          item.ctx = pkt_ctx[line];
          item.key = pkt_key[line*K_W+:K_W];
          cells[pkt_cell[line*10+:10]] = item;
        end
      end
      for (int line = 0; line < 2; line++) begin
        if (m_vd_valid[line] && (m_vd_data[line*2+:2] == `ATK_VD_DELIVER ||
                                 m_vd_data[line*2+:2] == `ATK_VD_HELD)) begin
          automatic string number = name_of(
              msg_ctx_d2[line], epoch[msg_ctx_d2[line]], msg_key_d2[line*K_W+:K_W]
          );
          if (joined.exists(number)) joined_twice <= 1'b1;
          joined[number] = 1'b1;
        end
      end
      if (loss_now) begin
        automatic logic [K_W-1:0] key = expected_key[loss_now_ctx*K_W+:K_W];
        while (key != loss_now_to) begin
          automatic string number = name_of(loss_now_ctx, epoch[loss_now_ctx], key);
          if (settled.exists(number)) settled_twice <= 1'b1;
          settled[number] = 1'b1;
          key = key + 1'b1;
          if (key - expected_key[loss_now_ctx*K_W+:K_W] > 33'd4096) break;
        end
      end
      if (m_po_valid && m_po_ready && m_po_data[`ATK_PO_COUNT] != 0 && cells.exists(
              int'(m_po_data[`ATK_PO_CELL])
          )) begin
        automatic packet_t item = cells[int'(m_po_data[`ATK_PO_CELL])];
        automatic logic [K_W-1:0] start = item.key + K_W'(m_po_data[`ATK_PO_FIRST]);
        automatic logic [K_W-1:0] last = start + K_W'(m_po_data[`ATK_PO_COUNT]) - 1'b1;
        automatic logic [K_W-1:0] difference = start - stream_end[item.ctx];
        if (item.epoch == epoch[item.ctx]) begin
          if (stream_seen[item.ctx] && (difference[K_W-1] || difference == 0)) stream_back <= 1'b1;
          stream_seen[item.ctx] <= 1'b1;
          stream_end[item.ctx]  <= last;
          for (logic [K_W-1:0] key = start; key != last + 1'b1; key++) begin
            automatic string number = name_of(item.ctx, item.epoch, key);
            if (settled.exists(number)) settled_twice <= 1'b1;
            settled[number] = 1'b1;
          end
        end
      end
    end
  end

  a_joined_once :
  assert property (@(posedge clk) disable iff (rst) !joined_twice)
  else $error("a number joined twice");

  a_settled_once :
  assert property (@(posedge clk) disable iff (rst) !settled_twice)
  else $error("a number streamed or lost twice");

  a_stream_order :
  assert property (@(posedge clk) disable iff (rst) !stream_back)
  else $error("a streamed run not above the previous one");

  // the front context is the one whose numbers the release step moves
  a_loss_front :
  assert property (@(posedge clk) disable iff (rst) loss_now |-> loss_now_ctx == front_ctx)
  else $error("loss outside the front context");

endmodule

bind atk_sequencer atk_sequencer_chk #(
    .INDEX_DEPTH(INDEX_DEPTH)
) u_atk_sequencer_chk (
    .clk          (clk),
    .rst          (rst),
    .cfg_reg      (cfg_reg),
    .ev_valid     (ev_valid),
    .ev_data      (ev_data),
    .pkt_valid    (pkt_valid),
    .pkt_drop     (pkt_drop),
    .pkt_ctx      (pkt_ctx),
    .pkt_key      (pkt_key),
    .pkt_cell     (pkt_cell),
    .msg_valid    (msg_valid),
    .msg_ctx      (msg_ctx),
    .msg_key      (msg_key),
    .init_valid   (init_valid),
    .init_ctx     (init_ctx),
    .m_vd_valid   (m_vd_valid),
    .m_vd_data    (m_vd_data),
    .m_po_valid   (m_po_valid),
    .m_po_ready   (m_po_ready),
    .m_po_data    (m_po_data),
    .loss_now     (loss_now),
    .loss_now_ctx (loss_now_ctx),
    .loss_now_to  (loss_now_to),
    .expected_key (expected_key),
    .front_ctx    (front_ctx),
    .held_count   (held_count),
    .list_full    (list_full),
    .list_make    (make_valid),
    .rec_drop_full(u_reorder.u_records.drop_count_reg == 4'd8 && |reorder_drop)
);
