// Packet buffer writer for one port: stages payload and writes stripes on its bank slots.
`include "atk_defs.vh"

module atk_buf_writer #(
    parameter integer PORT          = 0,
    parameter integer DATA_W        = 128,
    parameter integer NUM_CELLS     = 1024,
    parameter integer NUM_BUF_BANKS = 16
) (
    input wire clk,
    input wire rst,

    input wire [$clog2(NUM_BUF_BANKS)-1:0] tslot,

    // ADMITTED PACKETS
    input  wire                         adm_valid,
    input  wire [$clog2(NUM_CELLS)-1:0] adm_cell,
    input  wire [                  8:0] adm_cells,
    input  wire [      `ATK_FEED_W-1:0] adm_feed,
    input  wire [     `ATK_CNT16_W-1:0] adm_bytes,
    output wire                         adm_room,

    // PAYLOAD
    input  wire                s_pl_valid,
    output wire                s_pl_ready,
    input  wire [  DATA_W-1:0] s_pl_data,
    input  wire [DATA_W/8-1:0] s_pl_keep,
    input  wire                s_pl_last,

    // FOLLOW-ON CELLS
    output wire                         alloc_req,
    input  wire                         alloc_grant,
    input  wire [$clog2(NUM_CELLS)-1:0] alloc_cell,

    // BANK WRITE ON THIS WRITER'S SLOT
    output wire                                                        bank_en,
    output wire [$clog2(NUM_CELLS*(256/(DATA_W/8))/NUM_BUF_BANKS)-1:0] bank_addr,
    output wire [                                          DATA_W-1:0] bank_data,

    // LINK RECORDS
    output wire m_link_valid,
    input wire m_link_ready,
    output wire [3*$clog2(
NUM_CELLS
)+(256/(DATA_W/8)/NUM_BUF_BANKS)*$clog2(
NUM_BUF_BANKS
)+32:0] m_link_data
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BB_W = $clog2(BEAT_BYTES);
  localparam integer NB_W = BB_W + 1;
  localparam integer CELL_BEATS = 256 / BEAT_BYTES;
  localparam integer BEAT_W = $clog2(CELL_BEATS);
  localparam integer ROT_W = $clog2(NUM_BUF_BANKS);
  localparam integer CELL_STRIPES = CELL_BEATS / NUM_BUF_BANKS;
  localparam integer STRIPE_W = (CELL_STRIPES > 1) ? $clog2(CELL_STRIPES) : 1;
  localparam integer CELL_AW = $clog2(NUM_CELLS);
  localparam integer BANK_AW = $clog2(NUM_CELLS * CELL_STRIPES);
  localparam integer ROTS_W = CELL_STRIPES * ROT_W;
  localparam integer STAGE_DEPTH = 2 * NUM_BUF_BANKS;
  localparam integer SP_W = $clog2(STAGE_DEPTH);
  localparam integer SC_W = $clog2(STAGE_DEPTH + 1);
  localparam integer REC_W = 3 * CELL_AW + ROTS_W + 33;
  localparam integer ADM_DEPTH = 4;
  localparam integer ADM_W = CELL_AW + 9 + `ATK_FEED_W + `ATK_CNT16_W;

  localparam [SP_W-1:0] STAGE_LAST = {SP_W{1'b1}};
  localparam [SC_W-1:0] STAGE_FULL = STAGE_DEPTH[SC_W-1:0];
  localparam [SC_W-1:0] STRIPE_BEATS = NUM_BUF_BANKS[SC_W-1:0];
  localparam [BEAT_W-1:0] CELL_LAST_BEAT = {BEAT_W{1'b1}};
  localparam [ROT_W-1:0] PORT_SLOT = PORT[ROT_W-1:0];

  integer             i;

  // ADMITTED PACKET QUEUE
  reg     [ADM_W-1:0] adm_entry_reg               [0:ADM_DEPTH-1];
  reg     [      2:0] adm_count_reg;
  wire    [ADM_W-1:0] adm_head = adm_entry_reg[0];

  assign adm_room = (adm_count_reg < 3'd2);

  // CURRENT PACKET
  reg                     ctx_valid_reg;
  reg  [     CELL_AW-1:0] ctx_head_reg;
  reg  [     CELL_AW-1:0] ctx_cell_reg;
  reg  [             8:0] ctx_cells_reg;  // reserved
  reg  [             8:0] ctx_used_reg;  // taken so far, current cell included
  reg  [ `ATK_FEED_W-1:0] ctx_feed_reg;
  reg  [`ATK_CNT16_W-1:0] ctx_bytes_reg;
  reg  [      BEAT_W-1:0] ctx_beat_reg;
  reg  [      ROTS_W-1:0] ctx_rots_reg;
  reg                     need_cell_reg;
  reg  [     CELL_AW-1:0] prev_cell_reg;
  reg  [      ROTS_W-1:0] prev_rots_reg;
  reg                     run_reg;

  wire                    ctx_load = ~ctx_valid_reg & (adm_count_reg != 3'd0);

  // STAGING BUFFER
  reg  [        SP_W-1:0] st_wr_ptr_reg;
  reg  [        SP_W-1:0] st_rd_ptr_reg;
  reg  [        SC_W-1:0] st_count_reg;
  reg  [        SC_W-1:0] st_lasts_reg;
  reg                     st_last_reg                                          [0:STAGE_DEPTH-1];
  reg  [        NB_W-1:0] st_nbytes_reg                                        [0:STAGE_DEPTH-1];
  wire [      DATA_W-1:0] st_rd_data;

  wire                    st_push = s_pl_valid & s_pl_ready;

  // Held low in reset and for the cycle after it.
  reg                     alive_reg;

  always @(posedge clk) begin
    alive_reg <= ~rst;
  end

  assign s_pl_ready = alive_reg & (st_count_reg != STAGE_FULL);

  reg [NB_W-1:0] keep_bytes;

  always @* begin
    keep_bytes = {NB_W{1'b0}};
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      keep_bytes = keep_bytes + {{(NB_W - 1) {1'b0}}, s_pl_keep[i]};
    end
  end

  // RUN CONTROL
  wire link_room;
  wire run_start = ctx_valid_reg & ~need_cell_reg & ~run_reg &
      ((st_count_reg >= STRIPE_BEATS) | (st_lasts_reg != {SC_W{1'b0}})) & link_room;
  wire issue = run_reg | run_start;

  wire issue_last = st_last_reg[st_rd_ptr_reg];
  wire [NB_W-1:0] issue_nbytes = st_nbytes_reg[st_rd_ptr_reg];
  wire [ROT_W-1:0] beat_lane = ctx_beat_reg[ROT_W-1:0];
  wire stripe_first = (beat_lane == {ROT_W{1'b0}});
  wire stripe_end = (beat_lane == {ROT_W{1'b1}});
  wire cell_end = (ctx_beat_reg == CELL_LAST_BEAT);
  wire [ROT_W-1:0] write_bank = tslot + PORT_SLOT + 1'b1;

  reg [STRIPE_W-1:0] stripe_index;
  reg [ROTS_W-1:0] rots_now;

  always @* begin
    stripe_index = {STRIPE_W{1'b0}};
    if (CELL_STRIPES > 1) begin
      stripe_index = ctx_beat_reg[BEAT_W-1-:STRIPE_W];
    end
    rots_now = ctx_rots_reg;
    if (stripe_first) begin
      rots_now[stripe_index*ROT_W+:ROT_W] = write_bank;
    end
  end

  // Bytes held by the final cell and in the whole packet.
  wire [8:0] final_cell_bytes = {{(9 - BEAT_W - BB_W) {1'b0}}, ctx_beat_reg, {BB_W{1'b0}}} +
      {{(9 - NB_W) {1'b0}}, issue_nbytes};
  wire [7:0] final_bytes_m1 = final_cell_bytes[7:0] - 8'd1;
  wire [16:0] received_bytes = {ctx_used_reg - 9'd1, 8'd0} + {8'd0, final_cell_bytes};
  wire final_trunc = (received_bytes < {1'b0, ctx_bytes_reg});
  wire [8:0] final_unused = ctx_cells_reg - ctx_used_reg;

  // LINK RECORDS
  wire [REC_W-1:0] final_record = {
    ctx_cells_reg,
    ctx_feed_reg,
    final_unused,
    final_trunc,
    ctx_head_reg,
    rots_now,
    final_bytes_m1,
    1'b1,
    {CELL_AW{1'b0}},
    ctx_cell_reg
  };
  wire [REC_W-1:0] chain_record = {
    ctx_cells_reg,
    ctx_feed_reg,
    9'd0,
    1'b0,
    ctx_head_reg,
    prev_rots_reg,
    8'hff,
    1'b0,
    alloc_cell,
    prev_cell_reg
  };

  wire final_push = issue & issue_last;
  wire link_push = final_push | alloc_grant;

  // verilator lint_off PINCONNECTEMPTY
  // The record queue is never read by occupancy, only by s_ready.
  atk_fifo #(
      .WIDTH(REC_W),
      .DEPTH(4)
  ) link_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(link_push),
      .s_ready(link_room),
      .s_data (alloc_grant ? chain_record : final_record),
      .m_valid(m_link_valid),
      .m_ready(m_link_ready),
      .m_data (m_link_data),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign alloc_req = ctx_valid_reg & need_cell_reg & link_room;

  // STAGING RAM
  atk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(STAGE_DEPTH)
  ) stage_ram (
      .clk    (clk),
      .wr_en  (st_push),
      .wr_addr(st_wr_ptr_reg),
      .wr_data(s_pl_data),
      .rd_en  (issue),
      .rd_addr(st_rd_ptr_reg),
      .rd_data(st_rd_data)
  );

  always @(posedge clk) begin
    if (st_push) begin
      st_last_reg[st_wr_ptr_reg]   <= s_pl_last;
      st_nbytes_reg[st_wr_ptr_reg] <= keep_bytes;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st_wr_ptr_reg <= {SP_W{1'b0}};
      st_rd_ptr_reg <= {SP_W{1'b0}};
      st_count_reg  <= {SC_W{1'b0}};
      st_lasts_reg  <= {SC_W{1'b0}};
    end else begin
      if (st_push) begin
        st_wr_ptr_reg <= (st_wr_ptr_reg == STAGE_LAST) ? {SP_W{1'b0}} : st_wr_ptr_reg + 1'b1;
      end
      if (issue) begin
        st_rd_ptr_reg <= (st_rd_ptr_reg == STAGE_LAST) ? {SP_W{1'b0}} : st_rd_ptr_reg + 1'b1;
      end
      st_count_reg <= st_count_reg + {{(SC_W - 1) {1'b0}}, st_push} - {{(SC_W - 1) {1'b0}}, issue};
      st_lasts_reg <= st_lasts_reg + {{(SC_W - 1) {1'b0}}, st_push & s_pl_last} -
          {{(SC_W - 1) {1'b0}}, final_push};
    end
  end

  // ADMITTED QUEUE UPDATE
  always @(posedge clk) begin
    if (rst) begin
      adm_count_reg <= 3'd0;
    end else begin
      adm_count_reg <= adm_count_reg + {2'b0, adm_valid} - {2'b0, ctx_load};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ADM_DEPTH; i = i + 1) begin
      if (ctx_load) begin
        if (i < ADM_DEPTH - 1) begin
          adm_entry_reg[i] <= adm_entry_reg[i+1];
        end
        if (adm_valid && adm_count_reg == i[2:0] + 3'd1) begin
          adm_entry_reg[i] <= {adm_bytes, adm_feed, adm_cells, adm_cell};
        end
      end else if (adm_valid && adm_count_reg == i[2:0]) begin
        adm_entry_reg[i] <= {adm_bytes, adm_feed, adm_cells, adm_cell};
      end
    end
  end

  // PACKET CONTEXT
  always @(posedge clk) begin
    if (rst) begin
      ctx_valid_reg <= 1'b0;
      ctx_head_reg  <= {CELL_AW{1'b0}};
      ctx_cell_reg  <= {CELL_AW{1'b0}};
      ctx_cells_reg <= 9'd0;
      ctx_used_reg  <= 9'd0;
      ctx_feed_reg  <= {`ATK_FEED_W{1'b0}};
      ctx_bytes_reg <= {`ATK_CNT16_W{1'b0}};
      ctx_beat_reg  <= {BEAT_W{1'b0}};
      ctx_rots_reg  <= {ROTS_W{1'b0}};
      need_cell_reg <= 1'b0;
      prev_cell_reg <= {CELL_AW{1'b0}};
      prev_rots_reg <= {ROTS_W{1'b0}};
      run_reg       <= 1'b0;
    end else begin
      if (ctx_load) begin
        ctx_valid_reg <= 1'b1;
        ctx_cell_reg  <= adm_head[CELL_AW-1:0];
        ctx_head_reg  <= adm_head[CELL_AW-1:0];
        ctx_cells_reg <= adm_head[CELL_AW+:9];
        ctx_feed_reg  <= adm_head[CELL_AW+9+:`ATK_FEED_W];
        ctx_bytes_reg <= adm_head[CELL_AW+9+`ATK_FEED_W+:`ATK_CNT16_W];
        ctx_used_reg  <= 9'd1;
        ctx_beat_reg  <= {BEAT_W{1'b0}};
        need_cell_reg <= 1'b0;
      end

      if (alloc_grant) begin
        ctx_cell_reg  <= alloc_cell;
        ctx_used_reg  <= ctx_used_reg + 9'd1;
        need_cell_reg <= 1'b0;
      end

      if (issue) begin
        run_reg      <= ~(issue_last | stripe_end);
        ctx_rots_reg <= rots_now;
        ctx_beat_reg <= cell_end ? {BEAT_W{1'b0}} : ctx_beat_reg + 1'b1;
        if (issue_last) begin
          ctx_valid_reg <= 1'b0;
        end else if (cell_end) begin
          need_cell_reg <= 1'b1;
          prev_cell_reg <= ctx_cell_reg;
          prev_rots_reg <= rots_now;
        end
      end
    end
  end

  // BANK WRITE
  reg                wb_valid_reg;
  reg  [BANK_AW-1:0] wb_addr_reg;
  wire [BANK_AW-1:0] issue_addr;

  generate
    if (CELL_STRIPES > 1) begin : g_striped
      assign issue_addr = {ctx_cell_reg, stripe_index};
    end else begin : g_whole
      assign issue_addr = ctx_cell_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      wb_valid_reg <= 1'b0;
      wb_addr_reg  <= {BANK_AW{1'b0}};
    end else begin
      wb_valid_reg <= issue;
      wb_addr_reg  <= issue_addr;
    end
  end

  assign bank_en   = wb_valid_reg;
  assign bank_addr = wb_addr_reg;
  assign bank_data = st_rd_data;

endmodule
