// Message path of one feed: the lines' cursors and verdicts, the coverage list and the R stage.
`include "atk_defs.vh"
`include "atk_seq_list.vh"

module atk_seq_messages (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        feed_enable,
    // messages and ends of the session stage
    input  wire [                  `ATK_SEQ_LINES-1:0] msg_valid,
    input  wire [                  `ATK_SEQ_LINES-1:0] msg_ctx,
    input  wire [                  `ATK_SEQ_LINES-1:0] msg_drop,
    input  wire [                  `ATK_SEQ_LINES-1:0] msg_far,
    input  wire [   `ATK_SEQ_LINES*`ATK_SEQ_KEY_W-1:0] msg_key,
    input  wire [                  `ATK_SEQ_LINES-1:0] end_valid,
    // starts of the session stage, searched in the issue stage
    input  wire                                        start_valid,
    input  wire [                      `ATK_SQS_W-1:0] start_data,
    input  wire                                        decision_valid,
    input  wire [                      `ATK_SQD_W-1:0] decision_data,
    // contexts
    input  wire                                        init_valid,
    input  wire                                        init_ctx,
    input  wire [                  `ATK_SEQ_KEY_W-1:0] init_key,
    input  wire [               `ATK_SEQ_CONTEXTS-1:0] clear,
    // losses posted by the engine and the numbers they declared
    input  wire                                        loss_valid,
    input  wire [                      `ATK_SQL_W-1:0] loss_data,
    input  wire [          `ATK_SEQ_LINES*`ATK_SQO_W-1:0] open_data,
    input  wire                                        hole_room,
    output wire                                        loss_room,
    output wire                                        lost_valid,
    output wire                                        lost_ctx,
    output wire [                  `ATK_SEQ_KEY_W-1:0] lost_from,
    output wire [                  `ATK_SEQ_KEY_W-1:0] lost_to,          // inclusive
    output wire [                      `ATK_SQL_W-1:0] lost_tag,         // the loss as posted
    // R of each context, registered
    output wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_key,
    output wire [`ATK_SEQ_CONTEXTS*`ATK_SEQ_KEY_W-1:0] run_key_next,
    output wire                                        list_full,
    // ends and verdicts
    output wire [                  `ATK_SEQ_LINES-1:0] closed_valid,
    output wire [                  `ATK_SEQ_LINES-1:0] closed_received,
    output wire [                  `ATK_SEQ_LINES-1:0] m_vd_valid,
    output wire [                2*`ATK_SEQ_LINES-1:0] m_vd_data,
    output wire [                                 1:0] cnt_delivered,
    output wire [                                 1:0] cnt_duplicate
);

  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer CONTEXTS = `ATK_SEQ_CONTEXTS;
  localparam integer SLOT_W = `ATK_SEQ_INTERVAL_W;
  localparam integer K_W = `ATK_SEQ_KEY_W;
  localparam integer INTERVAL_W = `ATK_SQLI_W;
  localparam integer CURSOR_W = `ATK_SQLC_W;
  localparam integer CHANGE_W = `ATK_SQLX_W;

  // An opening context starts with an empty list.
  wire [CONTEXTS-1:0] drop_all = clear | ({CONTEXTS{init_valid}} & {init_ctx, !init_ctx});

  // SEARCH
  // A start issues in the cycle after its session stage, so the search of a
  // packet start runs on the registered start bus.
  reg search_valid_reg;
  reg [`ATK_LINE_W-1:0] search_line_reg;
  reg search_ctx_reg;
  reg [K_W-1:0] search_key_reg;

  wire searched = start_valid && start_data[`ATK_SQS_KIND] == `ATK_EV_PKT && !start_data[`ATK_SQS_HEARTBEAT] &&
      start_data[`ATK_SQS_CLASS] == `ATK_SQC_SEQUENCED && !start_data[`ATK_SQS_FAR];

  always @(posedge clk) begin
    search_valid_reg <= !rst && searched;
    search_line_reg  <= start_data[`ATK_SQS_LINE];
    search_ctx_reg   <= start_data[`ATK_SQS_CTX];
    search_key_reg   <= start_data[`ATK_SQS_KEY];
  end

  wire found_valid;
  wire [`ATK_LINE_W-1:0] found_line;
  wire found_ctx;
  wire [K_W-1:0] found_key;
  wire [CURSOR_W-1:0] found_cursor;
  wire [CONTEXTS*INTERVAL_W-1:0] first;
  wire [CONTEXTS*INTERVAL_W-1:0] following;
  wire [LINES*SLOT_W-1:0] walk_slot;
  wire [LINES*INTERVAL_W-1:0] walk_next;
  wire [CONTEXTS*INTERVAL_W-1:0] first_walk;
  wire [LINES-1:0] spare_valid;
  wire [LINES*SLOT_W-1:0] spare_slot;
  wire [LINES*CHANGE_W-1:0] change;
  wire [CONTEXTS-1:0] crossing;
  wire [CONTEXTS-1:0] trimmed;
  wire [CONTEXTS*K_W-1:0] run_end;

  // COVERAGE LIST
  atk_seq_coverage u_coverage (
      .clk         (clk),
      .rst         (rst),
      .feed_enable (feed_enable),
      .clear       (drop_all),
      .search_valid(search_valid_reg),
      .search_line (search_line_reg),
      .search_ctx  (search_ctx_reg),
      .search_key  (search_key_reg),
      .found_valid (found_valid),
      .found_line  (found_line),
      .found_ctx   (found_ctx),
      .found_key   (found_key),
      .found_cursor(found_cursor),
      .first       (first),
      .following   (following),
      .walk_slot   (walk_slot),
      .walk_next   (walk_next),
      .first_walk  (first_walk),
      .spare_valid (spare_valid),
      .spare_slot  (spare_slot),
      .change      (change),
      .crossing    (crossing),
      .trimmed     (trimmed),
      .full        (list_full)
  );

  // CURSORS
  atk_seq_cursors u_cursors (
      .clk            (clk),
      .rst            (rst),
      .msg_valid      (msg_valid),
      .msg_ctx        (msg_ctx),
      .msg_drop       (msg_drop),
      .msg_far        (msg_far),
      .msg_key        (msg_key),
      .end_valid      (end_valid),
      .decision_valid (decision_valid),
      .decision_data  (decision_data),
      .found_valid    (found_valid),
      .found_line     (found_line),
      .found_ctx      (found_ctx),
      .found_key      (found_key),
      .found_cursor   (found_cursor),
      .run_end        (run_end),
      .first          (first),
      .crossing       (crossing),
      .clear          (drop_all),
      .walk_slot      (walk_slot),
      .walk_next      (walk_next),
      .first_walk     (first_walk),
      .spare_valid    (spare_valid),
      .spare_slot     (spare_slot),
      .change         (change),
      .closed_valid   (closed_valid),
      .closed_received(closed_received),
      .m_vd_valid     (m_vd_valid),
      .m_vd_data      (m_vd_data),
      .cnt_delivered  (cnt_delivered),
      .cnt_duplicate  (cnt_duplicate)
  );

  // R STAGE
  atk_seq_run u_run (
      .clk          (clk),
      .rst          (rst),
      .init_valid   (init_valid),
      .init_ctx     (init_ctx),
      .init_key     (init_key),
      .change       (change),
      .first        (first),
      .following    (following),
      .loss_valid   (loss_valid),
      .loss_data    (loss_data),
      .open_data    (open_data),
      .hole_room    (hole_room),
      .loss_room    (loss_room),
      .run_key      (run_key),
      .run_key_next (run_key_next),
      .run_end      (run_end),
      .crossing     (crossing),
      .trimmed      (trimmed),
      .applied_valid(lost_valid),
      .applied_ctx  (lost_ctx),
      .applied_from (lost_from),
      .applied_to   (lost_to),
      .applied_loss (lost_tag)
  );

endmodule
