// Release step of one feed: E of each context, one release or pass a cycle, and the skips over lost ranges.
`include "atk_seq_defs.vh"

module atk_seq_release #(
    parameter integer SKIPS = 4
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          feed_enable,
    input  wire                          front_ctx,       // the releasing context
    // context set-up
    input  wire                          init_valid,
    input  wire                          init_ctx,
    input  wire [    `ATK_SEQ_KEY_W-1:0] init_key,
    input  wire [        `ATK_SEQ_W-1:0] init_full,
    output wire [  2*`ATK_SEQ_KEY_W-1:0] expected_key,
    output wire [      2*`ATK_SEQ_W-1:0] expected_full,
    // summaries of the releasing context
    input  wire                          head_valid,
    input  wire [  `ATK_SEQ_ENTRY_W-1:0] head_entry,
    input  wire                          head_ended,
    input  wire [    `ATK_SEQ_KEY_W-1:0] head_first,
    input  wire [    `ATK_SEQ_KEY_W-1:0] head_last,       // last valid key once ended
    input  wire                          pass_valid,
    input  wire [  `ATK_SEQ_ENTRY_W-1:0] pass_entry,
    output reg  [  `ATK_SEQ_ENTRIES-1:0] release_mask,    // entries acted on that the summaries may still show
    input  wire [  `ATK_SEQ_ENTRIES-1:0] entry_trunc,     // the END had TRUNC set
    // slot table row of the acted-on entry, two cycles after the request
    output wire                          read_valid,
    output wire [  `ATK_SEQ_ENTRY_W-1:0] read_entry,
    input  wire                          read_ready,
    input  wire [        `ATK_SQR_W-1:0] read_data,
    output reg                           remove_valid,
    output reg  [  `ATK_SEQ_ENTRY_W-1:0] remove_entry,
    // losses applied by the R stage
    input  wire                          applied_valid,
    input  wire                          applied_ctx,
    input  wire [    `ATK_SEQ_KEY_W-1:0] applied_from,    // R + 1 as the loss found it
    input  wire [    `ATK_SEQ_KEY_W-1:0] applied_to,      // last lost key
    output wire                          skip_room,       // a loss posted now finds room to wait for E
    output wire                          settled,         // no skip or action of the releasing context waits
    // outcomes of releases and passes, in stream order
    output wire                          out_valid,
    output reg  [         `ATK_PO_W-1:0] out_data,
    output wire [                   1:0] out_pending,     // actions whose outcomes are not yet pushed
    input  wire                          out_room
);

  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer NUM_W = `ATK_SEQ_W;
  localparam integer ENTRIES = `ATK_SEQ_ENTRIES;
  localparam integer ENTRY_W = `ATK_SEQ_ENTRY_W;
  localparam integer CNT_W = `ATK_CNT16_W;
  localparam integer SKIP_CW = $clog2(SKIPS + 1);
  localparam integer SKIP_AW = $clog2(SKIPS);
  localparam [SKIP_CW-1:0] SKIP_SPARE = SKIPS[SKIP_CW-1:0] - 1'b1;

  `include "atk_seq_key.vh"

  // EXPECTED NUMBERS
  // The full number follows the key through a key-wide step and a carry
  // into the high part a cycle later. The carry still on its way is added
  // to the output, so the full number always agrees with the key.
  reg [K_W-1:0] key_reg[0:1];
  reg [NUM_W-1:0] full_reg[0:1];
  reg [1:0] carry_reg;
  reg gap_mark_reg;  // E skipped lost numbers since the last outcome with a count

  assign expected_key = {key_reg[1], key_reg[0]};

  genvar gctx;
  generate
    for (gctx = 0; gctx < 2; gctx = gctx + 1) begin : g_full
      assign expected_full[gctx*NUM_W+:NUM_W] = {
        full_reg[gctx][NUM_W-1:K_W] + {{(NUM_W - K_W - 1) {1'b0}}, carry_reg[gctx]}, full_reg[gctx][K_W-1:0]
      };
    end
  endgenerate

  wire [K_W-1:0] front_key = key_reg[front_ctx];

  // LOST RANGES WAITING FOR E
  // The R stage applies losses in number order, so E only ever meets the
  // oldest one.
  reg [SKIP_CW-1:0] skip_count_reg;
  reg [SKIPS-1:0] skip_ctx_reg;
  reg [K_W-1:0] skip_from_reg[0:SKIPS-1];
  reg [K_W-1:0] skip_last_reg[0:SKIPS-1];

  wire skip_push = applied_valid && feed_enable;
  wire skip_ready = skip_count_reg != {SKIP_CW{1'b0}} && skip_ctx_reg[0] == front_ctx &&
      skip_from_reg[0] == front_key;
  reg skip_front;  // a range of the releasing context waits

  always @(*) begin : front_skips
    integer skip;
    skip_front = 1'b0;
    for (skip = 0; skip < SKIPS; skip = skip + 1) begin
      if (skip < skip_count_reg && skip_ctx_reg[skip] == front_ctx) skip_front = 1'b1;
    end
  end

  assign skip_room = skip_count_reg + {{(SKIP_CW - 1) {1'b0}}, skip_push} < SKIP_SPARE;

  // STEP
  // One action a cycle on the releasing context: a skip over lost numbers,
  // a release of the head once it has ended, or a pass. A release or skip
  // moves E, and the flags show the new E two cycles later, so the head is
  // not taken until then. A disabled feed only passes.
  reg [1:0] moved_reg;
  reg [1:0] acted_reg;
  reg [ENTRY_W-1:0] acted_entry_reg;

  wire head_behind = below_key(head_last, front_key);
  wire head_ready = head_valid && head_ended && !head_behind && moved_reg == 2'b00 && feed_enable;
  wire do_skip = skip_ready;
  wire do_release = !do_skip && head_ready && out_room && read_ready;
  wire do_pass = !do_skip && !head_ready && pass_valid && out_room && read_ready;
  wire acted = do_release || do_pass;
  wire [ENTRY_W-1:0] acted_entry = do_release ? head_entry : pass_entry;

  assign read_valid = acted;
  assign read_entry = acted_entry;

  // The summaries leave out what is masked in the cycle they are computed,
  // so the mask holds this cycle's action and the last one.
  always @(*) begin : masks
    integer entry;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      release_mask[entry] = (acted && acted_entry == entry[ENTRY_W-1:0]) ||
          (acted_reg[0] && acted_entry_reg == entry[ENTRY_W-1:0]);
    end
  end

  // RUN OF A RELEASE
  wire [K_W-1:0] release_to = head_last + 1'b1;
  wire from_first = !below_key(head_first, front_key);  // the head starts at or above E
  wire [K_W-1:0] release_skip = front_key - head_first;  // messages before E
  wire [K_W-1:0] release_count = release_to - (from_first ? head_first : front_key);
  wire [K_W-1:0] new_key = do_skip ? skip_last_reg[0] + 1'b1 : release_to;
  wire move = do_skip || do_release;

  // OUTCOME
  // The row comes two cycles after the action and completes the outcome.
  reg [1:0] release_reg;
  reg [CNT_W-1:0] first_reg[0:1];
  reg [CNT_W-1:0] count_reg[0:1];
  reg [1:0] gap_reg;
  reg [1:0] trunc_reg;

  always @(posedge clk) begin : step
    if (rst) begin
      remove_valid <= 1'b0;
      acted_reg <= 2'b00;
      moved_reg <= 2'b00;
    end else begin
      remove_valid <= acted;
      acted_reg <= {acted_reg[0], acted};
      moved_reg <= {moved_reg[0], move};
    end
    remove_entry <= acted_entry;
    acted_entry_reg <= acted_entry;

    release_reg <= {release_reg[0], do_release};
    first_reg[0] <= from_first ? {CNT_W{1'b0}} : release_skip[CNT_W-1:0];
    first_reg[1] <= first_reg[0];
    count_reg[0] <= release_count[CNT_W-1:0];
    count_reg[1] <= count_reg[0];
    gap_reg <= {gap_reg[0], gap_mark_reg};
    trunc_reg <= {trunc_reg[0], entry_trunc[acted_entry]};

    if (rst || !feed_enable) gap_mark_reg <= 1'b0;
    else if (do_skip) gap_mark_reg <= 1'b1;
    else if (do_release) gap_mark_reg <= 1'b0;
  end

  assign out_valid   = acted_reg[1];
  assign out_pending = acted_reg;

  always @(*) begin
    out_data = {`ATK_PO_W{1'b0}};
    out_data[`ATK_PO_CELL] = read_data[`ATK_SQR_CELL];
    out_data[`ATK_PO_FIRST] = release_reg[1] ? first_reg[1] : {CNT_W{1'b0}};
    out_data[`ATK_PO_COUNT] = release_reg[1] ? count_reg[1] : {CNT_W{1'b0}};
    out_data[`ATK_PO_GAP] = release_reg[1] && gap_reg[1];
    out_data[`ATK_PO_RECOVERED] = read_data[`ATK_SQR_LINE] == `ATK_LINE_R;
    out_data[`ATK_PO_HELD] = read_data[`ATK_SQR_HELD];
    out_data[`ATK_PO_LINE] = read_data[`ATK_SQR_LINE];
    out_data[`ATK_PO_TRUNC] = trunc_reg[1];
  end

  assign settled = !skip_front && !skip_push && acted_reg == 2'b00 && !acted;

  // E OF EACH CONTEXT
  always @(posedge clk) begin : expected
    integer ctx;
    reg [K_W:0] low;
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      if (init_valid && init_ctx == ctx[0]) begin
        key_reg[ctx]   <= init_key;
        full_reg[ctx]  <= init_full;
        carry_reg[ctx] <= 1'b0;
      end else begin
        low = {1'b0, full_reg[ctx][K_W-1:0]} +
            ((move && front_ctx == ctx[0]) ? {1'b0, new_key - key_reg[ctx]} : {(K_W + 1) {1'b0}});
        full_reg[ctx][K_W-1:0] <= low[K_W-1:0];
        full_reg[ctx][NUM_W-1:K_W] <= full_reg[ctx][NUM_W-1:K_W] + {{(NUM_W - K_W - 1) {1'b0}}, carry_reg[ctx]};
        carry_reg[ctx] <= low[K_W];
        if (move && front_ctx == ctx[0]) key_reg[ctx] <= new_key;
      end
    end
  end

  // SKIP QUEUE
  always @(posedge clk) begin : skips
    integer skip;
    reg [SKIP_AW-1:0] tail;
    tail = skip_count_reg[SKIP_AW-1:0] - {{(SKIP_AW - 1) {1'b0}}, do_skip};
    if (rst || !feed_enable) begin
      skip_count_reg <= {SKIP_CW{1'b0}};
    end else begin
      skip_count_reg <= skip_count_reg + {{(SKIP_CW - 1) {1'b0}}, skip_push} - {{(SKIP_CW - 1) {1'b0}}, do_skip};
    end
    if (do_skip) begin
      for (skip = 0; skip < SKIPS - 1; skip = skip + 1) begin
        skip_ctx_reg[skip]  <= skip_ctx_reg[skip+1];
        skip_from_reg[skip] <= skip_from_reg[skip+1];
        skip_last_reg[skip] <= skip_last_reg[skip+1];
      end
    end
    if (skip_push) begin
      skip_ctx_reg[tail]  <= applied_ctx;
      skip_from_reg[tail] <= applied_from;
      skip_last_reg[tail] <= applied_to;
    end
  end

endmodule
