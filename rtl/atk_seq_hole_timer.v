// Revealing time and age of the open hole of one feed against its timeouts.
`include "atk_defs.vh"

module atk_seq_hole_timer (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [`ATK_TQ_W-1:0] now_tq,
    input  wire [         31:0] reorder_to,
    input  wire [         31:0] recover_to,
    input  wire                 load,           // a hole opens, revealed at load_tq
    input  wire                 raise,          // a heartbeat raises the mark, seen at load_tq
    input  wire [`ATK_TQ_W-1:0] load_tq,
    input  wire [          6:0] window,
    output reg                  immediate,      // holes are declared at once
    output reg                  zero_timeouts,
    output reg  [`ATK_TQ_W-1:0] reveal_tq,
    output reg                  gap_due,
    output reg                  lost_due
);

  localparam integer TQ_W = `ATK_TQ_W;
  localparam integer HALF_W = TQ_W / 2;
  localparam [2:0] SETTLE = 3'd2;

  // LIMITS
  // The timeouts are in ns and are compared in tq units of 0.25 ns.
  reg [33:0] gap_limit_reg;
  reg [34:0] lost_limit_reg;

  always @(posedge clk) begin
    gap_limit_reg  <= {reorder_to, 2'b00};
    lost_limit_reg <= {({1'b0, reorder_to} + {1'b0, recover_to}), 2'b00};
    if (rst) begin
      immediate <= 1'b1;
      zero_timeouts <= 1'b1;
    end else begin
      immediate <= window == 7'd0 || (reorder_to == 32'd0 && recover_to == 32'd0);
      zero_timeouts <= reorder_to == 32'd0 && recover_to == 32'd0;
    end
  end

  // REVEALING TIME
  // A later heartbeat takes over the time only when its own is earlier. The
  // modular compare is split in two half-width stages.
  reg raise_reg;
  reg [TQ_W-1:0] raise_tq_reg;
  reg [HALF_W:0] raise_lo_reg;
  reg raise_check_reg;
  wire [HALF_W:0] raise_hi = {1'b0, raise_tq_reg[TQ_W-1:HALF_W]} - {1'b0, reveal_tq[TQ_W-1:HALF_W]}
      - {{HALF_W{1'b0}}, raise_lo_reg[HALF_W]};
  wire raise_earlier = raise_hi[HALF_W-1];

  always @(posedge clk) begin
    if (raise) raise_tq_reg <= load_tq;
    raise_lo_reg <= {1'b0, raise_tq_reg[HALF_W-1:0]} - {1'b0, reveal_tq[HALF_W-1:0]};
    if (load) reveal_tq <= load_tq;
    else if (raise_check_reg && raise_earlier) reveal_tq <= raise_tq_reg;
    if (rst) begin
      raise_reg <= 1'b0;
      raise_check_reg <= 1'b0;
    end else begin
      raise_reg <= raise && !load;
      raise_check_reg <= raise_reg && !load;
    end
  end

  // AGE
  // The age now_tq - T is taken modulo 2^40 in two half-width stages and read
  // as signed, and a negative age counts as zero. The flags lag now by three
  // cycles and are held low after every change of T until the age is new.
  reg [HALF_W:0] age_lo_reg;
  reg [HALF_W-1:0] age_now_hi_reg;
  reg [HALF_W-1:0] age_reveal_hi_reg;
  reg [TQ_W-1:0] age_reg;
  reg [2:0] settle_reg;

  always @(posedge clk) begin
    age_lo_reg <= {1'b0, now_tq[HALF_W-1:0]} - {1'b0, reveal_tq[HALF_W-1:0]};
    age_now_hi_reg <= now_tq[TQ_W-1:HALF_W];
    age_reveal_hi_reg <= reveal_tq[TQ_W-1:HALF_W];
    age_reg <= {
      age_now_hi_reg - age_reveal_hi_reg - {{(HALF_W - 1) {1'b0}}, age_lo_reg[HALF_W]},
      age_lo_reg[HALF_W-1:0]
    };
  end

  wire [34:0] age_wide = age_reg[TQ_W-1] ? 35'd0 : age_reg[34:0];
  wire age_high = !age_reg[TQ_W-1] && age_reg[TQ_W-2:35] != {(TQ_W - 36) {1'b0}};
  wire gap_reached = age_high || age_wide >= {1'b0, gap_limit_reg};
  wire lost_reached = age_high || age_wide >= lost_limit_reg;
  wire changed = load || raise || raise_reg || raise_check_reg;

  always @(posedge clk) begin
    if (rst) begin
      settle_reg <= SETTLE;
      gap_due <= 1'b0;
      lost_due <= 1'b0;
    end else begin
      if (changed) settle_reg <= SETTLE;
      else if (settle_reg != 3'd0) settle_reg <= settle_reg - 1'b1;
      gap_due  <= !changed && settle_reg == 3'd0 && gap_reached;
      lost_due <= !changed && settle_reg == 3'd0 && lost_reached;
    end
  end

endmodule
