// Slot table of one feed: the entry fields that no decision reads.
`include "atk_seq_defs.vh"

module atk_seq_slots #(
    parameter integer DEPTH   = `ATK_SEQ_ENTRIES,
    parameter integer ENTRY_W = `ATK_SEQ_ENTRY_W
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   decision_valid,
    input  wire [ `ATK_SQD_W-1:0] decision_data,
    input  wire [ `ATK_SQS_W-1:0] decision_start,
    input  wire                   release_read_valid,
    input  wire [    ENTRY_W-1:0] release_read_entry,
    output wire                   release_read_ready,
    input  wire                   hole_read_valid,
    input  wire [    ENTRY_W-1:0] hole_read_entry,
    output wire                   hole_read_ready,
    output reg                    read_valid,
    output reg                    read_owner,          // 1: the holes unit
    output reg  [ `ATK_SQR_W-1:0] read_data,
    // rows as they are written, for the holes unit
    output wire                   write_valid,
    output wire [    ENTRY_W-1:0] write_entry,
    output wire [2*`ATK_TQ_W+1:0] write_reveal
);

  localparam integer ROW_W = `ATK_SQR_W;
  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer REVEAL_W = 2 * TQ_W + 2;

  // NEW ROW
  // The row takes a few fields of the start and of its decision.
  // verilator lint_off UNUSEDSIGNAL
  wire [`ATK_SQS_W-1:0] start = decision_start;
  wire [`ATK_SQD_W-1:0] decision = decision_data;
  // verilator lint_on UNUSEDSIGNAL
  wire row_valid = decision_valid && decision[`ATK_SQD_ENTRY_VALID];
  wire [ENTRY_W-1:0] row_entry = decision[`ATK_SQD_ENTRY];
  wire reveal_valid = decision[`ATK_SQD_REVEAL_VALID];
  wire [ENTRY_W-1:0] reveal_entry = decision[`ATK_SQD_REVEAL_ENTRY];
  reg [ROW_W-1:0] row_data;

  always @(*) begin
    row_data = {ROW_W{1'b0}};
    row_data[`ATK_SQR_CELL] = start[`ATK_SQS_CELL];
    row_data[`ATK_SQR_LINE] = start[`ATK_SQS_LINE];
    row_data[`ATK_SQR_HELD] = decision[`ATK_SQD_HELD];
    row_data[`ATK_SQR_START_TQ] = start[`ATK_SQS_START_TQ];
    row_data[`ATK_SQR_PACKET_TQ] = start[`ATK_SQS_PACKET_TQ];
  end

  // READ ARBITRATION
  // The engine reads a row for every insert, whether or not another entry
  // reveals it, so the release step's turns do not depend on the reveal. It
  // comes first, then the release step, then the holes unit.
  wire engine_read = row_valid;
  assign release_read_ready = !engine_read;
  assign hole_read_ready = !engine_read && !release_read_valid;

  wire read_enable = engine_read || release_read_valid || hole_read_valid;
  wire [ENTRY_W-1:0] read_entry = engine_read ? reveal_entry :
      release_read_valid ? release_read_entry : hole_read_entry;

  wire [ROW_W-1:0] ram_data;

  // WRITE PIPELINE
  // A row is written two cycles after it arrives, once the revealing row has
  // been read. Rows still in the pipeline are taken from it, because the
  // table does not hold them yet.
  reg stage1_valid_reg;
  reg [ENTRY_W-1:0] stage1_entry_reg;
  reg [ROW_W-1:0] stage1_data_reg;
  reg stage1_reveal_reg;
  reg stage1_bypass_reg;
  reg [REVEAL_W-1:0] stage1_bypass_data_reg;
  reg stage2_valid_reg;
  reg [ENTRY_W-1:0] stage2_entry_reg;
  reg [ROW_W-1:0] stage2_data_reg;
  reg stage2_reveal_reg;
  reg stage2_bypass_reg;
  reg [REVEAL_W-1:0] stage2_bypass_data_reg;
  reg [REVEAL_W-1:0] read_reg;
  reg owner_reg;
  reg client_read_reg;

  wire [REVEAL_W-1:0] stage1_revealer = {
    stage1_data_reg[`ATK_SQR_START_TQ], stage1_data_reg[`ATK_SQR_LINE], stage1_data_reg[`ATK_SQR_PACKET_TQ]
  };
  wire [REVEAL_W-1:0] stage2_revealer = {
    stage2_data_reg[`ATK_SQR_START_TQ], stage2_data_reg[`ATK_SQR_LINE], stage2_data_reg[`ATK_SQR_PACKET_TQ]
  };
  wire [REVEAL_W-1:0] ram_revealer = {
    ram_data[`ATK_SQR_START_TQ], ram_data[`ATK_SQR_LINE], ram_data[`ATK_SQR_PACKET_TQ]
  };

  wire hit_stage1 = stage1_valid_reg && stage1_entry_reg == reveal_entry;
  wire hit_stage2 = stage2_valid_reg && stage2_entry_reg == reveal_entry;

  always @(posedge clk) begin
    if (rst) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      client_read_reg <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      stage1_valid_reg <= row_valid;
      stage2_valid_reg <= stage1_valid_reg;
      client_read_reg <= read_enable && !engine_read;
      read_valid <= client_read_reg;
    end
    stage1_entry_reg <= row_entry;
    stage1_data_reg <= row_data;
    stage1_reveal_reg <= reveal_valid;
    stage1_bypass_reg <= hit_stage1 || hit_stage2;
    stage1_bypass_data_reg <= hit_stage1 ? stage1_revealer : stage2_revealer;
    stage2_entry_reg <= stage1_entry_reg;
    stage2_data_reg <= stage1_data_reg;
    stage2_reveal_reg <= stage1_reveal_reg;
    stage2_bypass_reg <= stage1_bypass_reg;
    stage2_bypass_data_reg <= stage1_bypass_data_reg;
    read_reg <= ram_revealer;
    owner_reg <= !release_read_valid;
    read_owner <= owner_reg;
    read_data <= ram_data;
  end

  // REVEAL
  reg [ROW_W-1:0] write_data;

  always @(*) begin : reveal
    reg [REVEAL_W-1:0] source;
    if (!stage2_reveal_reg) source = stage2_revealer;
    else if (stage2_bypass_reg) source = stage2_bypass_data_reg;
    else source = read_reg;
    write_data = stage2_data_reg;
    {write_data[`ATK_SQR_REVEAL_TQ], write_data[`ATK_SQR_REVEAL_LINE],
     write_data[`ATK_SQR_REVEAL_PACKET_TQ]} = source;
  end

  assign write_valid = stage2_valid_reg;
  assign write_entry = stage2_entry_reg;
  assign write_reveal = {write_data[`ATK_SQR_REVEAL_TQ], write_data[`ATK_SQR_REVEAL_LINE],
                         write_data[`ATK_SQR_REVEAL_PACKET_TQ]};

  // TABLE
  atk_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH)
  ) u_table (
      .clk    (clk),
      .wr_en  (stage2_valid_reg),
      .wr_addr(stage2_entry_reg),
      .wr_data(write_data),
      .rd_en  (read_enable),
      .rd_addr(read_entry),
      .rd_data(ram_data)
  );

endmodule
