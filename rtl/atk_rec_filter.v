// Match record filter by delay threshold and per-domain sampler.
`include "atk_defs.vh"

module atk_rec_filter #(
    parameter integer NUM_BANKS   = 8,
    parameter integer NUM_DOMAINS = 64
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [            NUM_BANKS-1:0] s_valid,
    input  wire [NUM_BANKS*`ATK_RING_W-1:0] s_ring,
    input  wire [ NUM_BANKS*`ATK_REC_W-1:0] s_data,
    input  wire [            NUM_BANKS-1:0] s_wait,
    input  wire [NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    output reg  [            NUM_BANKS-1:0] m_valid,
    output reg  [NUM_BANKS*`ATK_RING_W-1:0] m_ring,
    output reg  [ NUM_BANKS*`ATK_REC_W-1:0] m_data,
    output reg  [            NUM_BANKS-1:0] m_wait,
    output reg  [            NUM_BANKS-1:0] m_filtered
);

  localparam integer DOMAIN_IW = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam integer COUNT_W = 30;  // sampler position, k up to 30
  localparam integer RANK_W = $clog2(NUM_BANKS + 1);
  localparam [4:0] SAMPLE_OFF = 5'd31;
  localparam [7:0] DOMAIN_LIMIT = NUM_DOMAINS[7:0];

  // INPUT STAGE
  reg [NUM_BANKS-1:0] valid_reg;
  reg [NUM_BANKS*`ATK_RING_W-1:0] ring_reg;
  reg [NUM_BANKS*`ATK_REC_W-1:0] data_reg;
  reg [NUM_BANKS-1:0] wait_reg;
  reg [NUM_BANKS-1:0] match_reg;  // match record of an existing domain
  reg [NUM_BANKS*DOMAIN_IW-1:0] domain_reg;

  integer b;
  integer c;
  integer d;

  reg [NUM_BANKS-1:0] match_in;
  reg [NUM_BANKS*DOMAIN_IW-1:0] domain_in;
  // verilator lint_off UNUSEDSIGNAL // a few fields of the record are read
  reg [`ATK_REC_W-1:0] record;
  // verilator lint_on UNUSEDSIGNAL
  reg [7:0] record_domain;

  always @* begin
    match_in  = {NUM_BANKS{1'b0}};
    domain_in = {NUM_BANKS * DOMAIN_IW{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      record = s_data[b*`ATK_REC_W+:`ATK_REC_W];
      record_domain = record[`ATK_REC_DOMAIN];
      domain_in[b*DOMAIN_IW+:DOMAIN_IW] = record_domain[DOMAIN_IW-1:0];
      match_in[b] = s_valid[b] && (s_ring[b*`ATK_RING_W+:`ATK_RING_W] == `ATK_RING_MATCH) &&
          (record[`ATK_REC_KIND] == `ATK_RK_MATCH) && (record_domain < DOMAIN_LIMIT);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NUM_BANKS{1'b0}};
      match_reg <= {NUM_BANKS{1'b0}};
    end else begin
      valid_reg <= s_valid;
      match_reg <= match_in;
    end
  end

  always @(posedge clk) begin
    ring_reg   <= s_ring;
    data_reg   <= s_data;
    wait_reg   <= s_wait;
    domain_reg <= domain_in;
  end

  // SAMPLER COUNTERS
  // Records of one domain in one cycle take consecutive positions in bank
  // order, so the rank of a bank is the number of lower banks that carry a
  // match of the same domain.
  reg [COUNT_W-1:0] count_reg[0:NUM_DOMAINS-1];
  reg [RANK_W-1:0] rank[0:NUM_BANKS-1];
  reg [RANK_W-1:0] increment[0:NUM_DOMAINS-1];

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      rank[b] = {RANK_W{1'b0}};
      for (c = 0; c < b; c = c + 1) begin
        if (match_reg[c] &&
            (domain_reg[c*DOMAIN_IW+:DOMAIN_IW] == domain_reg[b*DOMAIN_IW+:DOMAIN_IW])) begin
          rank[b] = rank[b] + 1'b1;
        end
      end
    end
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
      increment[d] = {RANK_W{1'b0}};
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (match_reg[b] && (domain_reg[b*DOMAIN_IW+:DOMAIN_IW] == d[DOMAIN_IW-1:0])) begin
          increment[d] = increment[d] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
      if (rst || !cfg_domain[d*`ATK_DT_W+`ATK_DT_ENABLE]) begin
        count_reg[d] <= {COUNT_W{1'b0}};
      end else begin
        count_reg[d] <= count_reg[d] + {{(COUNT_W - RANK_W) {1'b0}}, increment[d]};
      end
    end
  end

  // DECISION
  // The sampler fires when count + rank is a multiple of 2^k. That is tested
  // as (count ^ -rank) & mask == 0 to keep the adder off the path.
  reg [NUM_BANKS-1:0] pass;
  // verilator lint_off UNUSEDSIGNAL // threshold and k of the domain entry are read
  reg [`ATK_DT_W-1:0] entry;
  // verilator lint_on UNUSEDSIGNAL
  reg [COUNT_W-1:0] position;
  reg [COUNT_W-1:0] target;
  reg [COUNT_W-1:0] mask;
  reg [4:0] sample_k;
  reg [`ATK_DELAY_W-1:0] delay;
  reg [`ATK_DELAY_W-1:0] threshold;
  reg fire;
  // verilator lint_off UNUSEDSIGNAL // the delay field is read
  reg [`ATK_REC_W-1:0] held;
  // verilator lint_on UNUSEDSIGNAL

  always @* begin
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      entry = cfg_domain[domain_reg[b*DOMAIN_IW+:DOMAIN_IW]*`ATK_DT_W+:`ATK_DT_W];
      position = count_reg[domain_reg[b*DOMAIN_IW+:DOMAIN_IW]];
      target = ~{{(COUNT_W - RANK_W) {1'b0}}, rank[b]} + 1'b1;
      sample_k = entry[`ATK_DT_SAMPLE_K];
      mask = ~({COUNT_W{1'b1}} << sample_k);
      held = data_reg[b*`ATK_REC_W+:`ATK_REC_W];
      delay = held[`ATK_REC_DELAY];
      threshold = entry[`ATK_DT_THRESHOLD];
      fire = (sample_k != SAMPLE_OFF) && (((position ^ target) & mask) == {COUNT_W{1'b0}});
      pass[b] = !match_reg[b] || fire || (delay >= threshold);
    end
  end

  // OUTPUT STAGE
  always @(posedge clk) begin
    if (rst) begin
      m_valid    <= {NUM_BANKS{1'b0}};
      m_filtered <= {NUM_BANKS{1'b0}};
    end else begin
      m_valid    <= valid_reg & pass;
      m_filtered <= valid_reg & ~pass;
    end
  end

  always @(posedge clk) begin
    m_ring <= ring_reg;
    m_data <= data_reg;
    m_wait <= wait_reg;
  end

endmodule
