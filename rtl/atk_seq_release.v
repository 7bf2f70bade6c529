// Release of the held head, window admission and forced losses of one feed.
`include "atk_defs.vh"

module atk_seq_release #(
    parameter integer REL_W = 20,
    parameter integer IDX_W = 32
) (
    input wire clk,
    input wire rst,
    input wire feed_enable,
    input wire reorder_on,
    input wire [6:0] window,
    // held head
    input wire head_valid,
    input wire head_old,
    input wire signed [IDX_W-1:0] head_ahead,  // head first number minus expected
    input wire [`ATK_CNT16_W-1:0] head_count,
    input wire [`ATK_CELL_W-1:0] head_cell,
    input wire [1:0] head_line,
    input wire head_arriving,
    input wire head_trunc,
    input wire stage_empty,
    input wire [6:0] index_used,
    // decision
    input wire fresh,  // expected and the index still for a cycle
    input wire recent_advance,  // the hole timer or a release moved expected lately
    input wire quiet,
    input wire owner_open,
    input wire [2:0] end3,
    input wire [2:0] line_room,
    input wire [2:0] line_ticketed,
    input wire [2:0] hold_request,
    input wire [3*REL_W-1:0] hold_base,
    input wire [2:0] refused,
    input wire session_change,
    // release
    output reg idx_pop,
    output reg rel_valid,
    output reg [`ATK_PO_W-1:0] rel_data,
    output reg release_take,
    output reg [`ATK_CNT16_W:0] release_step,
    output reg release_unindex,
    // window
    output reg [2:0] admit,
    output reg [2:0] drop_mark,
    output reg drop_valid,
    output reg [1:0] drop_line,
    output reg [1:0] held_total,
    output reg force_loss,
    output reg [2:0] force_reason
);

  localparam integer LINES = 3;
  localparam integer CNT_W = `ATK_CNT16_W;

  // packet start above the held head
  function automatic above_head;
    input signed [REL_W-1:0] base;
    begin
      above_head = $signed({{(IDX_W - REL_W) {base[REL_W-1]}}, base}) > head_ahead;
    end
  endfunction

  // RELEASE STEP
  // One head a cycle leaves the index in a quiet cycle, when the head and
  // expected have been still for a cycle, so the registered head distance
  // holds. Expected moves by an advance, which the line bases take at most
  // once in three cycles.
  always @(*) begin : release_head
    reg signed [IDX_W-1:0] head_offset;
    head_offset = {IDX_W{1'b0}};
    idx_pop = 1'b0;
    rel_valid = 1'b0;
    rel_data = {`ATK_PO_W{1'b0}};
    release_take = 1'b0;
    release_step = {(CNT_W + 1) {1'b0}};
    release_unindex = 1'b0;
    if (head_valid && stage_empty && fresh && !owner_open && quiet && !recent_advance &&
        line_room[head_line] && !end3[head_line] && !line_ticketed[head_line]) begin
      head_offset = -head_ahead;
      rel_data[`ATK_PO_CELL] = head_cell;
      rel_data[`ATK_PO_RECOVERED] = head_line == `ATK_LINE_R;
      rel_data[`ATK_PO_LINE] = head_line;
      rel_data[`ATK_PO_TRUNC] = head_trunc;
      if (!feed_enable || !reorder_on || head_old || (head_ahead <= 0 && head_offset >= $signed(
              {16'd0, head_count}
          ))) begin
        // passed, the outcome frees the packet now or at its end
        idx_pop = 1'b1;
        rel_valid = !head_arriving;
        release_unindex = head_arriving;
      end else if (head_ahead <= 0 && !head_arriving) begin
        release_take = 1'b1;
        idx_pop = 1'b1;
        rel_valid = 1'b1;
        release_step = {1'b0, head_count} - {1'b0, head_offset[CNT_W-1:0]};
        rel_data[`ATK_PO_FIRST] = head_offset[CNT_W-1:0];
        rel_data[`ATK_PO_COUNT] = release_step[CNT_W-1:0];
        rel_data[`ATK_PO_HELD] = 1'b1;
      end
    end
  end

  // WINDOW
  // An early packet is held when the window has room. Above an ended head
  // the holes below the head are declared lost and the head released, and
  // the packet takes its slot. Above a head still arriving it is a reorder
  // drop.
  reg force_window;

  always @(*) begin : admission
    integer i;
    reg [6:0] room_used;
    reg signed [REL_W-1:0] start_base;
    room_used = index_used;
    admit = 3'b000;
    drop_mark = 3'b000;
    drop_valid = 1'b0;
    drop_line = 2'd0;
    held_total = 2'd0;
    force_window = 1'b0;
    for (i = 0; i < LINES; i = i + 1) begin
      start_base = hold_base[i*REL_W+:REL_W];
      if (hold_request[i]) begin
        if (room_used < window) begin
          room_used  = room_used + 1'b1;
          held_total = held_total + 1'b1;
          admit[i]   = 1'b1;
        end else if (head_valid && !head_old && !head_arriving && !owner_open && above_head(
                start_base
            )) begin
          force_window = 1'b1;
          held_total = held_total + 1'b1;
          admit[i] = 1'b1;
        end else if (head_valid && !head_old && above_head(start_base)) begin
          drop_mark[i] = 1'b1;
          if (!drop_valid) begin
            drop_valid = 1'b1;
            drop_line  = i[1:0];
          end
        end
      end
    end
  end

  // FORCED LOSSES
  // Holes below the head are declared lost one after the other. A quota
  // refusal of the session does the same.
  reg force_next;
  reg [2:0] force_reason_next;

  always @(*) begin : force_step
    force_next = force_loss;
    force_reason_next = force_reason;
    if (fresh && (!head_valid || head_old || head_ahead <= 0)) force_next = 1'b0;
    if (force_window) begin
      force_next = 1'b1;
      force_reason_next = `ATK_LR_WINDOW;
    end
    if (refused != 3'b000 && reorder_on && head_valid && !head_old && !owner_open &&
        head_ahead > 0 && !force_next) begin
      force_next = 1'b1;
      force_reason_next = `ATK_LR_QUOTA;
    end
    if (!feed_enable || session_change) force_next = 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      force_loss   <= 1'b0;
      force_reason <= `ATK_LR_WINDOW;
    end else begin
      force_loss   <= force_next;
      force_reason <= force_reason_next;
    end
  end

endmodule
