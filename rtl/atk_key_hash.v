// Key hash of one port: CRC-64/ECMA-182 and CRC-32C over the key and domain, seeded per domain.
`include "atk_defs.vh"

module atk_key_hash #(
    parameter integer NUM_BANKS   = 8,
    parameter integer NUM_BUCKETS = 2048
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     key_valid,
    input  wire                     key_ok,
    input  wire [            255:0] key_data,
    input  wire [`ATK_DOMAIN_W-1:0] key_domain,
    input  wire [  `ATK_SLOT_W-1:0] key_slot,
    input  wire [             63:0] key_seed,
    output reg                      hash_valid,
    output reg                      hash_ok,
    output reg  [    `ATK_FP_W-1:0] hash_fp,
    output reg  [  `ATK_BANK_W-1:0] hash_bank,
    output reg  [`ATK_BUCKET_W-1:0] hash_bucket0,
    output reg  [`ATK_BUCKET_W-1:0] hash_bucket1,
    output reg  [`ATK_DOMAIN_W-1:0] hash_domain,
    output reg  [  `ATK_SLOT_W-1:0] hash_slot
);

  localparam [63:0] POLY64 = 64'h42F0_E1EB_A9EA_3693;
  localparam [31:0] POLY32 = 32'h1EDC_6F41;
  localparam integer DATA_BITS = 33 * 8;  // 32 key bytes and the domain byte
  localparam integer VEC64_W = 64 + DATA_BITS;
  localparam integer VEC32_W = 32 + DATA_BITS;
  localparam integer CHUNK_W = 42;
  localparam integer CHUNKS = (VEC64_W + CHUNK_W - 1) / CHUNK_W;
  localparam integer PAD_W = CHUNKS * CHUNK_W;
  localparam integer ROWS64 = 62;  // fingerprint, bank and first bucket
  localparam integer ROWS32 = 11;  // second bucket
  localparam integer BANK_LAST = NUM_BANKS - 1;
  localparam integer BUCKET_LAST = NUM_BUCKETS - 1;
  localparam [`ATK_BANK_W-1:0] BANK_MASK = BANK_LAST[`ATK_BANK_W-1:0];
  localparam [`ATK_BUCKET_W-1:0] BUCKET_MASK = BUCKET_LAST[`ATK_BUCKET_W-1:0];

  // CRC MATRICES
  // Both CRCs are linear in {data, seed}, so each result bit is the XOR of a
  // fixed set of input bits. The sets are worked out at elaboration by running
  // the MSB-first register on bit masks instead of bits; the logic is then
  // plain XOR trees, which a bit-serial loop did not become in synthesis.
  // Input vector: seed in the low bits, then byte b bit k at width + 8b + k.
  function automatic [64*VEC64_W-1:0] crc64_matrix;
    input [63:0] poly;
    integer b;
    integer k;
    integer row;
    reg [VEC64_W-1:0] feedback;
    begin
      for (row = 0; row < 64; row = row + 1) begin
        crc64_matrix[row*VEC64_W+:VEC64_W] = {{(VEC64_W - 1) {1'b0}}, 1'b1} << row;
      end
      for (b = 0; b < 33; b = b + 1) begin
        for (k = 7; k >= 0; k = k - 1) begin
          feedback = crc64_matrix[63*VEC64_W+:VEC64_W] ^
                     ({{(VEC64_W - 1) {1'b0}}, 1'b1} << (64 + b * 8 + k));
          for (row = 63; row > 0; row = row - 1) begin
            crc64_matrix[row*VEC64_W+:VEC64_W] = crc64_matrix[(row-1)*VEC64_W+:VEC64_W] ^
                                                 (poly[row] ? feedback : {VEC64_W{1'b0}});
          end
          crc64_matrix[0+:VEC64_W] = poly[0] ? feedback : {VEC64_W{1'b0}};
        end
      end
    end
  endfunction

  function automatic [32*VEC32_W-1:0] crc32_matrix;
    input [31:0] poly;
    integer b;
    integer k;
    integer row;
    reg [VEC32_W-1:0] feedback;
    begin
      for (row = 0; row < 32; row = row + 1) begin
        crc32_matrix[row*VEC32_W+:VEC32_W] = {{(VEC32_W - 1) {1'b0}}, 1'b1} << row;
      end
      for (b = 0; b < 33; b = b + 1) begin
        for (k = 7; k >= 0; k = k - 1) begin
          feedback = crc32_matrix[31*VEC32_W+:VEC32_W] ^
                     ({{(VEC32_W - 1) {1'b0}}, 1'b1} << (32 + b * 8 + k));
          for (row = 31; row > 0; row = row - 1) begin
            crc32_matrix[row*VEC32_W+:VEC32_W] = crc32_matrix[(row-1)*VEC32_W+:VEC32_W] ^
                                                 (poly[row] ? feedback : {VEC32_W{1'b0}});
          end
          crc32_matrix[0+:VEC32_W] = poly[0] ? feedback : {VEC32_W{1'b0}};
        end
      end
    end
  endfunction

  localparam [64*VEC64_W-1:0] MATRIX64 = crc64_matrix(POLY64);
  localparam [32*VEC32_W-1:0] MATRIX32 = crc32_matrix(POLY32);

  genvar row;
  genvar chunk;

  // STAGE 1: PARTIAL SUMS
  // Each result bit is split into chunks of 42 input bits, whose parities are
  // registered and folded in the second stage.
  wire [    DATA_BITS-1:0] data = {2'b00, key_domain, key_data};
  wire [        PAD_W-1:0] vec64 = {{(PAD_W - VEC64_W) {1'b0}}, data, key_seed};
  wire [        PAD_W-1:0] vec32 = {{(PAD_W - VEC32_W) {1'b0}}, data, key_seed[31:0]};

  reg  [ROWS64*CHUNKS-1:0] s1_part64_reg;
  reg  [ROWS32*CHUNKS-1:0] s1_part32_reg;
  reg                      s1_valid_reg;
  reg                      s1_ok_reg;
  reg  [              5:0] s1_domain_reg;
  reg  [              1:0] s1_slot_reg;

  generate
    for (row = 0; row < ROWS64; row = row + 1) begin : g_row64
      wire [PAD_W-1:0] mask = {{(PAD_W - VEC64_W) {1'b0}}, MATRIX64[row*VEC64_W+:VEC64_W]};
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        always @(posedge clk) begin
          s1_part64_reg[row*CHUNKS+chunk] <= ^(vec64[chunk*CHUNK_W+:CHUNK_W] & mask[chunk*CHUNK_W+:CHUNK_W]);
        end
      end
    end
    for (row = 0; row < ROWS32; row = row + 1) begin : g_row32
      wire [PAD_W-1:0] mask = {{(PAD_W - VEC32_W) {1'b0}}, MATRIX32[row*VEC32_W+:VEC32_W]};
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        always @(posedge clk) begin
          s1_part32_reg[row*CHUNKS+chunk] <= ^(vec32[chunk*CHUNK_W+:CHUNK_W] & mask[chunk*CHUNK_W+:CHUNK_W]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= key_valid;
    end
  end

  always @(posedge clk) begin
    s1_ok_reg     <= key_ok;
    s1_domain_reg <= key_domain;
    s1_slot_reg   <= key_slot;
  end

  // STAGE 2: FOLD
  wire [ROWS64-1:0] h64;
  wire [ROWS32-1:0] h32;

  generate
    for (row = 0; row < ROWS64; row = row + 1) begin : g_fold64
      assign h64[row] = ^s1_part64_reg[row*CHUNKS+:CHUNKS];
    end
    for (row = 0; row < ROWS32; row = row + 1) begin : g_fold32
      assign h32[row] = ^s1_part32_reg[row*CHUNKS+:CHUNKS];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      hash_valid <= 1'b0;
    end else begin
      hash_valid <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    hash_ok      <= s1_ok_reg;
    hash_fp      <= h64[47:0];
    hash_bank    <= h64[50:48] & BANK_MASK;
    hash_bucket0 <= h64[61:51] & BUCKET_MASK;
    hash_bucket1 <= h32[10:0] & BUCKET_MASK;
    hash_domain  <= s1_domain_reg;
    hash_slot    <= s1_slot_reg;
  end

endmodule
