// STREAM CASE
// Drives atk_fifo or atk_skid with random valid and ready and checks every
// output word, the count and the handshake timing against a queue model.
module tb_stream_case #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter bit IS_SKID = 1'b0,
    parameter int NUM_CYCLES = 6000,
    parameter int CASE_ID = 0
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  // RANDOM SOURCE
  // Every case runs its own xorshift generator from the top seed, so its
  // stimulus does not depend on the order in which the simulator runs
  // processes and is the same with and without macros.
  int unsigned rng;

  function automatic int unsigned next_random();
    if (rng == 0) begin
      rng = 32'h1;
    end
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  localparam int CAPACITY = IS_SKID ? 2 : DEPTH;
  localparam int CW = $clog2(DEPTH + 1);

  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [   CW-1:0] count;

  // DEVICE UNDER TEST
  if (IS_SKID) begin : g_skid
    atk_skid #(
        .WIDTH(WIDTH)
    ) dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );
    assign count = '0;
  end else begin : g_fifo
    atk_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .count  (count)
    );
  end

  // QUEUE MODEL
  logic [WIDTH-1:0] model       [CAPACITY];
  int               head;
  int               tail;
  int               held;

  int               cycle;
  int               pushes;
  int               pops;
  int               valid_pct;
  int               ready_pct;
  int               burst_pops;
  int               full_seen;
  logic             first_cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [127:0] bits;
    bits = {next_random(), next_random(), next_random(), next_random()};
    return bits[WIDTH-1:0];
  endfunction

  function automatic bit chance(int percent);
    return (next_random() % 100) < percent;
  endfunction

  task automatic report(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %m cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      rng = ((seed + 1) * 32'h9E3779B9) ^ (32'(CASE_ID + 1) * 32'h85EBCA6B);
      s_valid <= 1'b0;
      s_data  <= '0;
      m_ready <= 1'b0;
      head        = 0;
      tail        = 0;
      held        = 0;
      cycle       = 0;
      pushes      = 0;
      pops        = 0;
      valid_pct   = 50;
      ready_pct   = 50;
      burst_pops  = 0;
      full_seen   = 0;
      first_cycle = 1'b1;
      done <= 1'b0;
      errors = 0;
    end else begin

      // OUTPUT CHECKS
      if (!IS_SKID && int'(count) != held) begin
        report($sformatf("count %0d, model holds %0d", count, held));
      end
      if (m_valid != (held != 0)) begin
        report($sformatf("m_valid %0b, model holds %0d", m_valid, held));
      end
      if (!first_cycle && s_ready != (held < CAPACITY)) begin
        report($sformatf("s_ready %0b, model holds %0d of %0d", s_ready, held, CAPACITY));
      end

      if (m_valid && m_ready) begin
        if (held == 0) begin
          report("pop from an empty queue");
        end else begin
          if (m_data !== model[head]) begin
            report($sformatf("m_data %h, expected %h", m_data, model[head]));
          end
          head = (head + 1) % CAPACITY;
          held--;
        end
        pops++;
        if (cycle >= NUM_CYCLES / 2 + 100 && cycle < NUM_CYCLES / 2 + 300) begin
          burst_pops++;
        end
      end

      if (s_valid && s_ready) begin
        if (held == CAPACITY) begin
          report("push into a full queue");
        end else begin
          model[tail] = s_data;
          tail        = (tail + 1) % CAPACITY;
          held++;
        end
        pushes++;
      end

      if (held == CAPACITY && !s_ready) begin
        full_seen++;
      end

      // STIMULUS
      // First half random rates, then a stretch at full rate, then fill and
      // drain.
      if (cycle < NUM_CYCLES / 2) begin
        if (cycle % 400 == 0) begin
          valid_pct = 10 + 30 * (next_random() % 4);
          ready_pct = 10 + 30 * (next_random() % 4);
        end
      end else if (cycle < NUM_CYCLES / 2 + 300) begin
        valid_pct = 100;
        ready_pct = 100;
      end else if (cycle < NUM_CYCLES / 2 + 300 + 2 * CAPACITY + 20) begin
        valid_pct = 100;
        ready_pct = 0;
      end else if (cycle < NUM_CYCLES) begin
        valid_pct = 0;
        ready_pct = 100;
      end else begin
        valid_pct = 0;
        ready_pct = 100;
      end

      if (!(s_valid && !s_ready)) begin
        s_valid <= chance(valid_pct);
        s_data  <= random_word();
      end
      m_ready <= chance(ready_pct);

      // END OF CASE
      if (cycle == NUM_CYCLES + 2 * CAPACITY + 20) begin
        if (held != 0) begin
          report($sformatf("%0d words never delivered", held));
        end
        if (burst_pops != 200) begin
          report($sformatf("%0d pops in 200 cycles at full rate", burst_pops));
        end
        if (full_seen == 0) begin
          report("never filled");
        end
        $display("%m: %0d pushes, %0d pops, %0d errors", pushes, pops, errors);
        done <= 1'b1;
      end

      first_cycle = 1'b0;
      cycle++;
    end
  end

endmodule

// ARBITER CASE
// Compares every grant with a cyclic scan from the model pointer.
module tb_arb_case #(
    parameter int N = 4,
    parameter int NUM_CYCLES = 6000,
    parameter int CASE_ID = 0
) (
    input  logic        clk,
    input  logic        rst,
    input  int unsigned seed,
    output logic        done,
    output int          errors
);

  // RANDOM SOURCE
  // Every case runs its own xorshift generator from the top seed, so its
  // stimulus does not depend on the order in which the simulator runs
  // processes and is the same with and without macros.
  int unsigned rng;

  function automatic int unsigned next_random();
    if (rng == 0) begin
      rng = 32'h1;
    end
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;
  logic         grant_valid;

  atk_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  int           pointer;
  int           cycle;
  int           taken;
  int           req_pct;
  int           advance_pct;
  logic [N-1:0] expected;

  task automatic report(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %m cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [N-1:0] scan(logic [N-1:0] requests, int start);
    for (int step = 0; step < N; step++) begin
      if (requests[(start+step)%N]) begin
        return N'(1) << ((start + step) % N);
      end
    end
    return '0;
  endfunction

  function automatic logic [N-1:0] random_req(int percent);
    logic [N-1:0] value;
    for (int i = 0; i < N; i++) begin
      value[i] = (next_random() % 100) < percent;
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rng = ((seed + 1) * 32'h9E3779B9) ^ (32'(CASE_ID + 1) * 32'h85EBCA6B);
      req     <= '0;
      advance <= 1'b0;
      pointer     = 0;
      cycle       = 0;
      taken       = 0;
      req_pct     = 50;
      advance_pct = 50;
      done <= 1'b0;
      errors = 0;
    end else begin

      // GRANT CHECK
      expected = scan(req, pointer);
      if (grant !== expected) begin
        report($sformatf(
               "grant %b, expected %b (req %b, pointer %0d)", grant, expected, req, pointer));
      end
      if (grant_valid !== (req != '0)) begin
        report($sformatf("grant_valid %b with req %b", grant_valid, req));
      end

      if (advance) begin
        for (int i = 0; i < N; i++) begin
          if (expected[i]) begin
            pointer = (i + 1) % N;
          end
        end
        taken++;
      end

      // STIMULUS
      // The last quarter keeps every request up to check strict rotation.
      if (cycle % 300 == 0) begin
        req_pct     = 10 + 30 * (next_random() % 4);
        advance_pct = 20 + 40 * (next_random() % 3);
      end
      if (cycle >= (3 * NUM_CYCLES) / 4) begin
        req_pct     = 100;
        advance_pct = 100;
      end

      begin
        logic [N-1:0] next_req;
        next_req = random_req(req_pct);
        req     <= next_req;
        advance <= (next_req != '0) && ((next_random() % 100) < advance_pct);
      end

      if (cycle == NUM_CYCLES) begin
        $display("%m: %0d grants taken, %0d errors", taken, errors);
        done <= 1'b1;
      end
      cycle++;
    end
  end

endmodule

// RAM CASE
// Random reads and writes on one wrapper, checked against an array model
// that returns the old word when a read meets a write.
module tb_ram_case #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 64,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int NUM_CYCLES = 6000,
    parameter int CASE_ID = 0
) (
    input  logic               clk,
    input  logic               rst,
    input  int unsigned        seed,
    output logic               done,
    output int                 errors,
    output logic        [31:0] signature
);

  // RANDOM SOURCE
  // Every case runs its own xorshift generator from the top seed, so its
  // stimulus does not depend on the order in which the simulator runs
  // processes and is the same with and without macros.
  int unsigned rng;

  function automatic int unsigned next_random();
    if (rng == 0) begin
      rng = 32'h1;
    end
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  localparam int AW = $clog2(DEPTH);

  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  // DEVICE UNDER TEST
  // The single-port wrapper takes its address from the write side when
  // writing and from the read side otherwise.
  if (SINGLE_PORT) begin : g_1rw
    atk_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .en     (wr_en | rd_en),
        .we     (wr_en),
        .addr   (wr_en ? wr_addr : rd_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_1r1w
    atk_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  // ARRAY MODEL
  logic [WIDTH-1:0] model          [DEPTH];
  bit               known          [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  int               cycle;
  int               reads;
  int               compared;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [255:0] bits;
    for (int i = 0; i < 8; i++) begin
      bits[i*32+:32] = next_random();
    end
    return bits[WIDTH-1:0];
  endfunction

  function automatic logic [AW-1:0] random_addr();
    return AW'(next_random() % DEPTH);
  endfunction

  task automatic report(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %m cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      rng = ((seed + 1) * 32'h9E3779B9) ^ (32'(CASE_ID + 1) * 32'h85EBCA6B);
      wr_en   <= 1'b0;
      rd_en   <= 1'b0;
      wr_addr <= '0;
      rd_addr <= '0;
      wr_data <= '0;
      expected_known = 1'b0;
      cycle          = 0;
      reads          = 0;
      compared       = 0;
      collisions     = 0;
      signature      = 32'h1;
      for (int i = 0; i < DEPTH; i++) begin
        known[i] = 1'b0;
      end
      done <= 1'b0;
      errors = 0;
    end else begin

      // READ CHECK
      // Data from the last read must stay on the port until the next read.
      if (expected_known) begin
        compared++;
        if (rd_data !== expected) begin
          report($sformatf("rd_data %h, expected %h", rd_data, expected));
        end
      end

      if (rd_en) begin
        expected       = model[rd_addr];
        expected_known = known[rd_addr];
        reads++;
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
        end
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end
      if (expected_known) begin
        signature = {signature[30:0], 1'b0} ^ (signature[31] ? 32'h04C11DB7 : 32'h0);
        for (int i = 0; i < WIDTH; i += 32) begin
          signature = signature ^ 32'(expected >> i);
        end
      end

      // STIMULUS
      // The first DEPTH cycles write every word once. After that reads and
      // writes are random and a fifth of the reads hit the write address.
      if (cycle < DEPTH) begin
        wr_en   <= 1'b1;
        wr_addr <= AW'(cycle);
        wr_data <= random_word();
        rd_en   <= 1'b0;
      end else if (cycle < NUM_CYCLES) begin
        logic          write;
        logic          read;
        logic [AW-1:0] address;
        write   = (next_random() % 100) < 40;
        read    = (next_random() % 100) < 50;
        address = random_addr();
        if (SINGLE_PORT && write) begin
          read = 1'b0;
        end
        wr_en   <= write;
        wr_addr <= address;
        wr_data <= random_word();
        rd_en   <= read;
        rd_addr <= (!SINGLE_PORT && (next_random() % 5) == 0) ? address : random_addr();
      end else begin
        wr_en <= 1'b0;
        rd_en <= 1'b0;
      end

      if (cycle == NUM_CYCLES + 4) begin
        if (!SINGLE_PORT && collisions == 0) begin
          report("no read met a write");
        end
        $display("%m: %0d reads, %0d compares, %0d collisions, signature %h, %0d errors", reads,
                 compared, collisions, signature, errors);
        done <= 1'b1;
      end
      cycle++;
    end
  end

endmodule

// TOP
module tb;

  localparam int NUM_CASES = 27;
  localparam int WATCHDOG_CYCLES = 100000;

  logic                        clk = 1'b0;
  logic                        rst = 1'b1;
  logic        [NUM_CASES-1:0] done;
  int                          errors          [NUM_CASES];
  logic        [         31:0] signature       [NUM_CASES];
  int                          cycles;
  bit                          finished = 1'b0;
  int unsigned                 seed;

  always #5 clk = ~clk;

  // STREAM CASES
  tb_stream_case #(
      .WIDTH  (8),
      .DEPTH  (2),
      .CASE_ID(0)
  ) fifo_2x8 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[0]),
      .errors(errors[0])
  );
  tb_stream_case #(
      .WIDTH  (16),
      .DEPTH  (3),
      .CASE_ID(1)
  ) fifo_3x16 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[1]),
      .errors(errors[1])
  );
  tb_stream_case #(
      .WIDTH  (32),
      .DEPTH  (16),
      .CASE_ID(2)
  ) fifo_16x32 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[2]),
      .errors(errors[2])
  );
  tb_stream_case #(
      .WIDTH  (16),
      .DEPTH  (512),
      .CASE_ID(3)
  ) fifo_512x16 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[3]),
      .errors(errors[3])
  );
  tb_stream_case #(
      .WIDTH  (70),
      .DEPTH  (100),
      .CASE_ID(4)
  ) fifo_100x70 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[4]),
      .errors(errors[4])
  );
  tb_stream_case #(
      .WIDTH  (8),
      .IS_SKID(1'b1),
      .CASE_ID(5)
  ) skid_8 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[5]),
      .errors(errors[5])
  );
  tb_stream_case #(
      .WIDTH  (33),
      .IS_SKID(1'b1),
      .CASE_ID(6)
  ) skid_33 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[6]),
      .errors(errors[6])
  );
  tb_stream_case #(
      .WIDTH  (12),
      .DEPTH  (4),
      .CASE_ID(24)
  ) fifo_4x12 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[24]),
      .errors(errors[24])
  );
  tb_stream_case #(
      .WIDTH  (9),
      .DEPTH  (5),
      .CASE_ID(25)
  ) fifo_5x9 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[25]),
      .errors(errors[25])
  );

  // ARBITER CASES
  tb_arb_case #(
      .N(1),
      .CASE_ID(7)
  ) arb_1 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[7]),
      .errors(errors[7])
  );
  tb_arb_case #(
      .N(2),
      .CASE_ID(8)
  ) arb_2 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[8]),
      .errors(errors[8])
  );
  tb_arb_case #(
      .N(3),
      .CASE_ID(9)
  ) arb_3 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[9]),
      .errors(errors[9])
  );
  tb_arb_case #(
      .N(5),
      .CASE_ID(10)
  ) arb_5 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[10]),
      .errors(errors[10])
  );
  tb_arb_case #(
      .N(8),
      .CASE_ID(11)
  ) arb_8 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[11]),
      .errors(errors[11])
  );

  // RAM CASES
  // Sizes above 4096 bits exercise the macro mapping when it is selected.
  tb_ram_case #(
      .WIDTH  (8),
      .DEPTH  (16),
      .CASE_ID(12)
  ) r1w1_16x8 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[12]),
      .errors(errors[12]),
      .signature(signature[12])
  );
  tb_ram_case #(
      .WIDTH  (64),
      .DEPTH  (128),
      .CASE_ID(13)
  ) r1w1_128x64 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[13]),
      .errors(errors[13]),
      .signature(signature[13])
  );
  tb_ram_case #(
      .WIDTH  (100),
      .DEPTH  (300),
      .CASE_ID(14)
  ) r1w1_300x100 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[14]),
      .errors(errors[14]),
      .signature(signature[14])
  );
  tb_ram_case #(
      .WIDTH(40),
      .DEPTH(2048),
      .NUM_CYCLES(12000),
      .CASE_ID(15)
  ) r1w1_2048x40 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[15]),
      .errors(errors[15]),
      .signature(signature[15])
  );
  tb_ram_case #(
      .WIDTH  (46),
      .DEPTH  (32),
      .CASE_ID(16)
  ) r1w1_32x46 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[16]),
      .errors(errors[16]),
      .signature(signature[16])
  );
  tb_ram_case #(
      .WIDTH  (90),
      .DEPTH  (50),
      .CASE_ID(17)
  ) r1w1_50x90 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[17]),
      .errors(errors[17]),
      .signature(signature[17])
  );
  tb_ram_case #(
      .WIDTH  (138),
      .DEPTH  (32),
      .CASE_ID(26)
  ) r1w1_32x138 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[26]),
      .errors(errors[26]),
      .signature(signature[26])
  );
  tb_ram_case #(
      .WIDTH(8),
      .DEPTH(16),
      .SINGLE_PORT(1'b1),
      .CASE_ID(18)
  ) r1rw_16x8 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[18]),
      .errors(errors[18]),
      .signature(signature[18])
  );
  tb_ram_case #(
      .WIDTH(100),
      .DEPTH(300),
      .SINGLE_PORT(1'b1),
      .CASE_ID(19)
  ) r1rw_300x100 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[19]),
      .errors(errors[19]),
      .signature(signature[19])
  );
  tb_ram_case #(
      .WIDTH(64),
      .DEPTH(1024),
      .SINGLE_PORT(1'b1),
      .CASE_ID(20)
  ) r1rw_1024x64 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[20]),
      .errors(errors[20]),
      .signature(signature[20])
  );
  tb_ram_case #(
      .WIDTH(39),
      .DEPTH(2048),
      .SINGLE_PORT(1'b1),
      .NUM_CYCLES(12000),
      .CASE_ID(21)
  ) r1rw_2048x39 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[21]),
      .errors(errors[21]),
      .signature(signature[21])
  );
  tb_ram_case #(
      .WIDTH(256),
      .DEPTH(64),
      .SINGLE_PORT(1'b1),
      .CASE_ID(22)
  ) r1rw_64x256 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[22]),
      .errors(errors[22]),
      .signature(signature[22])
  );
  tb_ram_case #(
      .WIDTH(130),
      .DEPTH(256),
      .SINGLE_PORT(1'b1),
      .CASE_ID(23)
  ) r1rw_256x130 (
      .clk(clk),
      .rst(rst),
      .seed(seed),
      .done(done[23]),
      .errors(errors[23]),
      .signature(signature[23])
  );

  for (genvar i = 0; i < 12; i++) begin : g_no_signature
    assign signature[i] = '0;
  end
  assign signature[24] = '0;
  assign signature[25] = '0;

  // RESET AND SEED
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("seed %0d", seed);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
  end

  // COMPLETION AND WATCHDOG
  always @(posedge clk) begin
    if (rst) begin
      cycles <= 0;
    end else begin
      cycles <= cycles + 1;
      if (&done && !finished) begin
        int total;
        logic [31:0] ram_signature;
        total = 0;
        ram_signature = '0;
        for (int i = 0; i < NUM_CASES; i++) begin
          total += errors[i];
          ram_signature = {ram_signature[26:0], ram_signature[31:27]} ^ signature[i];
        end
        $display("RAM signature %h", ram_signature);
        finished = 1'b1;
        if (total == 0) begin
          $display("PASS");
          $finish;
        end else begin
          $display("FAIL");
          $fatal(1, "%0d errors", total);
        end
      end
      if (cycles == WATCHDOG_CYCLES) begin
        $display("FAIL");
        $fatal(1, "watchdog: done %b after %0d cycles", done, cycles);
      end
    end
  end

  final begin
    if (!finished) begin
      $display("FAIL");
    end
  end

endmodule
