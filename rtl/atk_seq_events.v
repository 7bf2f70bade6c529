// Event queue and issue stage of one feed's event engine.
`include "atk_seq_defs.vh"

module atk_seq_events #(
    parameter integer DEPTH = `ATK_SEQ_ENTRIES
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 start_valid,       // session stage, one a cycle
    input  wire [             `ATK_SQS_W-1:0]   start_data,
    output reg  [             `ATK_SQS_W-1:0]   lane_data,         // the start in the issue stage
    input  wire [                        2:0]   close_valid,
    input  wire [           3*`ATK_SQE_W-1:0]   close_data,
    input  wire [           3*`ATK_SQP_W-1:0]   line_data,         // each line's open packet
    input  wire                                 step_valid,
    input  wire [             `ATK_SQT_W-1:0]   step_data,
    output wire                                 step_ready,
    output wire                                 search_valid,      // a sequenced packet start
    output wire [         `ATK_SEQ_KEY_W-1:0]   compare_key,
    output wire                                 compare_ctx,
    input  wire [                  DEPTH-1:0]   compare_match,
    input  wire [                  DEPTH-1:0]   compare_above,
    output reg                                  issue_valid,
    output reg  [                        1:0]   issue_kind,
    output reg  [             `ATK_SQX_W-1:0]   issue_event,
    output reg  [                  DEPTH-1:0]   issue_match,
    output reg  [                  DEPTH-1:0]   issue_above,
    output reg  [       `ATK_SEQ_QUEUE_W-1:0]   queue_count,
    output reg                                  queue_overflow
);

  localparam integer LINES = `ATK_SEQ_LINES;
  localparam integer QUEUE = `ATK_SEQ_QUEUE;
  localparam integer QUEUE_W = `ATK_SEQ_QUEUE_W;
  localparam integer POINTER_W = QUEUE_W - 1;
  localparam integer CLOSE_W = `ATK_SQE_W;
  localparam integer ENTRY_QW = `ATK_SQQ_W;
  localparam [QUEUE_W:0] QUEUE_LIMIT = QUEUE[QUEUE_W:0];

  // QUEUE ENTRIES
  // Closes of one cycle enter in line order, each with the line's open
  // packet as the engine left it at the end of the previous cycle.
  reg [QUEUE*ENTRY_QW-1:0] queue_reg;
  reg [POINTER_W-1:0] write_reg;
  reg [POINTER_W-1:0] read_reg;

  reg [LINES*ENTRY_QW-1:0] incoming;
  reg [LINES*POINTER_W-1:0] incoming_slot;
  reg [QUEUE_W-1:0] incoming_count;

  always @(*) begin : arrive
    integer line;
    reg [ENTRY_QW-1:0] entry;
    incoming = {LINES * ENTRY_QW{1'b0}};
    incoming_slot = {LINES * POINTER_W{1'b0}};
    incoming_count = {QUEUE_W{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      entry = {ENTRY_QW{1'b0}};
      entry[`ATK_SQQ_LINE] = line[1:0];
      entry[`ATK_SQQ_PACKET] = line_data[line*`ATK_SQP_W+:`ATK_SQP_W];
      entry[`ATK_SQQ_CLOSE] = close_data[line*CLOSE_W+:CLOSE_W];
      incoming[line*ENTRY_QW+:ENTRY_QW] = entry;
      incoming_slot[line*POINTER_W+:POINTER_W] = write_reg + incoming_count[POINTER_W-1:0];
      if (close_valid[line]) incoming_count = incoming_count + 1'b1;
    end
  end

  // START LANE
  reg lane_valid;

  always @(posedge clk) begin
    if (rst) lane_valid <= 1'b0;
    else lane_valid <= start_valid;
    lane_data <= start_data;
  end

  // ISSUE
  // A start never waits: the session stage hands one at most every cycle
  // for the whole block, and the queue and the step take the other cycles.
  wire queue_any = queue_count != {QUEUE_W{1'b0}};
  wire [ENTRY_QW-1:0] head = queue_reg[read_reg*ENTRY_QW+:ENTRY_QW];
  // Only the head's first key and context are compared.
  // verilator lint_off UNUSEDSIGNAL
  wire [CLOSE_W-1:0] head_close = head[`ATK_SQQ_CLOSE];
  // verilator lint_on UNUSEDSIGNAL
  wire take_queue = !lane_valid && queue_any;
  wire take_step = !lane_valid && !queue_any && step_valid;

  assign step_ready = take_step;
  assign search_valid = lane_valid && lane_data[`ATK_SQS_KIND] == `ATK_EV_PKT &&
      !lane_data[`ATK_SQS_HEARTBEAT] && lane_data[`ATK_SQS_CLASS] == `ATK_SQC_SEQUENCED;
  assign compare_key = lane_valid ? lane_data[`ATK_SQS_KEY] : head_close[`ATK_SQE_FIRST];
  assign compare_ctx = lane_valid ? lane_data[`ATK_SQS_CTX] : head_close[`ATK_SQE_CTX];

  wire [QUEUE_W:0] queue_total = {1'b0, queue_count} + {1'b0, incoming_count};

  always @(posedge clk) begin : queue
    integer line;
    if (rst) begin
      write_reg <= {POINTER_W{1'b0}};
      read_reg <= {POINTER_W{1'b0}};
      queue_count <= {QUEUE_W{1'b0}};
      queue_overflow <= 1'b0;
    end else begin
      write_reg <= write_reg + incoming_count[POINTER_W-1:0];
      if (take_queue) read_reg <= read_reg + 1'b1;
      queue_count <= queue_count + incoming_count - {{(QUEUE_W - 1) {1'b0}}, take_queue};
      queue_overflow <= queue_total > QUEUE_LIMIT + {{QUEUE_W{1'b0}}, take_queue};
    end
    for (line = 0; line < LINES; line = line + 1) begin
      if (close_valid[line]) begin
        queue_reg[incoming_slot[line*POINTER_W+:POINTER_W]*ENTRY_QW+:ENTRY_QW] <=
            incoming[line*ENTRY_QW+:ENTRY_QW];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) issue_valid <= 1'b0;
    else issue_valid <= lane_valid || queue_any || step_valid;
    if (lane_valid) begin
      issue_kind  <= `ATK_SQK_START;
      issue_event <= lane_data;
    end else if (queue_any) begin
      issue_kind  <= `ATK_SQK_END;
      issue_event <= {{(`ATK_SQX_W - ENTRY_QW) {1'b0}}, head};
    end else begin
      issue_kind  <= `ATK_SQK_STEP;
      issue_event <= {{(`ATK_SQX_W - `ATK_SQT_W) {1'b0}}, step_data};
    end
    issue_match <= compare_match;
    issue_above <= compare_above;
  end

endmodule
