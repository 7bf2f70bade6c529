`include "atk_defs.vh"

module tb;

`ifdef ATK_BUF_LARGE
  localparam int NUM_PORTS = 8;
  localparam int DATA_W = 128;
  localparam int NUM_FEEDS = 32;
  localparam int NUM_CELLS = 1024;
  localparam int NUM_BUF_BANKS = 16;
  // 25GbE: a 92-byte frame with preamble and gap is 35.84 ns, in 2.6 ns cycles (x100).
  localparam int FRAME_CYCLES_X100 = 1378;
  // Line rate in beats a cycle: 25 Gb/s over 128 bits at 384 MHz.
  localparam int LINE_RATE_PCT = 51;
`else
  localparam int NUM_PORTS = 4;
  localparam int DATA_W = 64;
  localparam int NUM_FEEDS = 8;
  localparam int NUM_CELLS = 256;
  localparam int NUM_BUF_BANKS = 8;
  // 10GbE: the same frame is 89.6 ns.
  localparam int FRAME_CYCLES_X100 = 3446;
  localparam int LINE_RATE_PCT = 41;
`endif

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int KEEP_W = DATA_W / 8;
  localparam int CELL_AW = $clog2(NUM_CELLS);
  localparam longint WATCHDOG = 4_000_000;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [NUM_PORTS-1:0] s_adm_valid;
  logic [NUM_PORTS-1:0] s_adm_ready;
  logic [NUM_PORTS*`ATK_FEED_W-1:0] s_adm_feed;
  logic [NUM_PORTS*`ATK_LINE_W-1:0] s_adm_line;
  logic [NUM_PORTS*`ATK_CNT16_W-1:0] s_adm_bytes;
  logic [NUM_PORTS-1:0] m_admr_valid;
  logic [NUM_PORTS-1:0] m_admr_ok;
  logic [NUM_PORTS-1:0] m_admr_quota;
  logic [NUM_PORTS*`ATK_CELL_W-1:0] m_admr_cell;
  logic [NUM_PORTS-1:0] s_pl_valid;
  logic [NUM_PORTS-1:0] s_pl_ready;
  logic [NUM_PORTS-1:0] s_pl_last;
  logic [NUM_PORTS*DATA_W-1:0] s_pl_data;
  logic [NUM_PORTS*KEEP_W-1:0] s_pl_keep;
  logic [NUM_FEEDS-1:0] s_po_valid;
  logic [NUM_FEEDS-1:0] s_po_ready;
  logic [NUM_FEEDS*`ATK_PO_W-1:0] s_po_data;
  logic [NUM_PORTS-1:0] s_abandon_valid;
  logic [NUM_PORTS*`ATK_CELL_W-1:0] s_abandon_cell;
  logic [NUM_PORTS*`ATK_FEED_W-1:0] s_abandon_feed;
  logic [NUM_FEEDS-1:0] feed_abandoned;
  logic [NUM_FEEDS*DATA_W-1:0] m_axis_tdata;
  logic [NUM_FEEDS*KEEP_W-1:0] m_axis_tkeep;
  logic [NUM_FEEDS-1:0] m_axis_tvalid;
  logic [NUM_FEEDS-1:0] m_axis_tready;
  logic [NUM_FEEDS-1:0] m_axis_tlast;
  logic [NUM_FEEDS*64-1:0] m_axis_tuser;
  logic [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed;
  logic init_done;
  logic [NUM_FEEDS*`ATK_CO_W-1:0] cnt_out;
  logic snapshot;
  logic [`ATK_CELLS_W-1:0] free_cells;
  logic [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells;
  logic [NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak;

  atk_pkt_buffer #(
      .NUM_PORTS    (NUM_PORTS),
      .DATA_W       (DATA_W),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_CELLS    (NUM_CELLS),
      .NUM_BUF_BANKS(NUM_BUF_BANKS)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .s_adm_valid  (s_adm_valid),
      .s_adm_ready  (s_adm_ready),
      .s_adm_feed   (s_adm_feed),
      .s_adm_line   (s_adm_line),
      .s_adm_bytes  (s_adm_bytes),
      .m_admr_valid (m_admr_valid),
      .m_admr_ok    (m_admr_ok),
      .m_admr_quota (m_admr_quota),
      .m_admr_cell  (m_admr_cell),
      .s_pl_valid   (s_pl_valid),
      .s_pl_ready   (s_pl_ready),
      .s_pl_last    (s_pl_last),
      .s_pl_data    (s_pl_data),
      .s_pl_keep    (s_pl_keep),
      .s_po_valid   (s_po_valid),
      .s_po_ready   (s_po_ready),
      .s_po_data    (s_po_data),
      .s_abandon_valid(s_abandon_valid),
      .s_abandon_cell(s_abandon_cell),
      .s_abandon_feed(s_abandon_feed),
      .feed_abandoned(feed_abandoned),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .cfg_feed     (cfg_feed),
      .init_done    (init_done),
      .cnt_out      (cnt_out),
      .snapshot     (snapshot),
      .free_cells   (free_cells),
      .feed_cells   (feed_cells),
      .feed_cells_peak(feed_cells_peak)
  );

  always #5 clk = ~clk;

  // PACKETS
  // Admission expectation: don't care, must pass, refused by quota, refused for cells.
  typedef enum int {
    ADM_ANY,
    ADM_OK,
    ADM_QUOTA,
    ADM_NO_CELLS
  } adm_expect_t;

  typedef struct {
    int id;
    int feed;
    int line;
    int port;
    int bytes_adm;
    int bytes_sent;
    int head_cell;
    int count;
    int first;
    bit gap;
    bit recovered;
    bit trunc_outcome;  // the sequencer marks the packet truncated
    int outcome_delay;
    bit late_outcome;  // outcome only after the last payload beat
    bit abandon;  // its port cut it off before its first message
    longint abandon_at;  // earliest cycle of the port's mark
    longint abandon_time;  // cycle the mark was sent
    longint start_time;
    longint req_time;
    longint resp_time;
    longint payload_time;
    longint outcome_time;
    adm_expect_t expect_adm;
  } packet_t;

  packet_t packets[int];
  int next_id;

  int gen_q[NUM_PORTS][$];
  int resp_q[NUM_PORTS][$];
  int pl_q[NUM_PORTS][$];
  int oc_q[NUM_FEEDS][$];
  int exp_q[NUM_FEEDS][$];
  int ab_q[NUM_PORTS][$];

  // Cell model: owning packet of every cell, cells held by every packet, and
  // the packet of every head cell.
  int cell_owner[NUM_CELLS];
  int cells_owned[int];
  int head_packet[NUM_CELLS];

  // TEST CONTROLS
  bit trace;
  longint cycle;
  int errors;
  int pl_valid_pct;
  int ready_pct;
  bit stall[NUM_FEEDS];
  bit hold_outcomes[NUM_FEEDS];
  bit allow_drop[NUM_FEEDS];
  bit check_no_pl_stall;
  int max_adm_wait;
  int adm_wait_limit;
  int max_outstanding;
  int latency_limit;
  bit latency_skip[NUM_FEEDS];
  longint max_latency;

  // SCOREBOARD COUNTS
  int streamed[NUM_FEEDS];
  int dropped[NUM_FEEDS];
  int discard_expected[NUM_FEEDS];
  int cnt_packets[NUM_FEEDS];
  int cnt_drops[NUM_FEEDS];
  int cnt_discards[NUM_FEEDS];
  int refused_quota;
  int refused_cells;
  int admitted;
  int total_streamed;
  int trunc_by_outcome;  // streamed with only the outcome marking truncation

  function automatic logic [7:0] payload_byte(int id, int k);
    if (k < 4) return id[8*k+:8];
    return 8'((id * 29) + (k * 7) + (k >> 5));
  endfunction

  // Only the first errors are printed. A fault that breaks every packet would
  // otherwise write gigabytes of log before the watchdog.
  localparam int SHOWN_ERRORS = 100;

  task automatic fail(string msg);
    errors++;
    if (errors <= SHOWN_ERRORS) $error("%0t: %s", $time, msg);
    if (errors == SHOWN_ERRORS) $display("further errors are counted and not shown");
  endtask

  // CONFIGURATION
  logic [`ATK_FT_W-1:0] feed_cfg[NUM_FEEDS];

  always_comb begin
    for (int f = 0; f < NUM_FEEDS; f++) begin
      cfg_feed[f*`ATK_FT_W+:`ATK_FT_W] = feed_cfg[f];
    end
  end

  task automatic set_feed(int f, bit out_en, int adm_quota, int out_quota);
    logic [`ATK_FT_W-1:0] e;
    e = '0;
    e[`ATK_FT_ENABLE] = 1'b1;
    e[`ATK_FT_LANE] = 3'(f % NUM_PORTS);
    e[`ATK_FT_OUT_EN] = out_en;
    e[`ATK_FT_ADM_QUOTA] = 11'(adm_quota);
    e[`ATK_FT_OUT_QUOTA] = 11'(out_quota);
    feed_cfg[f] = e;
  endtask

  task automatic default_config();
    for (int f = 0; f < NUM_FEEDS; f++) begin
      set_feed(f, 1'b1, 2047, 2047);
      stall[f] = 1'b0;
      hold_outcomes[f] = 1'b0;
      allow_drop[f] = 1'b0;
      latency_skip[f] = 1'b0;
    end
    pl_valid_pct = 100;
    ready_pct = 100;
    check_no_pl_stall = 1'b0;
    adm_wait_limit = 0;
    max_outstanding = 2;
    latency_limit = 0;
  endtask

  // STIMULUS
  function automatic int add_packet(int port, int feed, int bytes_adm, int bytes_sent, int count,
                                    int delay, longint start_time, adm_expect_t expect_adm);
    packet_t p;
    p.id = next_id;
    p.feed = feed;
    p.line = $urandom_range(0, 2);
    p.port = port;
    p.bytes_adm = bytes_adm;
    p.bytes_sent = bytes_sent;
    p.head_cell = -1;
    p.count = count;
    p.first = (count == 0) ? 0 : $urandom_range(0, 3);
    p.gap = ($urandom_range(0, 9) == 0);
    p.recovered = ($urandom_range(0, 9) == 0);
    p.trunc_outcome = ($urandom_range(0, 7) == 0);
    p.outcome_delay = delay;
    p.late_outcome = 1'b0;
    p.abandon = 1'b0;
    p.abandon_at = 0;
    p.abandon_time = 0;
    p.start_time = start_time;
    p.req_time = 0;
    p.resp_time = 0;
    p.payload_time = 0;
    p.outcome_time = 0;
    p.expect_adm = expect_adm;
    packets[next_id] = p;
    gen_q[port].push_back(next_id);
    next_id++;
    return p.id;
  endfunction

  function automatic int random_bytes();
    int r = $urandom_range(0, 99);
    if (r < 30) return $urandom_range(20, 64);
    if (r < 85) return $urandom_range(65, 1500);
    return $urandom_range(1501, 4000);
  endfunction

  task automatic random_traffic(int per_port, int feed_lo, int feed_hi, int zero_pct);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < per_port; k++) begin
        int bytes = random_bytes();
        int sent = bytes;
        int count = ($urandom_range(0, 99) < zero_pct) ? 0 : $urandom_range(1, 60);
        if ($urandom_range(0, 9) == 0 && bytes > 9) sent = $urandom_range(8, bytes - 1);
        void'(add_packet(p, $urandom_range(feed_lo, feed_hi), bytes, sent, count,
                         $urandom_range(0, 60), 0, ADM_ANY));
      end
    end
  endtask

  // ADMISSION DRIVERS
  logic adm_busy[NUM_PORTS];
  int adm_id[NUM_PORTS];
  longint adm_since[NUM_PORTS];

  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_adm
    always @(posedge clk) begin
      if (rst) begin
        s_adm_valid[gp] <= 1'b0;
        adm_busy[gp] = 1'b0;
      end else begin
        if (s_adm_valid[gp] && s_adm_ready[gp]) begin
          automatic int wait_cycles = int'(cycle - adm_since[gp]);
          if (wait_cycles > max_adm_wait) max_adm_wait = wait_cycles;
          if (adm_wait_limit != 0 && wait_cycles > adm_wait_limit) begin
            fail($sformatf("port %0d admission waited %0d cycles", gp, wait_cycles));
          end
          packets[adm_id[gp]].req_time = cycle;
          resp_q[gp].push_back(adm_id[gp]);
          adm_busy[gp] = 1'b0;
        end
        if (!adm_busy[gp] && gen_q[gp].size() > 0 && resp_q[gp].size() < max_outstanding &&
            packets[gen_q[gp][0]].start_time <= cycle) begin
          adm_id[gp] = gen_q[gp].pop_front();
          adm_busy[gp] = 1'b1;
          adm_since[gp] = cycle;
          s_adm_feed[gp*`ATK_FEED_W+:`ATK_FEED_W] <= 5'(packets[adm_id[gp]].feed);
          s_adm_line[gp*`ATK_LINE_W+:`ATK_LINE_W] <= 2'(packets[adm_id[gp]].line);
          s_adm_bytes[gp*16+:16] <= 16'(packets[adm_id[gp]].bytes_adm);
        end
        s_adm_valid[gp] <= adm_busy[gp];
      end
    end

    // Admission responses.
    always @(posedge clk) begin
      if (!rst && m_admr_valid[gp]) begin
        if (resp_q[gp].size() == 0) begin
          fail($sformatf("port %0d response without request", gp));
        end else begin
          automatic int id = resp_q[gp].pop_front();
          automatic adm_expect_t ex = packets[id].expect_adm;
          packets[id].resp_time = cycle;
          if (m_admr_ok[gp]) begin
            if (ex == ADM_QUOTA || ex == ADM_NO_CELLS) begin
              fail($sformatf("packet %0d admitted, refusal expected", id));
            end
            packets[id].head_cell = int'(m_admr_cell[gp*`ATK_CELL_W+:`ATK_CELL_W]);
            head_packet[packets[id].head_cell] = id;
            cell_take(packets[id].head_cell, id, "admitted");
            pl_q[gp].push_back(id);
            oc_q[packets[id].feed].push_back(id);
            admitted++;
          end else begin
            if (ex == ADM_OK) fail($sformatf("packet %0d of feed %0d refused (quota %0d), admission expected", id, packets[id].feed, m_admr_quota[gp]));
            if (ex == ADM_QUOTA && !m_admr_quota[gp]) begin
              fail($sformatf("packet %0d refused for cells, quota expected", id));
            end
            if (ex == ADM_NO_CELLS && m_admr_quota[gp]) begin
              fail($sformatf("packet %0d refused for quota, no cells expected", id));
            end
            if (m_admr_quota[gp]) refused_quota++;
            else refused_cells++;
            packets.delete(id);
          end
        end
      end
    end
  end

  // PAYLOAD DRIVERS
  logic pl_busy[NUM_PORTS];
  int pl_id[NUM_PORTS];
  int pl_beat[NUM_PORTS];

  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_pl
    always @(posedge clk) begin
      if (rst) begin
        s_pl_valid[gp] <= 1'b0;
        pl_busy[gp] = 1'b0;
      end else begin
        logic hold;
        hold = s_pl_valid[gp] && !s_pl_ready[gp];
        if (s_pl_valid[gp] && check_no_pl_stall && !s_pl_ready[gp]) begin
          fail($sformatf("port %0d payload stalled", gp));
        end
        if (s_pl_valid[gp] && s_pl_ready[gp]) begin
          if (s_pl_last[gp]) begin
            packets[pl_id[gp]].payload_time = cycle;
            pl_busy[gp] = 1'b0;
          end else begin
            pl_beat[gp]++;
          end
        end
        if (!pl_busy[gp] && pl_q[gp].size() > 0) begin
          pl_id[gp] = pl_q[gp].pop_front();
          pl_beat[gp] = 0;
          pl_busy[gp] = 1'b1;
        end
        if (!hold) begin
          if (pl_busy[gp] && $urandom_range(1, 100) <= pl_valid_pct) begin
            automatic int sent = packets[pl_id[gp]].bytes_sent;
            automatic int base = pl_beat[gp] * BEAT_BYTES;
            logic [DATA_W-1:0] data;
            logic [KEEP_W-1:0] keep;
            for (int b = 0; b < BEAT_BYTES; b++) begin
              data[8*b+:8] = (base + b < sent) ? payload_byte(pl_id[gp], base + b) : 8'h00;
              keep[b] = (base + b < sent);
            end
            s_pl_data[gp*DATA_W+:DATA_W] <= data;
            s_pl_keep[gp*KEEP_W+:KEEP_W] <= keep;
            s_pl_last[gp] <= (base + BEAT_BYTES >= sent);
            s_pl_valid[gp] <= 1'b1;
          end else begin
            s_pl_valid[gp] <= 1'b0;
          end
        end
      end
    end
  end

  // OUTCOME DRIVERS
  logic po_busy[NUM_FEEDS];
  int po_id[NUM_FEEDS];

  for (genvar gf = 0; gf < NUM_FEEDS; gf++) begin : g_po
    always @(posedge clk) begin
      if (rst) begin
        s_po_valid[gf] <= 1'b0;
        po_busy[gf] = 1'b0;
      end else begin
        if (s_po_valid[gf] && s_po_ready[gf]) begin
          automatic int id = po_id[gf];
          packets[id].outcome_time = cycle;
          if (packets[id].count != 0) begin
            if (feed_cfg[gf][`ATK_FT_OUT_EN]) exp_q[gf].push_back(id);
            else discard_expected[gf]++;
          end
          po_busy[gf] = 1'b0;
        end
        if (!po_busy[gf] && !hold_outcomes[gf] && oc_q[gf].size() > 0 &&
            cycle >= packets[oc_q[gf][0]].resp_time + packets[oc_q[gf][0]].outcome_delay &&
            (!packets[oc_q[gf][0]].late_outcome || packets[oc_q[gf][0]].payload_time != 0) &&
            (!packets[oc_q[gf][0]].abandon || (packets[oc_q[gf][0]].abandon_time != 0 &&
             cycle >= packets[oc_q[gf][0]].abandon_time + 3 + packets[oc_q[gf][0]].outcome_delay))) begin
          logic [`ATK_PO_W-1:0] po;
          automatic int id = oc_q[gf].pop_front();
          po = '0;
          po[`ATK_PO_CELL] = 10'(packets[id].head_cell);
          po[`ATK_PO_FIRST] = 16'(packets[id].first);
          po[`ATK_PO_COUNT] = 16'(packets[id].count);
          po[`ATK_PO_GAP] = packets[id].gap;
          po[`ATK_PO_RECOVERED] = packets[id].recovered;
          po[`ATK_PO_LINE] = 2'(packets[id].line);
          po[`ATK_PO_TRUNC] = packets[id].trunc_outcome;
          po_id[gf] = id;
          po_busy[gf] = 1'b1;
          s_po_data[gf*`ATK_PO_W+:`ATK_PO_W] <= po;
        end
        s_po_valid[gf] <= po_busy[gf];
      end
    end
  end

  // ABANDON MARKS
  // A port marks an abandoned packet by its head cell once it has its
  // admission response, and at least three cycles before its outcome.
  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_ab
    always @(posedge clk) begin
      if (rst) begin
        s_abandon_valid[gp] <= 1'b0;
      end else begin
        s_abandon_valid[gp] <= 1'b0;
        if (ab_q[gp].size() > 0 && packets[ab_q[gp][0]].resp_time != 0 &&
            cycle >= packets[ab_q[gp][0]].abandon_at) begin
          automatic int id = ab_q[gp].pop_front();
          packets[id].abandon_time = cycle + 1;
          s_abandon_valid[gp] <= 1'b1;
          s_abandon_cell[gp*`ATK_CELL_W+:`ATK_CELL_W] <= 10'(packets[id].head_cell);
          s_abandon_feed[gp*`ATK_FEED_W+:`ATK_FEED_W] <= 5'(packets[id].feed);
        end
      end
    end
  end

  // CELL MODEL
  // Each cell belongs to at most one packet, from its admission or its grant
  // to the writer until a lane frees it. A follow-on cell belongs to the
  // packet its writer holds at the grant.
  task automatic cell_take(int c, int id, string how);
    if (cell_owner[c] != 0) begin
      fail($sformatf("cell %0d %s for packet %0d while packet %0d owns it", c, how, id,
                     cell_owner[c]));
    end
    cell_owner[c] = id;
    if (!cells_owned.exists(id)) cells_owned[id] = 0;
    cells_owned[id]++;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        cell_owner[c] = 0;
        head_packet[c] = 0;
      end
      cells_owned.delete();
    end else begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (dut.free_valid[q] && dut.free_ready[q]) begin
          automatic int c = int'(dut.free_cell[q*CELL_AW+:CELL_AW]);
          if (cell_owner[c] == 0) begin
            fail($sformatf("cell %0d freed while no packet owns it", c));
          end else begin
            cells_owned[cell_owner[c]]--;
            cell_owner[c] = 0;
          end
        end
      end
    end
  end

  for (genvar gp = 0; gp < NUM_PORTS; gp++) begin : g_cell_grant
    always @(posedge clk) begin
      if (!rst && dut.alloc_grant[gp]) begin
        cell_take(int'(dut.alloc_cell), head_packet[dut.g_writer[gp].u_writer.ctx_head_reg],
                  "chained");
      end
    end
  end

  function automatic int cells_held(int id);
    return cells_owned.exists(id) ? cells_owned[id] : 0;
  endfunction

  // CONSUMERS AND STREAM CHECK
  byte rx_bytes[NUM_FEEDS][$];
  logic [63:0] rx_user[NUM_FEEDS];
  bit rx_busy[NUM_FEEDS];
  longint rx_first_time[NUM_FEEDS];
  longint last_end_time[NUM_FEEDS];
  bit gap_pending[NUM_FEEDS];

  task automatic check_packet(int f);
    int id_rx;
    int skipped;
    packet_t p;
    logic [63:0] user;
    bit gap_expected;
    if (rx_bytes[f].size() < 4) begin
      fail($sformatf("feed %0d packet of %0d bytes", f, rx_bytes[f].size()));
      return;
    end
    id_rx = {rx_bytes[f][3], rx_bytes[f][2], rx_bytes[f][1], rx_bytes[f][0]};
    skipped = 0;
    while (allow_drop[f] && exp_q[f].size() > 0 && exp_q[f][0] != id_rx) begin
      void'(exp_q[f].pop_front());
      skipped++;
    end
    dropped[f] += skipped;
    if (exp_q[f].size() == 0 || exp_q[f][0] != id_rx) begin
      fail($sformatf("feed %0d unexpected packet id %0d", f, id_rx));
      return;
    end
    void'(exp_q[f].pop_front());
    p = packets[id_rx];
    if (p.feed != f) fail($sformatf("packet %0d of feed %0d on feed %0d", id_rx, p.feed, f));
    if (rx_bytes[f].size() != p.bytes_sent) begin
      fail($sformatf("packet %0d length %0d, expected %0d", id_rx, rx_bytes[f].size(), p.bytes_sent));
    end else begin
      for (int k = 0; k < p.bytes_sent; k++) begin
        if (rx_bytes[f][k] != payload_byte(id_rx, k)) begin
          fail($sformatf("packet %0d byte %0d differs", id_rx, k));
          break;
        end
      end
    end
    gap_expected = p.gap || (skipped > 0) || gap_pending[f];
    gap_pending[f] = 1'b0;
    user = '0;
    user[15:0] = 16'(p.first);
    user[31:16] = 16'(p.count);
    user[32] = gap_expected;
    user[33] = p.recovered;
    user[34] = (p.bytes_sent < p.bytes_adm) || p.trunc_outcome;
    if (p.trunc_outcome && p.bytes_sent == p.bytes_adm) trunc_by_outcome++;
    if (rx_user[f] != user) begin
      fail($sformatf("packet %0d tuser %h, expected %h", id_rx, rx_user[f], user));
    end
    if (latency_limit != 0 && !latency_skip[f]) begin
      // Delivery order holds a complete packet behind an earlier one of its
      // feed, so the clock starts at the later of completion and the end of
      // the previous packet of the feed.
      longint done = (p.payload_time > p.outcome_time) ? p.payload_time : p.outcome_time;
      longint latency;
      if (last_end_time[f] > done) done = last_end_time[f];
      latency = rx_first_time[f] - done;
      if (latency > max_latency) max_latency = latency;
      if (latency > latency_limit) begin
        fail($sformatf("packet %0d of feed %0d started %0d cycles after completion", id_rx, f,
                       latency));
      end
    end
    last_end_time[f] = cycle;
    streamed[f]++;
    total_streamed++;
    packets.delete(id_rx);
  endtask

  for (genvar gf = 0; gf < NUM_FEEDS; gf++) begin : g_rx
    always @(posedge clk) begin
      if (rst) begin
        m_axis_tready[gf] <= 1'b0;
        rx_busy[gf] = 1'b0;
        rx_bytes[gf].delete();
      end else begin
        if (cnt_out[gf*`ATK_CO_W+`ATK_CO_PACKETS]) cnt_packets[gf]++;
        if (cnt_out[gf*`ATK_CO_W+`ATK_CO_OUT_DROP]) cnt_drops[gf]++;
        if (cnt_out[gf*`ATK_CO_W+`ATK_CO_DISCARD]) cnt_discards[gf]++;
        if (m_axis_tvalid[gf] && m_axis_tready[gf]) begin
          automatic logic [KEEP_W-1:0] keep = m_axis_tkeep[gf*KEEP_W+:KEEP_W];
          if (trace) $display("%0d feed %0d beat %h keep %h last %0d user %h", cycle, gf,
                              m_axis_tdata[gf*DATA_W+:DATA_W], keep, m_axis_tlast[gf],
                              m_axis_tuser[gf*64+:64]);
          if (!rx_busy[gf]) begin
            rx_user[gf] = m_axis_tuser[gf*64+:64];
            rx_first_time[gf] = cycle;
          end
          else if (m_axis_tuser[gf*64+:64] != 64'd0) fail($sformatf("feed %0d tuser past beat 0", gf));
          rx_busy[gf] = 1'b1;
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (keep[b]) rx_bytes[gf].push_back(m_axis_tdata[gf*DATA_W+8*b+:8]);
          end
          if (m_axis_tlast[gf]) begin
            check_packet(gf);
            rx_bytes[gf].delete();
            rx_busy[gf] = 1'b0;
          end
        end
        m_axis_tready[gf] <= !stall[gf] && ($urandom_range(1, 100) <= ready_pct);
      end
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL");
      $fatal(1, "watchdog expired");
    end
  end

  // OCCUPANCY MODEL
  // The testbench counts each feed's cells from the admissions it sees
  // answered and the frees and returns inside the buffer. An answered
  // admission is in the buffer's count in its response cycle, a free or a
  // return one cycle later, and the outputs show the count of the cycle
  // before. Sampling at the falling edge keeps the model clear of the
  // drivers, which all work on the rising edge.
  localparam int CELLS_W = `ATK_CELLS_W;
  int model_cells[NUM_FEEDS];  // the buffer's count in the cycle just modelled
  int model_release[NUM_FEEDS];  // frees and returns of that cycle
  int model_peak[NUM_FEEDS];
  bit model_filled;  // the fill was done in the cycle just modelled
  bit snapshot_enable;
  bit snapshot_request;
  int unsigned snapshot_rng;
  longint occupancy_checks;
  int peak_restarts;  // snapshots that brought a peak down

  always @(negedge clk) begin
    if (rst) begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        model_cells[f] = 0;
        model_release[f] = 0;
        model_peak[f] = 0;
      end
      model_filled = 1'b0;
      snapshot <= 1'b0;
    end else begin
      automatic int total = 0;
      automatic bit pulse;

      // OUTPUTS AGAINST THE MODEL
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (int'(feed_cells[f*CELLS_W+:CELLS_W]) != model_cells[f]) begin
          fail($sformatf("feed %0d CELLS %0d, expected %0d", f, feed_cells[f*CELLS_W+:CELLS_W],
                         model_cells[f]));
        end
        if (int'(feed_cells_peak[f*CELLS_W+:CELLS_W]) != model_peak[f]) begin
          fail($sformatf("feed %0d CELLS_PEAK %0d, expected %0d", f,
                         feed_cells_peak[f*CELLS_W+:CELLS_W], model_peak[f]));
        end
        total += model_cells[f];
      end
      if (model_filled && int'(free_cells) != NUM_CELLS - total) begin
        fail($sformatf("FREE_CELLS %0d, expected %0d", free_cells, NUM_CELLS - total));
      end
      occupancy_checks++;
      model_filled = init_done;

      // COUNTS OF THIS CYCLE
      for (int f = 0; f < NUM_FEEDS; f++) begin
        model_cells[f] -= model_release[f];
        model_release[f] = 0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (m_admr_valid[p] && m_admr_ok[p] && resp_q[p].size() > 0) begin
          automatic int id = resp_q[p][0];
          model_cells[packets[id].feed] += packet_cells(packets[id].bytes_adm);
        end
        if (dut.free_valid[p] && dut.free_ready[p]) begin
          model_release[int'(dut.free_feed[p*`ATK_FEED_W+:`ATK_FEED_W])]++;
        end
      end
      if (dut.ret_valid) model_release[int'(dut.ret_feed)] += int'(dut.ret_cells);

      // SNAPSHOT PULSES
      // One pulse in about 512 cycles from a generator of its own, so the
      // other stimulus keeps its random sequence. A pulse driven here is
      // taken at the next rising edge, so it belongs to this cycle.
      if (snapshot_rng == 0) snapshot_rng = 32'h2545_F491;
      snapshot_rng = snapshot_rng ^ (snapshot_rng << 13);
      snapshot_rng = snapshot_rng ^ (snapshot_rng >> 17);
      snapshot_rng = snapshot_rng ^ (snapshot_rng << 5);
      pulse = !snapshot && (snapshot_request || (snapshot_enable && snapshot_rng[8:0] == 9'd0));
      if (pulse) snapshot_request = 1'b0;
      snapshot <= pulse;

      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (model_cells[f] < 0) fail($sformatf("feed %0d model count below zero", f));
        if (pulse) begin
          if (model_peak[f] > model_cells[f]) peak_restarts++;
          model_peak[f] = model_cells[f];
        end else if (model_cells[f] > model_peak[f]) begin
          model_peak[f] = model_cells[f];
        end
      end
    end
  end

  // A pulse after the drain must bring every peak down to zero.
  task automatic check_drained_peaks(string name);
    snapshot_request = 1'b1;
    while (snapshot_request) @(posedge clk);
    wait_cycles(3);
    if (int'(free_cells) != NUM_CELLS) fail($sformatf("%s: FREE_CELLS %0d", name, free_cells));
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (feed_cells[f*CELLS_W+:CELLS_W] != '0) fail($sformatf("%s: feed %0d CELLS not 0", name, f));
      if (feed_cells_peak[f*CELLS_W+:CELLS_W] != '0) begin
        fail($sformatf("%s: feed %0d CELLS_PEAK %0d after a snapshot", name, f,
                       feed_cells_peak[f*CELLS_W+:CELLS_W]));
      end
    end
  endtask

  // DEBUG DUMP
  event dump_event;

  task automatic dump_state();
    for (int f = 0; f < NUM_FEEDS; f++) begin
      $display("feed %0d: expected %0d, outcomes %0d, list valid %0d done %0d pending %0d head %0d",
               f, exp_q[f].size(), oc_q[f].size(), dut.u_queue.q_valid_reg[f],
               dut.u_queue.q_hdone_reg[f], dut.u_queue.q_pending_reg[f], dut.u_queue.q_head_reg[f]);
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (oc_q[f].size() > 0)
        $display("feed %0d outcome head id %0d resp %0d delay %0d busy %0d valid %0d", f, oc_q[f][0],
                 packets[oc_q[f][0]].resp_time, packets[oc_q[f][0]].outcome_delay, po_busy[f],
                 s_po_valid[f]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d: gen %0d resp %0d pl %0d adm_busy %0d pl_busy %0d pl_id %0d beat %0d valid %0d ready %0d",
               p, gen_q[p].size(), resp_q[p].size(), pl_q[p].size(), adm_busy[p], pl_busy[p],
               pl_id[p], pl_beat[p], s_pl_valid[p], s_pl_ready[p]);
    end
    ->dump_event;
    @(posedge clk);
  endtask

  for (genvar gl = 0; gl < NUM_PORTS; gl++) begin : g_dump
    always @(dump_event) begin
      $display("lane %0d: walker %0d window %0d slots %b ready %b f1 %0d exp %0d pop_req %0d",
               gl, dut.g_lane[gl].u_lane.wk_active_reg, dut.g_lane[gl].u_lane.u_window.win_count_reg,
               dut.g_lane[gl].u_lane.u_stream.slot_busy_reg, dut.g_lane[gl].u_lane.u_stream.slot_ready_reg,
               dut.g_lane[gl].u_lane.f1_valid_reg, dut.g_lane[gl].u_lane.u_window.busy,
               dut.g_lane[gl].u_lane.pop_req_reg);
      $display("writer %0d: ctx %0d need %0d run %0d staged %0d lasts %0d queued %0d link_valid %0d",
               gl, dut.g_writer[gl].u_writer.ctx_valid_reg, dut.g_writer[gl].u_writer.need_cell_reg,
               dut.g_writer[gl].u_writer.run_reg, dut.g_writer[gl].u_writer.st_count_reg,
               dut.g_writer[gl].u_writer.st_lasts_reg, dut.g_writer[gl].u_writer.adm_count_reg,
               dut.g_writer[gl].u_writer.m_link_valid);
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (dut.g_lane[gl].u_lane.cur_active_reg[f] || dut.g_lane[gl].u_lane.u_stream.sl_count_reg[f] != 0)
          $display("  feed %0d: active %0d wait %0d cell %0d slots %0d", f,
                   dut.g_lane[gl].u_lane.cur_active_reg[f], dut.g_lane[gl].u_lane.cur_wait_reg[f],
                   dut.g_lane[gl].u_lane.cur_cell_reg[f], dut.g_lane[gl].u_lane.u_stream.sl_count_reg[f]);
      end
    end
  end

  // PHASE HELPERS
  function automatic bit tb_idle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (gen_q[p].size() != 0 || resp_q[p].size() != 0 || pl_q[p].size() != 0) return 0;
      if (adm_busy[p] || pl_busy[p]) return 0;
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (oc_q[f].size() != 0 || po_busy[f] || rx_busy[f]) return 0;
    end
    return 1;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int n);
    rst <= 1'b1;
    @(posedge clk);
    for (int k = 1; k < n; k++) begin
      @(posedge clk);
      if (s_adm_ready != '0 || s_pl_ready != '0 || s_po_ready != '0) fail("ready in reset");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      gen_q[p].delete();
      resp_q[p].delete();
      pl_q[p].delete();
    end
    for (int f = 0; f < NUM_FEEDS; f++) begin
      oc_q[f].delete();
      exp_q[f].delete();
      gap_pending[f] = 1'b0;
    end
    packets.delete();
    rst <= 1'b0;
    @(posedge clk);
    // First cycle after reset: nothing may be taken before the fill is done.
    if (s_adm_ready != '0 || s_pl_ready != '0) fail("ready straight after reset");
    while (!init_done) begin
      @(posedge clk);
      if (!init_done && s_adm_ready != '0) fail("admission ready before init_done");
    end
  endtask

  task automatic clear_counts();
    for (int f = 0; f < NUM_FEEDS; f++) begin
      streamed[f] = 0;
      dropped[f] = 0;
      discard_expected[f] = 0;
      cnt_packets[f] = 0;
      cnt_drops[f] = 0;
      cnt_discards[f] = 0;
    end
    refused_quota = 0;
    refused_cells = 0;
    admitted = 0;
    trunc_by_outcome = 0;
    max_adm_wait = 0;
    max_latency = 0;
  endtask

  // Waits for the traffic to finish and every cell to come back, then checks
  // the scoreboard and the counters.
  task automatic drain(string name);
    int stable = 0;
    longint start = cycle;
    for (int f = 0; f < NUM_FEEDS; f++) stall[f] = 1'b0;
    for (int f = 0; f < NUM_FEEDS; f++) hold_outcomes[f] = 1'b0;
    while (stable < 64) begin
      @(posedge clk);
      if (tb_idle() && dut.free_count == 12'(NUM_CELLS) && m_axis_tvalid == '0) stable++;
      else stable = 0;
      if (cycle - start > 400_000) begin
        dump_state();
        fail($sformatf("%s: no drain, free %0d", name, dut.free_count));
        break;
      end
    end
    if (dut.free_count != 12'(NUM_CELLS)) fail($sformatf("%s: %0d cells free", name, dut.free_count));
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (cell_owner[c] != 0) fail($sformatf("%s: cell %0d still held by packet %0d", name, c, cell_owner[c]));
    end
    if (feed_abandoned != '0) fail($sformatf("%s: abandoned packets shown after the drain", name));
    if (dut.avail_count != 12'(NUM_CELLS)) fail($sformatf("%s: %0d cells unreserved", name, dut.avail_count));
    for (int f = 0; f < NUM_FEEDS; f++) begin
      if (dut.feed_used[f*12+:12] != 12'd0) fail($sformatf("%s: feed %0d still uses cells", name, f));
      if (allow_drop[f]) begin
        dropped[f] += exp_q[f].size();
        exp_q[f].delete();
      end
      if (exp_q[f].size() != 0) fail($sformatf("%s: feed %0d missing %0d packets", name, f, exp_q[f].size()));
      if (cnt_packets[f] != streamed[f]) begin
        fail($sformatf("%s: feed %0d packet count %0d, streamed %0d", name, f, cnt_packets[f], streamed[f]));
      end
      if (cnt_drops[f] != dropped[f]) begin
        fail($sformatf("%s: feed %0d drop count %0d, missing %0d", name, f, cnt_drops[f], dropped[f]));
      end
      if (cnt_discards[f] != discard_expected[f]) begin
        fail($sformatf("%s: feed %0d discard count %0d, expected %0d", name, f, cnt_discards[f],
                       discard_expected[f]));
      end
    end
    begin
      int drops = 0;
      for (int f = 0; f < NUM_FEEDS; f++) drops += dropped[f];
      $display("%s: admitted %0d, streamed %0d, output drops %0d, refused quota %0d cells %0d, max admission wait %0d, max latency %0d, %0d cycles",
               name, admitted, total_streamed, drops, refused_quota, refused_cells, max_adm_wait,
               max_latency, cycle - start);
    end
    total_streamed = 0;
    check_drained_peaks(name);
  endtask

  // PHASES
  task automatic phase_random();
    default_config();
    clear_counts();
    pl_valid_pct = 80;
    ready_pct = 70;
    random_traffic(150, 0, NUM_FEEDS - 1, 25);
    drain("random");
    if (trunc_by_outcome == 0) fail("random: no packet truncated by its outcome alone");
  endtask

  task automatic phase_full_rate();
    default_config();
    clear_counts();
    random_traffic(150, 0, NUM_FEEDS - 1, 25);
    drain("full rate");
  endtask

  task automatic phase_quota();
    int feed = 1;
    default_config();
    clear_counts();
    max_outstanding = 1;
    set_feed(feed, 1'b1, 10, 2047);
    hold_outcomes[feed] = 1'b1;
    // 600 bytes take three cells: three fit in ten, then only a one-cell packet.
    for (int k = 0; k < 3; k++) void'(add_packet(0, feed, 600, 600, 1, 0, 0, ADM_OK));
    for (int k = 0; k < 3; k++) void'(add_packet(0, feed, 600, 600, 1, 0, 0, ADM_QUOTA));
    void'(add_packet(0, feed, 200, 200, 1, 0, 0, ADM_OK));
    void'(add_packet(0, feed, 20, 20, 1, 0, 0, ADM_QUOTA));
    while (gen_q[0].size() != 0 || resp_q[0].size() != 0) @(posedge clk);
    wait_cycles(50);
    drain("admission quota");
    if (refused_quota != 4) fail($sformatf("quota refusals %0d, expected 4", refused_quota));

    // No cells: 4,000 bytes take 16 cells, so NUM_CELLS / 16 packets fit.
    default_config();
    clear_counts();
    max_outstanding = 1;
    for (int f = 0; f < NUM_FEEDS; f++) hold_outcomes[f] = 1'b1;
    for (int k = 0; k < NUM_CELLS / 16; k++) begin
      void'(add_packet(0, k % NUM_FEEDS, 4000, 4000, 1, 0, 0, ADM_OK));
    end
    void'(add_packet(0, 0, 4000, 4000, 1, 0, 0, ADM_NO_CELLS));
    void'(add_packet(0, 1, 20, 20, 1, 0, 0, ADM_NO_CELLS));
    while (gen_q[0].size() != 0 || resp_q[0].size() != 0) @(posedge clk);
    wait_cycles(50);
    drain("no cells");
    if (refused_cells != 2) fail($sformatf("cell refusals %0d, expected 2", refused_cells));
  endtask

  task automatic phase_disabled();
    default_config();
    clear_counts();
    set_feed(2, 1'b0, 2047, 2047);
    ready_pct = 80;
    random_traffic(80, 0, NUM_FEEDS - 1, 20);
    drain("output disabled");
    if (discard_expected[2] == 0) fail("no packet of the disabled feed was delivered");
  endtask

  function automatic int packet_cells(int bytes);
    return (bytes <= 256) ? 1 : (bytes + 255) / 256;
  endfunction

  // The last feed's consumer takes the first beat of a long packet and then
  // stalls. Its output enable drops (or, for a disabled feed, the sequencer
  // sends count 0 outcomes for its packets still arriving) while the other
  // feeds carry line-rate traffic. The started packet must come out whole,
  // the later packets must be freed while the stream is stalled, and no
  // cell may come back before its packet's payload has ended.
  task automatic phase_disable_mid(bit feed_off);
    int feed = NUM_FEEDS - 1;
    int first_id;
    int late_ids[$];
    int early_outcomes = 0;
    longint start;
    string name = feed_off ? "feed disabled mid-packet" : "output disabled mid-packet";
    default_config();
    clear_counts();
    latency_limit = 300;
    latency_skip[feed] = 1'b1;
    pl_valid_pct = LINE_RATE_PCT;
    first_id = add_packet(0, feed, 4000, 4000, 5, 0, 0, ADM_OK);
    // Other feeds as in the stall phase, count 0 copies learning their count
    // at their end.
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 60; k++) begin
        int bytes = $urandom_range(20, 1500);
        int count = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 40);
        int id = add_packet(p, $urandom_range(0, NUM_FEEDS - 2), bytes, bytes, count,
                            $urandom_range(0, 20), 0, ADM_OK);
        packets[id].late_outcome = (count == 0);
      end
    end

    start = cycle;
    while (!rx_busy[feed]) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        fail($sformatf("%s: packet %0d never started", name, first_id));
        break;
      end
    end
    stall[feed] = 1'b1;
    if (!feed_off) set_feed(feed, 1'b0, 2047, 2047);

    // Later packets of the feed, on every port. With the output disabled they
    // deliver messages and are discarded, with the feed disabled they deliver
    // nothing and their outcomes come straight after admission.
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 2; k++) begin
        int bytes = (k == 0) ? 3000 : $urandom_range(40, 600);
        int count = feed_off ? 0 : $urandom_range(1, 20);
        late_ids.push_back(add_packet(p, feed, bytes, bytes, count, 0, cycle, ADM_OK));
      end
    end

    // Wait until every later packet has gone, with the stream still stalled.
    start = cycle;
    forever begin
      int arriving = 0;
      bit pending = 0;
      @(posedge clk);
      foreach (late_ids[k]) begin
        if (packets[late_ids[k]].outcome_time != 0 && packets[late_ids[k]].payload_time == 0) begin
          arriving += packet_cells(packets[late_ids[k]].bytes_adm);
        end
        if (packets[late_ids[k]].payload_time == 0 || packets[late_ids[k]].outcome_time == 0) begin
          pending = 1'b1;
        end
      end
      if (int'(dut.feed_used[feed*12+:12]) < arriving) begin
        fail($sformatf("%s: %0d cells held, %0d still arriving", name,
                       dut.feed_used[feed*12+:12], arriving));
      end
      if (!pending && int'(dut.feed_used[feed*12+:12]) <= packet_cells(4000)) break;
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: later packets not freed, %0d cells held", name,
                       dut.feed_used[feed*12+:12]));
        break;
      end
    end
    if (!rx_busy[feed]) fail($sformatf("%s: stream of the first packet ended early", name));
    foreach (late_ids[k]) begin
      if (packets[late_ids[k]].outcome_time < packets[late_ids[k]].payload_time) early_outcomes++;
    end
    if (feed_off && early_outcomes == 0) fail($sformatf("%s: no outcome before a payload end", name));

    stall[feed] = 1'b0;
    while (exp_q[feed].size() != 0) @(posedge clk);

    // The next packet after the discards streams without a gap marker.
    set_feed(feed, 1'b1, 2047, 2047);
    void'(add_packet(1, feed, 300, 300, 2, 0, cycle, ADM_OK));
    packets[next_id - 1].gap = 1'b0;
    drain(name);
    if (!feed_off && discard_expected[feed] != late_ids.size()) begin
      fail($sformatf("%s: %0d discards expected, %0d packets sent", name,
                     discard_expected[feed], late_ids.size()));
    end
    if (streamed[feed] != 2) fail($sformatf("%s: %0d packets streamed on the feed", name, streamed[feed]));
    latency_limit = 0;
  endtask

  // The last feed is disabled while one of its packets streams to a stalled
  // consumer, a complete one waits behind it, and packets arrive on every
  // port. The ports cut off every arriving packet that has released no
  // message yet: each is marked by its head cell and later gets a count 0
  // outcome, before or after its last payload beat. One packet that had
  // released messages before the disable keeps its outcome (count above 0,
  // at its payload end), as an open owner does. Every abandoned packet must
  // be freed while the consumer is still stalled, the feed must show
  // abandoned packets until then, and the feed is enabled again as soon as it
  // shows none. Other feeds carry line-rate traffic throughout.
  task automatic phase_feed_disable(bit out_kept);
    int feed = NUM_FEEDS - 1;
    int first_id;
    int waiting_id;
    int owner_id;
    int arriving[$];
    int abandoned_ids[$];
    int early = 0;
    int late = 0;
    int cut_before_admission = 0;
    longint start;
    string name = out_kept ? "feed disabled, output kept" : "feed disabled, output cleared";
    default_config();
    clear_counts();
    latency_limit = 300;
    latency_skip[feed] = 1'b1;
    pl_valid_pct = LINE_RATE_PCT;
    first_id = add_packet(0, feed, 4000, 4000, 5, 0, 0, ADM_OK);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 60; k++) begin
        int bytes = $urandom_range(20, 1500);
        int count = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 40);
        int id = add_packet(p, $urandom_range(0, NUM_FEEDS - 2), bytes, bytes, count,
                            $urandom_range(0, 20), 0, ADM_OK);
        packets[id].late_outcome = (count == 0);
      end
    end

    // mid-stream: the consumer takes the first beat and stalls
    start = cycle;
    while (!rx_busy[feed]) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        fail($sformatf("%s: packet %0d never started", name, first_id));
        break;
      end
    end
    stall[feed] = 1'b1;
    waiting_id = add_packet(1, feed, 700, 700, 3, 0, cycle, ADM_OK);
    while (packets[waiting_id].payload_time == 0 || packets[waiting_id].outcome_time == 0) begin
      @(posedge clk);
    end

    // mid-write: packets of the feed on every port, two a port
    owner_id = add_packet(0, feed, 2500, 2500, 4, 0, cycle, ADM_OK);
    packets[owner_id].late_outcome = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 2; k++) begin
        int bytes = (k == 0) ? 3000 : $urandom_range(40, 1200);
        automatic int id = add_packet(p, feed, bytes, bytes, $urandom_range(1, 20), 0, cycle,
                                      ADM_OK);
        packets[id].late_outcome = 1'b1;
        arriving.push_back(id);
      end
    end
    wait_cycles($urandom_range(30, 60));

    // Disable: every arriving packet that has no outcome and whose payload has
    // not ended is cut off. Its outcome comes three or more cycles after the
    // mark, at a random distance from its last payload beat.
    if (!out_kept) begin
      set_feed(feed, 1'b0, 2047, 2047);
      feed_cfg[feed][`ATK_FT_ENABLE] = 1'b0;
      if (exp_q[feed].size() > 0 && exp_q[feed][$] == waiting_id) begin
        void'(exp_q[feed].pop_back());
        discard_expected[feed]++;
      end
    end else begin
      feed_cfg[feed][`ATK_FT_ENABLE] = 1'b0;
    end
    foreach (arriving[k]) begin
      automatic int id = arriving[k];
      if (packets[id].payload_time == 0 && packets[id].outcome_time == 0) begin
        packets[id].abandon = 1'b1;
        packets[id].count = 0;
        packets[id].first = 0;
        packets[id].abandon_at = cycle + $urandom_range(0, 12);
        packets[id].late_outcome = $urandom_range(0, 1);
        packets[id].outcome_delay = $urandom_range(0, 40);
        if (packets[id].resp_time == 0) cut_before_admission++;
        ab_q[packets[id].port].push_back(id);
        abandoned_ids.push_back(id);
      end
    end
    if (abandoned_ids.size() == 0) fail($sformatf("%s: no packet was cut off", name));

    // Every abandoned packet goes while the stream stays stalled, and the feed
    // shows abandoned packets from the first mark until the free list has
    // taken the last of their cells.
    start = cycle;
    forever begin
      int unmarked = 0;
      int holding = 0;
      @(posedge clk);
      foreach (abandoned_ids[k]) begin
        automatic int id = abandoned_ids[k];
        if (packets[id].abandon_time == 0) unmarked++;
        else if (cells_held(id) != 0 && cycle > packets[id].abandon_time + 2) holding++;
      end
      if (holding != 0 && !feed_abandoned[feed]) begin
        fail($sformatf("%s: %0d abandoned packets hold cells while the feed shows none", name,
                       holding));
        break;
      end
      if (unmarked == 0 && holding == 0 && !feed_abandoned[feed]) break;
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: %0d abandoned packets unmarked, %0d holding cells, feed shows %0d", name,
                       unmarked, holding, feed_abandoned[feed]));
        break;
      end
    end
    if (!rx_busy[feed]) fail($sformatf("%s: stream of the first packet ended early", name));
    foreach (abandoned_ids[k]) begin
      automatic int id = abandoned_ids[k];
      if (packets[id].outcome_time < packets[id].payload_time) early++;
      else late++;
    end

    // Enabled again at once: new packets of the feed deliver behind the old
    // ones. A cleared output is set again only once the discards are done,
    // so that no packet is judged by an output enable it did not see.
    feed_cfg[feed][`ATK_FT_ENABLE] = 1'b1;
    if (!out_kept) begin
      start = cycle;
      while (packets[owner_id].outcome_time == 0 || cnt_discards[feed] != discard_expected[feed]) begin
        @(posedge clk);
        if (cycle - start > 100_000) begin
          dump_state();
          fail($sformatf("%s: discards %0d of %0d, owner outcome at %0d", name, cnt_discards[feed],
                         discard_expected[feed], packets[owner_id].outcome_time));
          break;
        end
      end
      feed_cfg[feed][`ATK_FT_OUT_EN] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      void'(add_packet(p, feed, 300 + 50 * p, 300 + 50 * p, 2, 0, cycle, ADM_OK));
    end
    wait_cycles(200);
    stall[feed] = 1'b0;
    drain(name);
    $display("%s: %0d packets cut off, %0d before admission, outcomes %0d before and %0d after the last payload beat",
             name, abandoned_ids.size(), cut_before_admission, early, late);
    if (early == 0 || late == 0) fail($sformatf("%s: outcomes only on one side of the payload end", name));
    latency_limit = 0;
  endtask

  // Line-rate traffic with feed 0 under a small output quota, first with every
  // consumer ready, then with feed 0 stalled. Other feeds must start each packet
  // within the same bound in both runs, and feed 0 must never be refused.
  task automatic phase_stall(bit stalled);
    default_config();
    clear_counts();
    // Feed 0 keeps within its admission quota only if output drops and the
    // freeing of its count 0 copies go on while its consumer is stalled.
    set_feed(0, 1'b1, 48 + (2 * NUM_PORTS + 2) * 6, 48);
    stall[0] = stalled;
    allow_drop[0] = stalled;
    latency_skip[0] = 1'b1;
    latency_limit = 300;
    pl_valid_pct = LINE_RATE_PCT;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 120; k++) begin
        // Feed 0 takes one packet in NUM_PORTS, about half a lane at line rate.
        int feed = ($urandom_range(1, NUM_PORTS) == 1) ? 0 : $urandom_range(1, NUM_FEEDS - 1);
        int bytes = $urandom_range(20, 1500);
        int count = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 40);
        int id = add_packet(p, feed, bytes, bytes, count, $urandom_range(0, 20), 0, ADM_OK);
        // A duplicate copy learns its count 0 at its end, as from the sequencer.
        packets[id].late_outcome = (count == 0);
      end
    end
    while (!tb_idle() || (stalled && exp_q[0].size() == 0)) @(posedge clk);
    wait_cycles(200);
    drain(stalled ? "feed 0 stalled" : "feed 0 ready");
    if (stalled && dropped[0] == 0) fail("stalled feed dropped nothing");
    if (!stalled && dropped[0] != 0) fail("feed 0 dropped packets with its consumer ready");
    latency_limit = 0;
  endtask

  // Back-to-back 92-byte frames of one 24-byte message on every port at line
  // rate: 46 payload bytes, one cell each, one delivered message.
  task automatic phase_min_packets(bit ab_pairs);
    longint t0;
    default_config();
    clear_counts();
    check_no_pl_stall = 1'b1;
    adm_wait_limit = NUM_PORTS + 2;
    latency_limit = 200;
    t0 = cycle + 10;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 400; k++) begin
        longint start = t0 + (longint'(k) * FRAME_CYCLES_X100) / 100;
        int feed = ab_pairs ? p / 2 : p;
        int count = (ab_pairs && (p % 2 == 1)) ? 0 : 1;
        void'(add_packet(p, feed, 46, 46, count, 4, start, ADM_OK));
      end
    end
    drain(ab_pairs ? "minimum packets, A/B pairs" : "minimum packets, one feed a port");
    check_no_pl_stall = 1'b0;
    adm_wait_limit = 0;
    latency_limit = 0;
  endtask

  task automatic phase_reset();
    default_config();
    clear_counts();
    pl_valid_pct = 90;
    ready_pct = 80;
    random_traffic(60, 0, NUM_FEEDS - 1, 25);
    wait_cycles($urandom_range(300, 900));
    do_reset(3);
    clear_counts();
    random_traffic(60, 0, NUM_FEEDS - 1, 25);
    drain("reset mid-traffic");
  endtask

  task automatic phase_single();
    default_config();
    clear_counts();
    for (int p = 0; p < NUM_PORTS; p++) void'(add_packet(p, p, 100 + 60 * p, 100 + 60 * p, 1, 0, 0, ADM_OK));
    drain("single packets");
  endtask

  // MAIN

  initial begin
    int seed;
    string phases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("phases=%s", phases)) phases = "all";
    cycle = 0;
    errors = 0;
    next_id = 1;
    s_adm_valid = '0;
    s_adm_feed = '0;
    s_adm_line = '0;
    s_adm_bytes = '0;
    s_pl_valid = '0;
    s_pl_last = '0;
    s_pl_data = '0;
    s_pl_keep = '0;
    s_po_valid = '0;
    s_po_data = '0;
    s_abandon_valid = '0;
    s_abandon_cell = '0;
    s_abandon_feed = '0;
    m_axis_tready = '0;
    default_config();
    clear_counts();
    total_streamed = 0;
    snapshot_enable = 1'b1;
    snapshot_request = 1'b0;
    snapshot_rng = 32'(seed);
    occupancy_checks = 0;
    peak_restarts = 0;
    wait_cycles(5);
    do_reset(4);

    trace = $test$plusargs("trace");
    if (phases == "single") phase_single();
    if (phases == "all" || phases == "random") phase_random();
    if (phases == "all" || phases == "full") phase_full_rate();
    if (phases == "all" || phases == "quota") phase_quota();
    if (phases == "all" || phases == "disabled") phase_disabled();
    if (phases == "all" || phases == "midpacket") begin
      phase_disable_mid(1'b0);
      phase_disable_mid(1'b1);
    end
    if (phases == "all" || phases == "feeddisable") begin
      phase_feed_disable(1'b1);
      phase_feed_disable(1'b0);
    end
    if (phases == "all" || phases == "stall") begin
      phase_stall(1'b0);
      phase_stall(1'b1);
    end
    if (phases == "all" || phases == "min") begin
      phase_min_packets(1'b0);
      phase_min_packets(1'b1);
    end
    if (phases == "all" || phases == "reset") phase_reset();

    $display("occupancy: %0d cycles checked, %0d peaks brought down by a snapshot",
             occupancy_checks, peak_restarts);
    if (peak_restarts == 0) fail("no snapshot brought a peak down");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
