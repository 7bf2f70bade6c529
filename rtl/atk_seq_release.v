// Expected numbers, releases and passes of the index head, and losses of one feed.
`include "atk_defs.vh"

module atk_seq_release #(
    parameter integer ENTRY_W = 7,
    parameter integer SLOT_W  = 7
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   feed_enable,
    input  wire                   front_ctx,
    // context set-up
    input  wire                   init_valid,
    input  wire                   init_ctx,
    input  wire [           32:0] init_key,
    input  wire [           63:0] init_full,
    input  wire                   init_other,        // the other context too, at key zero
    input  wire [           63:0] other_full,
    output wire [           65:0] expected_key,
    output wire [          127:0] expected_full,
    output reg                    moved,             // an expected number moved
    // index scan and entry read port
    input  wire                   order_busy,
    input  wire                   head_arriving,
    input  wire                   head_valid,
    input  wire [    ENTRY_W-1:0] head_id,
    input  wire                   pass_valid,
    input  wire [    ENTRY_W-1:0] pass_id,
    output wire [    ENTRY_W-1:0] read_id,
    input  wire                   read_used,
    input  wire                   read_young,
    input  wire                   read_ended,
    input  wire                   read_held,
    input  wire                   read_trunc,
    input  wire [           32:0] read_key,
    input  wire [           32:0] read_last,
    input  wire                   read_slot_valid,
    input  wire [     SLOT_W-1:0] read_slot,
    input  wire [`ATK_CELL_W-1:0] read_cell,
    input  wire [            1:0] read_line,
    input  wire                   read_waiting,      // a cut packet before its END
    output reg                    remove_valid,
    output reg  [    ENTRY_W-1:0] remove_id,
    output reg                    remove_owed,       // its outcome is left to its END
    // the list follows a release
    output reg                    list_release,
    output reg  [     SLOT_W-1:0] list_slot,
    output reg  [           32:0] list_to,
    // losses from R + 1, at a start or a refusal or by the hole timer
    input  wire                   start_loss_valid,
    input  wire [           32:0] start_loss_from,   // R + 1, at or above E
    input  wire [           32:0] start_loss_to,
    input  wire                   timer_loss_valid,
    input  wire [           32:0] timer_loss_from,
    input  wire [           32:0] timer_loss_to,
    output wire                   skip_room,         // a loss can wait for E
    output reg                    loss_now,          // E moves over lost numbers in this cycle
    output reg                    loss_now_ctx,
    output reg  [           32:0] loss_now_to,
    // packet outcomes of releases and passes, in stream order
    output reg                    out_valid,
    input  wire                   out_room,
    output reg  [  `ATK_PO_W-1:0] out_data
);

  localparam integer K_W = 33;
  localparam integer CNT_W = `ATK_CNT16_W;

  `include "atk_seq_key.vh"

  // EXPECTED NUMBERS
  // The full number follows the key through a 33-bit step and a carry into
  // the high part a cycle later.
  reg [K_W-1:0] key_reg[0:1];
  reg [63:0] full_reg[0:1];
  reg [1:0] carry_reg;
  reg gap_mark_reg;  // a lost record since the last outcome with a count

  assign expected_key  = {key_reg[1], key_reg[0]};
  assign expected_full = {full_reg[1], full_reg[0]};

  wire [K_W-1:0] front_key = key_reg[front_ctx];

  // The scan sees an action two cycles later, so the step waits a cycle
  // after each of its own.
  reg acted_reg;

  // SKIPS
  // A loss above a run that waits for its release leaves E alone. E jumps
  // over the numbers when a release brings it to the first of them.
  localparam integer SKIPS = 4;
  localparam [2:0] SKIP_ROOM = 3'd3;  // one below SKIPS, as one more can be on its way

  reg [2:0] skip_count_reg;
  reg [SKIPS-1:0] skip_ctx_reg;
  reg [K_W-1:0] skip_from_reg[0:SKIPS-1];
  reg [K_W-1:0] skip_to_reg[0:SKIPS-1];

  assign skip_room = skip_count_reg < SKIP_ROOM;

  wire skip_ready = skip_count_reg != 3'd0 && skip_ctx_reg[0] == front_ctx && skip_from_reg[0] == front_key &&
      !acted_reg;

  // RELEASE STEP
  // One action a cycle on the front context, taken on scan results that saw
  // every change before them: a loss first, then a skip, then a release of
  // the head, then a pass.
  reg use_pass;
  assign read_id = use_pass ? pass_id : head_id;


  wire head_ready = head_valid && !order_busy && !acted_reg && read_used && !read_young && read_ended && !below_key(
      read_last, front_key
  );
  wire pass_ready = pass_valid && !order_busy && !acted_reg && read_used && !read_young && read_ended;

  reg do_loss;
  reg do_skip;
  reg do_release;
  reg do_pass;

  always @(*) begin
    use_pass = !(head_valid && !order_busy && !head_arriving);  // an arriving head lets passes by
    do_loss = start_loss_valid || timer_loss_valid;
    do_skip = !do_loss && skip_ready;
    do_release = !do_loss && !do_skip && !use_pass && head_ready && out_room && feed_enable;
    do_pass = !do_loss && !do_skip && use_pass && pass_ready && out_room;
  end

  wire [K_W-1:0] release_to = read_last + 1'b1;
  wire [K_W-1:0] release_skip = front_key - read_key;  // messages before E
  wire release_from_first = below_key(front_key, read_key) || front_key == read_key;
  wire [K_W-1:0] release_count = release_to - (release_from_first ? read_key : front_key);
  wire [K_W-1:0] loss_from = start_loss_valid ? start_loss_from : timer_loss_from;
  wire [K_W-1:0] loss_to = start_loss_valid ? start_loss_to : timer_loss_to;
  // The list takes one change of E a cycle and sees a release a cycle late,
  // so a loss right after an action of the step waits as a skip.
  wire loss_at_expected = loss_from == front_key && !acted_reg;

  // E moves over lost numbers
  wire move_lost = do_loss && loss_at_expected || do_skip;
  wire [K_W-1:0] move_to = do_skip ? skip_to_reg[0] : loss_to;

  always @(*) begin
    loss_now = move_lost;
    loss_now_ctx = front_ctx;
    loss_now_to = move_to;
  end

  always @(posedge clk) begin : step
    integer ctx;
    reg [K_W-1:0] new_key;
    reg [K_W:0] low;
    reg change;
    remove_valid <= 1'b0;
    list_release <= 1'b0;
    out_valid <= 1'b0;
    moved <= 1'b0;
    new_key = front_key;
    change  = 1'b0;

    if (move_lost) begin
      change  = 1'b1;
      new_key = move_to;
    end

    if (do_release) begin
      change  = 1'b1;
      new_key = release_to;
      remove_valid <= 1'b1;
      remove_id <= head_id;
      list_release <= read_slot_valid;
      list_slot <= read_slot;
      list_to <= release_to;
      out_valid <= 1'b1;
      out_data <= {`ATK_PO_W{1'b0}};
      out_data[`ATK_PO_CELL] <= read_cell;
      out_data[`ATK_PO_FIRST] <= release_from_first ? {CNT_W{1'b0}} : release_skip[CNT_W-1:0];
      out_data[`ATK_PO_COUNT] <= release_count[CNT_W-1:0];
      out_data[`ATK_PO_GAP] <= gap_mark_reg;
      out_data[`ATK_PO_RECOVERED] <= read_line == `ATK_LINE_R;
      out_data[`ATK_PO_HELD] <= read_held;
      out_data[`ATK_PO_LINE] <= read_line;
      out_data[`ATK_PO_TRUNC] <= read_trunc;
    end

    remove_owed <= !rst && do_pass && read_waiting;
    if (do_pass) begin
      remove_valid <= 1'b1;
      remove_id <= pass_id;
      out_valid <= !read_waiting;
      out_data <= {`ATK_PO_W{1'b0}};
      out_data[`ATK_PO_CELL] <= read_cell;
      out_data[`ATK_PO_RECOVERED] <= read_line == `ATK_LINE_R;
      out_data[`ATK_PO_HELD] <= read_held;
      out_data[`ATK_PO_LINE] <= read_line;
      out_data[`ATK_PO_TRUNC] <= read_trunc;
    end

    if (rst || !feed_enable) gap_mark_reg <= 1'b0;
    else if (move_lost) gap_mark_reg <= 1'b1;
    else if (do_release) gap_mark_reg <= 1'b0;

    // expected numbers
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin
      if (init_valid && init_ctx == ctx[0]) begin
        key_reg[ctx]   <= init_key;
        full_reg[ctx]  <= init_full;
        carry_reg[ctx] <= 1'b0;
      end else if (init_other) begin
        key_reg[ctx]   <= {K_W{1'b0}};
        full_reg[ctx]  <= other_full;
        carry_reg[ctx] <= 1'b0;
      end else begin
        low = {1'b0, full_reg[ctx][K_W-1:0]} + ((change && front_ctx == ctx[0]) ?
                                                 {1'b0, new_key - key_reg[ctx]} : {(K_W + 1) {1'b0}});
        full_reg[ctx][K_W-1:0] <= low[K_W-1:0];
        full_reg[ctx][63:K_W] <= full_reg[ctx][63:K_W] + {{(63 - K_W) {1'b0}}, carry_reg[ctx]};
        carry_reg[ctx] <= low[K_W];
        if (change && front_ctx == ctx[0]) key_reg[ctx] <= new_key;
      end
    end
    moved <= !rst && change;
    acted_reg <= !rst && (do_loss || do_skip || do_release || do_pass);
    if (rst) begin
      remove_valid <= 1'b0;
      list_release <= 1'b0;
      out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin : skips
    integer skip;
    if (rst || !feed_enable || init_valid && skip_count_reg != 3'd0 && (skip_ctx_reg[0] == init_ctx || init_other)) begin
      skip_count_reg <= 3'd0;
    end else if (do_loss && !loss_at_expected) begin
      skip_count_reg <= skip_count_reg + 1'b1;
      skip_ctx_reg[skip_count_reg[1:0]] <= front_ctx;
      skip_from_reg[skip_count_reg[1:0]] <= loss_from;
      skip_to_reg[skip_count_reg[1:0]] <= loss_to;
    end else if (do_skip) begin
      skip_count_reg <= skip_count_reg - 1'b1;
      for (skip = 0; skip < SKIPS - 1; skip = skip + 1) begin
        skip_ctx_reg[skip]  <= skip_ctx_reg[skip+1];
        skip_from_reg[skip] <= skip_from_reg[skip+1];
        skip_to_reg[skip]   <= skip_to_reg[skip+1];
      end
    end
  end

endmodule
