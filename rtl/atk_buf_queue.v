// Packet buffer queue manager: per-feed delivery lists and packet completion.
`include "atk_defs.vh"

module atk_buf_queue #(
    parameter integer NUM_PORTS = 8,
    parameter integer NUM_FEEDS = 32,
    parameter integer NUM_CELLS = 1024
) (
    input wire clk,
    input wire rst,

    // PACKET OUTCOMES
    input  wire [          NUM_FEEDS-1:0] s_po_valid,
    output wire [          NUM_FEEDS-1:0] s_po_ready,
    input  wire [NUM_FEEDS*`ATK_PO_W-1:0] s_po_data,

    // ABANDONED PACKETS FROM THE PORTS
    input wire [                  NUM_PORTS-1:0] s_abandon_valid,
    input wire [NUM_PORTS*$clog2(NUM_CELLS)-1:0] s_abandon_cell,
    input wire [      NUM_PORTS*`ATK_FEED_W-1:0] s_abandon_feed,
    input wire [        NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,

    // PAYLOAD COMPLETE
    input wire                         done_valid,
    input wire [$clog2(NUM_CELLS)-1:0] done_cell,
    // verilator lint_off UNUSEDSIGNAL
    // Upper feed bits are zero in the smaller builds.
    input wire [      `ATK_FEED_W-1:0] done_feed,
    // verilator lint_on UNUSEDSIGNAL
    input wire                         done_trunc,
    input wire [                  8:0] done_cells,

    // RESERVED CELLS OF EACH ADMITTED PACKET
    input wire                         size_wr_en,
    input wire [$clog2(NUM_CELLS)-1:0] size_wr_cell,
    input wire [                  8:0] size_wr_cells,

    // LIST HEAD REMOVAL BY THE LANES
    input  wire [            NUM_PORTS-1:0] pop_req,
    input  wire [NUM_PORTS*`ATK_FEED_W-1:0] pop_feed,
    input  wire [            NUM_PORTS-1:0] pop_discard,
    output wire [            NUM_PORTS-1:0] pop_grant,
    output reg  [            NUM_PORTS-1:0] pop_rsp_valid,
    output wire [            `ATK_PO_W-1:0] pop_rsp_data,
    output wire                             pop_rsp_trunc,
    output wire [          `ATK_FEED_W-1:0] pop_rsp_feed,

    output wire [NUM_FEEDS-1:0] head_ready,
    output wire [NUM_FEEDS-1:0] head_zero,
    output wire [NUM_PORTS-1:0] discard_ready,
    output wire [NUM_FEEDS*12-1:0] backlog,
    output wire [NUM_FEEDS-1:0] abandoned
);

  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam integer PORT_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer STREAM_W = 35;  // first, count, gap, recovered, truncated
  localparam integer NODE_W = STREAM_W + 9 + FEED_IW;
  localparam integer LANE_IW = PORT_IW;
  localparam integer COUNT_W = CELL_AW + 1;

  integer i;

  // OUTCOME INTAKE
  // Outcomes are refused in reset and for the cycle after it.
  reg alive_reg;

  always @(posedge clk) begin
    alive_reg <= ~rst;
  end

  wire [NUM_FEEDS-1:0] po_grant;
  wire                 po_any;
  reg  [  FEED_IW-1:0] po_index;

  always @* begin
    po_index = {FEED_IW{1'b0}};
    for (i = 0; i < NUM_FEEDS; i = i + 1) begin
      if (po_grant[i]) begin
        po_index = i[FEED_IW-1:0];
      end
    end
  end

  atk_rr_arb #(
      .N(NUM_FEEDS)
  ) po_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (s_po_valid & {NUM_FEEDS{alive_reg}}),
      .advance    (po_any),
      .grant      (po_grant),
      .grant_valid(po_any)
  );

  assign s_po_ready = po_grant & {NUM_FEEDS{alive_reg}};

  reg                  ap_valid_reg;
  reg  [  FEED_IW-1:0] ap_feed_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The line is not kept, and upper cell bits are zero in the smaller builds.
  reg  [`ATK_PO_W-1:0] ap_data_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [  CELL_AW-1:0] ap_cell = ap_data_reg[CELL_AW-1:0];
  wire [          8:0] ap_cells;
  wire                 ap_counted = (ap_data_reg[`ATK_PO_COUNT] != 16'd0);
  wire [  CELL_AW-1:0] po_cell = s_po_data[po_index*`ATK_PO_W+:CELL_AW];

  // ABANDONED PACKETS
  // A port names an abandoned packet by its head cell before it sends the
  // packet's END, so the mark is always in place when the outcome comes.
  reg  [NUM_CELLS-1:0] abandon_reg;
  reg  [NUM_CELLS-1:0] abandon_set;

  always @* begin
    abandon_set = {NUM_CELLS{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (s_abandon_valid[i]) begin
        abandon_set[s_abandon_cell[i*CELL_AW+:CELL_AW]] = 1'b1;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the lane field of the feed entry is read here.
  wire [  `ATK_FT_W-1:0] ap_entry = cfg_feed[ap_feed_reg*`ATK_FT_W+:`ATK_FT_W];
  wire [`ATK_LANE_W-1:0] ap_lane_field = ap_entry[`ATK_FT_LANE];
  // verilator lint_on UNUSEDSIGNAL
  wire [    LANE_IW-1:0] ap_lane = ap_lane_field[LANE_IW-1:0];
  wire                   ap_discard = abandon_reg[ap_cell];
  wire                   ap_list = ap_valid_reg & ~ap_discard;
  wire                   ap_drop = ap_valid_reg & ap_discard;

  // The size is read while the outcome is registered, ready for the append.
  atk_ram_1r1w #(
      .WIDTH(9),
      .DEPTH(NUM_CELLS)
  ) size_ram (
      .clk    (clk),
      .wr_en  (size_wr_en),
      .wr_addr(size_wr_cell),
      .wr_data(size_wr_cells),
      .rd_en  (po_any),
      .rd_addr(po_cell),
      .rd_data(ap_cells)
  );

  always @(posedge clk) begin
    if (rst) begin
      ap_valid_reg <= 1'b0;
      ap_feed_reg  <= {FEED_IW{1'b0}};
      ap_data_reg  <= {`ATK_PO_W{1'b0}};
    end else begin
      ap_valid_reg <= po_any;
      if (po_any) begin
        ap_feed_reg <= po_index;
        ap_data_reg <= s_po_data[po_index*`ATK_PO_W+:`ATK_PO_W];
      end
    end
  end

  // LIST STATE
  reg q_valid_reg[0:NUM_FEEDS-1];
  reg [CELL_AW-1:0] q_head_reg[0:NUM_FEEDS-1];
  reg [CELL_AW-1:0] q_tail_reg[0:NUM_FEEDS-1];
  reg q_hdone_reg[0:NUM_FEEDS-1];
  reg q_pending_reg[0:NUM_FEEDS-1];
  reg q_hzero_reg[0:NUM_FEEDS-1];  // head delivers nothing

  // Each lane has a discard list of its feeds' abandoned packets, which are
  // freed as soon as their payload has ended, whatever the streams do.
  reg d_valid_reg[0:NUM_PORTS-1];
  reg [CELL_AW-1:0] d_head_reg[0:NUM_PORTS-1];
  reg [CELL_AW-1:0] d_tail_reg[0:NUM_PORTS-1];
  reg d_hdone_reg[0:NUM_PORTS-1];
  reg d_pending_reg[0:NUM_PORTS-1];

  reg [NUM_CELLS-1:0] done_reg;
  reg [NUM_CELLS-1:0] trunc_reg;
  reg [NUM_CELLS-1:0] zero_reg;

  wire [NUM_FEEDS-1:0] q_single;  // the list holds one packet
  wire [NUM_PORTS-1:0] d_single;

  genvar g;
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_ready
      assign head_ready[g] = q_valid_reg[g] & q_hdone_reg[g] & ~q_pending_reg[g];
      assign head_zero[g]  = q_hzero_reg[g];
      assign q_single[g]   = (q_head_reg[g] == q_tail_reg[g]);
    end

    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_discard_ready
      assign discard_ready[g] = d_valid_reg[g] & d_hdone_reg[g] & ~d_pending_reg[g];
      assign d_single[g]      = (d_head_reg[g] == d_tail_reg[g]);
    end
  endgenerate

  // POP ARBITRATION
  wire [NUM_PORTS-1:0] pop_ok;
  wire [NUM_PORTS-1:0] pop_arb_grant;
  wire                 pop_any;
  reg  [  PORT_IW-1:0] pop_index;

  // A lane asks only for a ready head and keeps the feed out of its next
  // request until the response is in, so the request needs no check here.
  assign pop_ok = pop_req;

  always @* begin
    pop_index = {PORT_IW{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (pop_arb_grant[i]) begin
        pop_index = i[PORT_IW-1:0];
      end
    end
  end

  atk_rr_arb #(
      .N(NUM_PORTS)
  ) pop_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (pop_ok),
      .advance    (pop_any),
      .grant      (pop_arb_grant),
      .grant_valid(pop_any)
  );

  assign pop_grant = pop_arb_grant;

  wire [FEED_IW-1:0] pop_f = pop_feed[pop_index*`ATK_FEED_W+:FEED_IW];
  wire pop_d = pop_discard[pop_index];
  wire [CELL_AW-1:0] pop_cell = pop_d ? d_head_reg[pop_index] : q_head_reg[pop_f];
  wire pop_single = pop_d ? d_single[pop_index] : q_single[pop_f];

  // LIST RAMS
  wire [CELL_AW-1:0] next_rd_data;
  wire [NODE_W-1:0] node_rd_data;
  wire ap_tail_valid = ap_discard ? d_valid_reg[ap_lane] : q_valid_reg[ap_feed_reg];
  wire [CELL_AW-1:0] ap_tail = ap_discard ? d_tail_reg[ap_lane] : q_tail_reg[ap_feed_reg];

  atk_ram_1r1w #(
      .WIDTH(CELL_AW),
      .DEPTH(NUM_CELLS)
  ) next_ram (
      .clk    (clk),
      .wr_en  (ap_valid_reg & ap_tail_valid),
      .wr_addr(ap_tail),
      .wr_data(ap_cell),
      .rd_en  (pop_any),
      .rd_addr(pop_cell),
      .rd_data(next_rd_data)
  );

  atk_ram_1r1w #(
      .WIDTH(NODE_W),
      .DEPTH(NUM_CELLS)
  ) node_ram (
      .clk(clk),
      .wr_en(ap_valid_reg),
      .wr_addr(ap_cell),
      .wr_data({
        ap_feed_reg,
        ap_cells,
        ap_data_reg[`ATK_PO_TRUNC],
        ap_data_reg[`ATK_PO_RECOVERED],
        ap_data_reg[`ATK_PO_GAP],
        ap_data_reg[`ATK_PO_COUNT],
        ap_data_reg[`ATK_PO_FIRST]
      }),
      .rd_en(pop_any),
      .rd_addr(pop_cell),
      .rd_data(node_rd_data)
  );

  // POP RESPONSE
  reg               rs_pop_reg;  // a head was taken last cycle
  reg               rs_valid_reg;  // head update pending
  reg               rs_drop_reg;  // taken from a discard list
  reg [FEED_IW-1:0] rs_feed_reg;
  reg [LANE_IW-1:0] rs_lane_reg;
  reg [CELL_AW-1:0] rs_cell_reg;

  always @(posedge clk) begin
    if (rst) begin
      pop_rsp_valid <= {NUM_PORTS{1'b0}};
      rs_pop_reg    <= 1'b0;
      rs_valid_reg  <= 1'b0;
      rs_drop_reg   <= 1'b0;
      rs_feed_reg   <= {FEED_IW{1'b0}};
      rs_lane_reg   <= {LANE_IW{1'b0}};
      rs_cell_reg   <= {CELL_AW{1'b0}};
    end else begin
      pop_rsp_valid <= pop_arb_grant & {NUM_PORTS{pop_any}};
      rs_pop_reg    <= pop_any;
      rs_valid_reg  <= pop_any & ~pop_single;
      if (pop_any) begin
        rs_drop_reg <= pop_d;
        rs_feed_reg <= pop_f;
        rs_lane_reg <= pop_index;
        rs_cell_reg <= pop_cell;
      end
    end
  end

  wire [        8:0] rs_cells = node_rd_data[STREAM_W+:9];
  wire [FEED_IW-1:0] rs_node_feed = node_rd_data[STREAM_W+9+:FEED_IW];
  wire               rs_dropped = rs_pop_reg & rs_drop_reg;

  assign pop_rsp_feed  = {{(`ATK_FEED_W - FEED_IW) {1'b0}}, rs_node_feed};

  // The truncation flag is read with the registered cell, beside the node.
  assign pop_rsp_trunc = trunc_reg[rs_cell_reg];

  // The response keeps the outcome layout. Fields the lanes do not read are zero.
  reg [`ATK_PO_W-1:0] rsp_word;

  always @* begin
    rsp_word                    = {`ATK_PO_W{1'b0}};
    rsp_word[CELL_AW-1:0]       = rs_cell_reg;
    rsp_word[`ATK_PO_FIRST]     = node_rd_data[15:0];
    rsp_word[`ATK_PO_COUNT]     = node_rd_data[31:16];
    rsp_word[`ATK_PO_GAP]       = node_rd_data[32];
    rsp_word[`ATK_PO_RECOVERED] = node_rd_data[33];
    rsp_word[`ATK_PO_TRUNC]     = node_rd_data[34];
  end

  assign pop_rsp_data = rsp_word;

  // COMPLETION LOOKUPS
  wire ap_done = done_reg[ap_cell] | (done_valid & (done_cell == ap_cell));
  wire rs_done = done_reg[next_rd_data] | (done_valid & (done_cell == next_rd_data));

  generate
    for (g = 0; g < NUM_CELLS; g = g + 1) begin : g_done
      always @(posedge clk) begin
        if (rst) begin
          done_reg[g] <= 1'b0;
        end else if (done_valid && done_cell == g) begin
          done_reg[g] <= 1'b1;
        end else if (rs_pop_reg && rs_cell_reg == g) begin
          done_reg[g] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (done_valid && done_cell == g) begin
          trunc_reg[g] <= done_trunc;
        end
        if (ap_valid_reg && ap_cell == g) begin
          zero_reg[g] <= ~ap_counted;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          abandon_reg[g] <= 1'b0;
        end else if (abandon_set[g]) begin
          abandon_reg[g] <= 1'b1;
        end else if (rs_dropped && rs_cell_reg == g) begin
          abandon_reg[g] <= 1'b0;
        end
      end
    end
  endgenerate

  // LIST UPDATE
  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_list
      wire pop_here = pop_any & ~pop_d & (pop_f == g);
      wire resolve_here = rs_valid_reg & ~rs_drop_reg & (rs_feed_reg == g);
      wire append_here = ap_list & (ap_feed_reg == g);
      wire done_here = done_valid & (done_feed[FEED_IW-1:0] == g) & q_valid_reg[g] &
          ~q_pending_reg[g] & (q_head_reg[g] == done_cell);
      wire empty_after_pop = ~q_valid_reg[g] | (pop_here & pop_single);

      always @(posedge clk) begin
        if (rst) begin
          q_valid_reg[g]   <= 1'b0;
          q_head_reg[g]    <= {CELL_AW{1'b0}};
          q_tail_reg[g]    <= {CELL_AW{1'b0}};
          q_hdone_reg[g]   <= 1'b0;
          q_pending_reg[g] <= 1'b0;
          q_hzero_reg[g]   <= 1'b0;
        end else begin
          if (done_here) begin
            q_hdone_reg[g] <= 1'b1;
          end

          if (pop_here) begin
            if (pop_single) begin
              q_valid_reg[g] <= 1'b0;
            end else begin
              q_pending_reg[g] <= 1'b1;
              q_hdone_reg[g]   <= 1'b0;
            end
          end

          if (resolve_here) begin
            q_head_reg[g]    <= next_rd_data;
            q_pending_reg[g] <= 1'b0;
            q_hdone_reg[g]   <= rs_done;
            q_hzero_reg[g]   <= zero_reg[next_rd_data];
          end

          if (append_here) begin
            q_tail_reg[g] <= ap_cell;
            if (empty_after_pop) begin
              q_valid_reg[g] <= 1'b1;
              q_head_reg[g]  <= ap_cell;
              q_hdone_reg[g] <= ap_done;
              q_hzero_reg[g] <= ~ap_counted;
            end
          end
        end
      end
    end
  endgenerate

  // DISCARD LIST UPDATE
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_discard
      wire pop_here = pop_any & pop_d & (pop_index == g);
      wire resolve_here = rs_valid_reg & rs_drop_reg & (rs_lane_reg == g);
      wire append_here = ap_drop & (ap_lane == g);
      wire done_here = done_valid & d_valid_reg[g] & ~d_pending_reg[g] &
          (d_head_reg[g] == done_cell);
      wire empty_after_pop = ~d_valid_reg[g] | (pop_here & pop_single);

      always @(posedge clk) begin
        if (rst) begin
          d_valid_reg[g]   <= 1'b0;
          d_head_reg[g]    <= {CELL_AW{1'b0}};
          d_tail_reg[g]    <= {CELL_AW{1'b0}};
          d_hdone_reg[g]   <= 1'b0;
          d_pending_reg[g] <= 1'b0;
        end else begin
          if (done_here) begin
            d_hdone_reg[g] <= 1'b1;
          end

          if (pop_here) begin
            if (pop_single) begin
              d_valid_reg[g] <= 1'b0;
            end else begin
              d_pending_reg[g] <= 1'b1;
              d_hdone_reg[g]   <= 1'b0;
            end
          end

          if (resolve_here) begin
            d_head_reg[g]    <= next_rd_data;
            d_pending_reg[g] <= 1'b0;
            d_hdone_reg[g]   <= rs_done;
          end

          if (append_here) begin
            d_tail_reg[g] <= ap_cell;
            if (empty_after_pop) begin
              d_valid_reg[g] <= 1'b1;
              d_head_reg[g]  <= ap_cell;
              d_hdone_reg[g] <= ap_done;
            end
          end
        end
      end
    end
  endgenerate

  // ABANDONED PACKETS PER FEED
  // A feed's count rises with each port's mark and falls when its packet is
  // taken off a discard list. The lane's walker covers the packet after that.
  reg [COUNT_W-1:0] abandon_count_reg[0:NUM_FEEDS-1];

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_abandon_count
      reg [COUNT_W-1:0] marks;

      always @* begin
        marks = {COUNT_W{1'b0}};
        for (i = 0; i < NUM_PORTS; i = i + 1) begin
          if (s_abandon_valid[i] && s_abandon_feed[i*`ATK_FEED_W+:FEED_IW] == g) begin
            marks = marks + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          abandon_count_reg[g] <= {COUNT_W{1'b0}};
        end else begin
          abandon_count_reg[g] <= abandon_count_reg[g] + marks -
              {{(COUNT_W - 1) {1'b0}}, rs_dropped & (rs_node_feed == g)};
        end
      end

      assign abandoned[g] = (abandon_count_reg[g] != {COUNT_W{1'b0}});
    end
  endgenerate

  // OUTPUT BACKLOG
  // Cells of complete packets that still wait on their list. A packet is counted
  // at the later of its outcome and its payload end. Packets of count 0 are
  // counted too, because a stalled stream holds them behind its head.
  reg [NUM_CELLS-1:0] waiting_reg;  // outcome in, payload not yet done
  reg [         11:0] backlog_reg                                      [0:NUM_FEEDS-1];

  generate
    for (g = 0; g < NUM_CELLS; g = g + 1) begin : g_waiting
      always @(posedge clk) begin
        if (rst) begin
          waiting_reg[g] <= 1'b0;
        end else if (done_valid && done_cell == g) begin
          waiting_reg[g] <= 1'b0;
        end else if (ap_list && ap_cell == g) begin
          waiting_reg[g] <= ~ap_done;
        end
      end
    end
  endgenerate

  // The additions are registered first, which takes the completion lookups
  // off the adders. A popped packet leaves the backlog in the cycle after its
  // pop, so a lane's next request for the feed already sees it gone.
  reg               ba_valid_reg;
  reg [FEED_IW-1:0] ba_feed_reg;
  reg [        8:0] ba_cells_reg;
  reg               bd_valid_reg;
  reg [FEED_IW-1:0] bd_feed_reg;
  reg [        8:0] bd_cells_reg;

  always @(posedge clk) begin
    if (rst) begin
      ba_valid_reg <= 1'b0;
      ba_feed_reg  <= {FEED_IW{1'b0}};
      ba_cells_reg <= 9'd0;
      bd_valid_reg <= 1'b0;
      bd_feed_reg  <= {FEED_IW{1'b0}};
      bd_cells_reg <= 9'd0;
    end else begin
      ba_valid_reg <= ap_list & ap_done;
      ba_feed_reg  <= ap_feed_reg;
      ba_cells_reg <= ap_cells;
      bd_valid_reg <= done_valid & waiting_reg[done_cell];
      bd_feed_reg  <= done_feed[FEED_IW-1:0];
      bd_cells_reg <= done_cells;
    end
  end

  generate
    for (g = 0; g < NUM_FEEDS; g = g + 1) begin : g_backlog
      wire add_append = ba_valid_reg & (ba_feed_reg == g);
      wire add_done = bd_valid_reg & (bd_feed_reg == g);
      wire remove = rs_pop_reg & ~rs_drop_reg & (rs_feed_reg == g);

      always @(posedge clk) begin
        if (rst) begin
          backlog_reg[g] <= 12'd0;
        end else begin
          backlog_reg[g] <= backlog_reg[g] + (add_append ? {3'b0, ba_cells_reg} : 12'd0) +
              (add_done ? {3'b0, bd_cells_reg} : 12'd0) -
              (remove ? {3'b0, rs_cells} : 12'd0);
        end
      end

      assign backlog[g*12+:12] = backlog_reg[g];
    end
  endgenerate

endmodule
