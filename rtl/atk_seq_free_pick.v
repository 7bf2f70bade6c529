// Lowest free entries of a table, one a requester, in requester order.
module atk_seq_free_pick #(
    parameter integer DEPTH = 96,
    parameter integer ID_W  = 7,
    parameter integer PICKS = 3
) (
    input  wire [     DEPTH-1:0] free,
    output reg  [     PICKS-1:0] pick_valid,
    output reg  [PICKS*ID_W-1:0] pick_id
);

  localparam [DEPTH-1:0] ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};

  always @(*) begin : picks
    integer pick;
    integer id;
    reg [DEPTH-1:0] left;
    reg [DEPTH-1:0] lowest;
    reg [ID_W-1:0] found;
    left = free;
    for (pick = 0; pick < PICKS; pick = pick + 1) begin
      lowest = left & (~left + ONE);
      found  = {ID_W{1'b0}};
      for (id = 0; id < DEPTH; id = id + 1) begin
        if (lowest[id]) found = found | id[ID_W-1:0];
      end
      pick_valid[pick] = |left;
      pick_id[pick*ID_W+:ID_W] = found;
      left = left & ~lowest;
    end
  end

endmodule
