`include "atk_defs.vh"

module tb;

  parameter integer DATA_W = 128;
  parameter integer NUM_FEEDS = 32;
  parameter integer NUM_BANKS = 8;
  parameter integer NUM_BUCKETS = 2048;
  parameter integer NUM_DOMAINS = 64;
  parameter integer NUM_TEMPLATES = 64;

  localparam integer PORT = 1;
  localparam integer KEEP_W = DATA_W / 8;
  localparam integer BEAT_W = DATA_W + 64 + KEEP_W + 1 + 16;
  localparam integer PL_W = DATA_W + KEEP_W + 1;
  localparam integer MAX_BEATS = 1 << 17;
  localparam integer MAX_ITEMS = 1 << 16;
  localparam integer META_N = 19;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic enable = 1'b0;

  always #1 clk = ~clk;

  // STIMULUS AND EXPECTED STREAMS
  logic [        BEAT_W-1:0] beats         [MAX_BEATS];
  logic [   `ATK_EV_W-1:0]   exp_ev        [MAX_ITEMS];
  logic [              22:0] exp_adm       [MAX_ITEMS];
  logic [              11:0] exp_admr      [MAX_ITEMS];
  logic [          PL_W-1:0] exp_pl        [MAX_ITEMS];
  logic [         127+31:0]  exp_jop       [MAX_ITEMS];
  logic [               2:0] exp_vd        [MAX_ITEMS];  // bit 2: no verdict
  logic [             255:0] exp_rec       [MAX_ITEMS];
  logic [              31:0] meta          [META_N];
  logic [      64*`ATK_GT_W-1:0] cfg_group_mem [1];
  logic [NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed_mem [1];
  logic [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template_mem [1];
  logic [NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain_mem [1];
  logic [         `ATK_PT_W-1:0] cfg_port_mem [1];
  longint unsigned   accept_cycle  [MAX_BEATS];

  string dir;
  int seed;
  int pl_stall;
  int jop_stall;
  int adm_stall;
  int adm_lat;
  int start_stall;
  int no_drop;
  int lat_limit;
  int max_cycles;
  int errors = 0;

  // DUT
  logic [                 DATA_W-1:0] s_axis_tdata;
  logic [                 KEEP_W-1:0] s_axis_tkeep;
  logic                               s_axis_tvalid;
  logic                               s_axis_tready;
  logic                               s_axis_tlast;
  logic [                       63:0] s_axis_tuser;
  logic [              `ATK_PT_W-1:0] cfg_port;
  logic [           64*`ATK_GT_W-1:0] cfg_group;
  logic [    NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed;
  logic [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template;
  logic [  NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain;
  logic                               m_sof_valid;
  logic [                       63:0] m_sof_ts;
  logic                               m_ev_valid;
  logic [              `ATK_EV_W-1:0] m_ev_data;
  logic [            NUM_FEEDS*3-1:0] s_vd_valid;
  logic [          NUM_FEEDS*3*2-1:0] s_vd_data;
  logic                               m_adm_valid;
  logic                               m_adm_ready;
  logic [                        4:0] m_adm_feed;
  logic [                        1:0] m_adm_line;
  logic [                       15:0] m_adm_bytes;
  logic                               s_admr_valid;
  logic                               s_admr_ok;
  logic                               s_admr_quota;
  logic [                        9:0] s_admr_cell;
  logic                               start_request;
  logic                               start_grant;
  logic                               m_pl_valid;
  logic                               m_pl_ready;
  logic [                 DATA_W-1:0] m_pl_data;
  logic [                 KEEP_W-1:0] m_pl_keep;
  logic                               m_pl_last;
  logic                               m_jop_valid;
  logic                               m_jop_ready;
  logic [             `ATK_JOP_W-1:0] m_jop_data;
  logic                               m_rec_valid;
  logic [                      255:0] m_rec_data;
  logic                               m_abandon_valid;
  logic [            `ATK_CELL_W-1:0] m_abandon_cell;
  logic [            `ATK_FEED_W-1:0] m_abandon_feed;
  logic [                NUM_FEEDS-1:0] abandoning;
  logic [              `ATK_CP_W-1:0] cnt_port;

  atk_port_ingress #(
      .DATA_W       (DATA_W),
      .PORT         (PORT),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_BANKS    (NUM_BANKS),
      .NUM_BUCKETS  (NUM_BUCKETS),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TEMPLATES(NUM_TEMPLATES)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .enable       (enable),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .cfg_port     (cfg_port),
      .cfg_group    (cfg_group),
      .cfg_feed     (cfg_feed),
      .cfg_template (cfg_template),
      .cfg_domain   (cfg_domain),
      .now_ts       (64'd0),
      .m_sof_valid  (m_sof_valid),
      .m_sof_ts     (m_sof_ts),
      .m_ev_valid   (m_ev_valid),
      .m_ev_data    (m_ev_data),
      .s_vd_valid   (s_vd_valid),
      .s_vd_data    (s_vd_data),
      .m_adm_valid  (m_adm_valid),
      .m_adm_ready  (m_adm_ready),
      .m_adm_feed   (m_adm_feed),
      .m_adm_line   (m_adm_line),
      .m_adm_bytes  (m_adm_bytes),
      .s_admr_valid (s_admr_valid),
      .s_admr_ok    (s_admr_ok),
      .s_admr_quota (s_admr_quota),
      .s_admr_cell  (s_admr_cell),
      .start_request(start_request),
      .start_grant  (start_grant),
      .m_pl_valid   (m_pl_valid),
      .m_pl_ready   (m_pl_ready),
      .m_pl_data    (m_pl_data),
      .m_pl_keep    (m_pl_keep),
      .m_pl_last    (m_pl_last),
      .m_jop_valid  (m_jop_valid),
      .m_jop_ready  (m_jop_ready),
      .m_jop_data   (m_jop_data),
      .m_rec_valid  (m_rec_valid),
      .m_rec_data   (m_rec_data),
      .m_abandon_valid(m_abandon_valid),
      .m_abandon_cell (m_abandon_cell),
      .m_abandon_feed (m_abandon_feed),
      .abandoning     (abandoning),
      .cnt_port     (cnt_port)
  );

  // COUNTS
  int n_beats, n_ev, n_adm, n_pl, n_jop, n_rec, n_vd;
  int bi = 0, ei = 0, ai = 0, ri = 0, pi = 0, ji = 0, ci = 0, vi = 0, si = 0, fi = 0;
  int gap_left = 0;
  bit beat_fired = 1'b0;
  bit frame_open = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned counters[`ATK_CP_W];
  int lat_max = 0;
  int lat_min = 1 << 30;
  longint unsigned lat_sum = 0;
  int lat_n = 0;
  longint unsigned sof_expected[$];
  int reset_beats = 0;
  int reset_left = 0;
  int resets = 0;
  string dir2;

  // admission responses waiting for their cycle
  longint unsigned admr_due[$];
  longint unsigned last_due = 0;

  // verdicts scheduled ATK_SEQ_LAT cycles after each MSG event
  logic [NUM_FEEDS*3-1:0] vd_valid_pipe[`ATK_SEQ_LAT+1];
  logic [NUM_FEEDS*6-1:0] vd_data_pipe [`ATK_SEQ_LAT+1];
  logic [NUM_FEEDS*3-1:0] vd_quiet_pipe[`ATK_SEQ_LAT+1];  // lines with a message due, kept free of noise

  function automatic string ev_text(input logic [`ATK_EV_W-1:0] ev);
    return $sformatf("kind %0d feed %0d line %0d hb %0d trunc %0d cell %0d tq %h index %0d count %0d seq %h",
                     ev[`ATK_EV_KIND], ev[`ATK_EV_FEED], ev[`ATK_EV_LINE], ev[`ATK_EV_HEARTBEAT],
                     ev[`ATK_EV_TRUNC], ev[`ATK_EV_CELL], ev[`ATK_EV_TQ], ev[`ATK_EV_INDEX],
                     ev[`ATK_EV_COUNT], ev[`ATK_EV_SEQ]);
  endfunction

  function automatic logic [DATA_W-1:0] keep_mask(input logic [KEEP_W-1:0] keep);
    logic [DATA_W-1:0] mask;
    for (int k = 0; k < KEEP_W; k++) mask[k*8+:8] = {8{keep[k]}};
    return mask;
  endfunction

  // VECTORS
  task automatic load_vectors(input string from);
    $readmemh({from, "/meta.hex"}, meta);
    $readmemh({from, "/beats.hex"}, beats);
    $readmemh({from, "/ev.hex"}, exp_ev);
    $readmemh({from, "/adm.hex"}, exp_adm);
    $readmemh({from, "/admr.hex"}, exp_admr);
    $readmemh({from, "/pl.hex"}, exp_pl);
    $readmemh({from, "/jop.hex"}, exp_jop);
    $readmemh({from, "/vd.hex"}, exp_vd);
    $readmemh({from, "/rec.hex"}, exp_rec);
    $readmemh({from, "/cfg_group.hex"}, cfg_group_mem);
    $readmemh({from, "/cfg_feed.hex"}, cfg_feed_mem);
    $readmemh({from, "/cfg_template.hex"}, cfg_template_mem);
    $readmemh({from, "/cfg_domain.hex"}, cfg_domain_mem);
    $readmemh({from, "/cfg_port.hex"}, cfg_port_mem);
    {n_beats, n_ev, n_adm, n_pl, n_jop, n_rec, n_vd} = {meta[0], meta[1], meta[2], meta[3], meta[4],
                                                        meta[5], meta[6]};
    cfg_group    = cfg_group_mem[0];
    cfg_feed     = cfg_feed_mem[0];
    cfg_template = cfg_template_mem[0];
    cfg_domain   = cfg_domain_mem[0];
    cfg_port     = cfg_port_mem[0];
    gap_left     = int'(beats[0][BEAT_W-1-:16]);
    {bi, ei, ai, ri, pi, ji, ci, vi} = '0;
    beat_fired = 1'b0;
    frame_open = 1'b0;
    sof_expected.delete();
    admr_due.delete();
    last_due = 0;
    for (int k = 0; k < `ATK_CP_W; k++) counters[k] = 0;
    for (int k = 0; k <= `ATK_SEQ_LAT; k++) begin
      vd_valid_pipe[k] = '0;
      vd_data_pipe[k]  = '0;
      vd_quiet_pipe[k] = '0;
    end
  endtask

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL");
      $fatal(1, "too many errors");
    end
  endtask

  // DRIVE AND CHECK ON THE FALLING EDGE
  // Inputs change and outputs are sampled half a cycle away from the edge
  // the DUT uses, so the handshake seen here is the one the DUT sees.
  always @(negedge clk) begin
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] mask;
    logic [PL_W-1:0] got_pl;
    logic [NUM_FEEDS*3-1:0] noise_valid;
    int index;

    // A reset in the middle of a frame abandons the first vector set; the
    // second set is driven from the first cycle after reset.
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst = 1'b0;
    end else if (reset_beats > 0 && !rst && bi >= reset_beats && frame_open && !s_axis_tlast) begin
      rst = 1'b1;
      reset_left = 3;
      reset_beats = 0;
      resets++;
      load_vectors(dir2);
      s_axis_tvalid = 1'b0;
      s_admr_valid  = 1'b0;
      s_vd_valid    = '0;
    end

    if (!rst) begin
      cycle++;

      // beats
      if (beat_fired) begin
        accept_cycle[bi] = cycle - 1;
        if (s_axis_tlast) frame_open = 1'b0;
        bi++;
        gap_left = (bi < n_beats) ? int'(beats[bi][BEAT_W-1-:16]) : 0;
      end
      if (bi < n_beats && enable) begin
        beat = beats[bi];
        if (gap_left > 0) begin
          gap_left--;
          s_axis_tvalid = 1'b0;
        end else begin
          if (!frame_open) sof_expected.push_back(beat[DATA_W+:64]);
          frame_open    = 1'b1;
          s_axis_tvalid = 1'b1;
          s_axis_tdata  = beat[0+:DATA_W];
          s_axis_tuser  = beat[DATA_W+:64];
          s_axis_tkeep  = beat[DATA_W+64+:KEEP_W];
          s_axis_tlast  = beat[DATA_W+64+KEEP_W];
        end
      end else begin
        s_axis_tvalid = 1'b0;
      end
      beat_fired = s_axis_tvalid && s_axis_tready;
      if (no_drop != 0 && bi > 0 && !s_axis_tready) begin
        fail("s_axis_tready fell under line-rate traffic");
      end

      if ($isunknown({s_axis_tready, m_sof_valid, m_ev_valid, m_adm_valid, start_request, m_pl_valid, m_jop_valid, m_rec_valid,
                      m_abandon_valid, abandoning, cnt_port})) begin
        fail("control output unknown after reset");
      end
      // The feed table never changes here, so no packet is ever cut off.
      if (m_abandon_valid || abandoning != '0) fail("packet abandoned with every feed enabled");

      // readies
      m_pl_ready  = ($urandom_range(99) >= pl_stall);
      m_jop_ready = ($urandom_range(99) >= jop_stall);
      m_adm_ready = ($urandom_range(99) >= adm_stall);
      // the other ports' starts take the shared start grant
      start_grant = ($urandom_range(99) >= start_stall);

      // sof
      if (m_sof_valid) begin
        if (sof_expected.size() == 0) fail("sof without a frame");
        else if (m_sof_ts != sof_expected.pop_front()) fail($sformatf("sof %h wrong", m_sof_ts));
      end

      // events and the sequencer stand-in
      for (int s = `ATK_SEQ_LAT; s > 0; s--) begin
        vd_valid_pipe[s] = vd_valid_pipe[s-1];
        vd_data_pipe[s]  = vd_data_pipe[s-1];
        vd_quiet_pipe[s] = vd_quiet_pipe[s-1];
      end
      vd_valid_pipe[0] = '0;
      vd_data_pipe[0]  = '0;
      vd_quiet_pipe[0] = '0;
      if (m_ev_valid) begin
        if (ei >= n_ev) fail($sformatf("extra event %s", ev_text(m_ev_data)));
        else if (m_ev_data !== exp_ev[ei]) begin
          fail($sformatf("event %0d\n  got  %s\n  want %s", ei, ev_text(m_ev_data), ev_text(exp_ev[ei])));
        end
        ei++;
        if (m_ev_data[`ATK_EV_KIND] == `ATK_EV_MSG) begin
          index = int'(m_ev_data[`ATK_EV_FEED]) * 3 + int'(m_ev_data[`ATK_EV_LINE]);
          vd_quiet_pipe[0][index] = 1'b1;
          if (vi >= n_vd || !exp_vd[vi][2]) begin
            vd_valid_pipe[0][index] = 1'b1;
            vd_data_pipe[0][index*2+:2] = (vi < n_vd) ? exp_vd[vi][1:0] : 2'd3;
          end
          vi++;
        end
      end
      for (int k = 0; k < NUM_FEEDS * 3; k++) noise_valid[k] = ($urandom_range(3) == 0);
      s_vd_valid = vd_valid_pipe[`ATK_SEQ_LAT];
      s_vd_data  = vd_data_pipe[`ATK_SEQ_LAT];
      for (int k = 0; k < NUM_FEEDS * 3; k++) begin
        if (!s_vd_valid[k] && noise_valid[k] && !vd_quiet_pipe[`ATK_SEQ_LAT][k]) begin
          s_vd_valid[k] = ($urandom_range(1) == 0);
          s_vd_data[k*2+:2] = 2'($urandom);
        end
      end

      // admission requests and responses
      s_admr_valid = 1'b0;
      if (admr_due.size() > 0 && admr_due[0] <= cycle) begin
        void'(admr_due.pop_front());
        s_admr_valid = 1'b1;
        {s_admr_quota, s_admr_ok, s_admr_cell} = exp_admr[ri];
        ri++;
      end
      if (m_adm_valid && m_adm_ready) begin
        if (ai >= n_adm) fail("extra admission request");
        else if ({m_adm_bytes, m_adm_line, m_adm_feed} !== exp_adm[ai]) begin
          fail($sformatf("admission %0d got bytes %0d line %0d feed %0d want %h", ai, m_adm_bytes,
                         m_adm_line, m_adm_feed, exp_adm[ai]));
        end
        ai++;
        last_due = (last_due > cycle ? last_due : cycle) + 1 + longint'($urandom_range(adm_lat));
        admr_due.push_back(last_due);
      end

      // payload
      if (m_pl_valid && m_pl_ready) begin
        mask   = keep_mask(m_pl_keep);
        got_pl = {m_pl_last, m_pl_keep, m_pl_data & mask};
        if (pi >= n_pl) fail("extra payload beat");
        else if (got_pl !== exp_pl[pi]) begin
          fail($sformatf("payload %0d got %h want %h", pi, got_pl, exp_pl[pi]));
        end
        pi++;
      end

      // join operations and live-path latency
      if (m_jop_valid && m_jop_ready) begin
        if (ji >= n_jop) fail($sformatf("extra join operation %h", m_jop_data));
        else begin
          if (m_jop_data !== exp_jop[ji][126:0]) begin
            fail($sformatf("join %0d got %h want %h", ji, m_jop_data, exp_jop[ji][126:0]));
          end
          index = int'(exp_jop[ji][158:127]);
          if (index < bi) begin
            lat_n++;
            lat_sum += cycle - accept_cycle[index];
            if (int'(cycle - accept_cycle[index]) > lat_max) lat_max = int'(cycle - accept_cycle[index]);
            if (int'(cycle - accept_cycle[index]) < lat_min) lat_min = int'(cycle - accept_cycle[index]);
          end
        end
        ji++;
      end

      // refusal records
      if (m_rec_valid) begin
        if (ci >= n_rec) fail("extra record");
        else if (m_rec_data !== exp_rec[ci]) begin
          fail($sformatf("record %0d got %h want %h", ci, m_rec_data, exp_rec[ci]));
        end
        ci++;
      end

      for (int k = 0; k < `ATK_CP_W; k++) counters[k] += cnt_port[k];
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = "build/ingress/vec_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pl_stall=%d", pl_stall)) pl_stall = 20;
    if (!$value$plusargs("jop_stall=%d", jop_stall)) jop_stall = 20;
    if (!$value$plusargs("adm_stall=%d", adm_stall)) adm_stall = 20;
    if (!$value$plusargs("adm_lat=%d", adm_lat)) adm_lat = 6;
    if (!$value$plusargs("start_stall=%d", start_stall)) start_stall = 20;
    if (!$value$plusargs("no_drop=%d", no_drop)) no_drop = 0;
    if (!$value$plusargs("lat_limit=%d", lat_limit)) lat_limit = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if ($value$plusargs("reset_beats=%d", reset_beats)) begin
      if (!$value$plusargs("dir2=%s", dir2)) dir2 = dir;
    end
    void'($urandom(seed));
    meta[0] = '0;
    load_vectors(dir);
    if (n_beats <= 0 || $isunknown(meta[0])) begin
      $display("FAIL");
      $fatal(1, "no vectors in %s; gen_ingress.py writes them", dir);
    end

    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tkeep  = '0;
    s_axis_tlast  = 1'b0;
    s_axis_tuser  = '0;
    s_vd_valid    = '0;
    s_vd_data     = '0;
    s_admr_valid  = 1'b0;
    s_admr_ok     = 1'b0;
    s_admr_quota  = 1'b0;
    s_admr_cell   = '0;
    m_pl_ready    = 1'b0;
    m_jop_ready   = 1'b0;
    m_adm_ready   = 1'b0;
    start_grant   = 1'b0;

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    repeat (10) @(negedge clk);
    enable = 1'b1;

    while ((bi < n_beats || ei < n_ev || pi < n_pl || ji < n_jop || ci < n_rec || ai < n_adm ||
            reset_beats > 0 || rst) && cycle < longint'(max_cycles)) begin
      @(negedge clk);
    end
    repeat (200) @(negedge clk);

    if (cycle >= longint'(max_cycles)) fail("watchdog: streams not drained");
    if (bi != n_beats) fail($sformatf("beats %0d of %0d driven", bi, n_beats));
    if (ei != n_ev) fail($sformatf("events %0d of %0d", ei, n_ev));
    if (ai != n_adm) fail($sformatf("admission requests %0d of %0d", ai, n_adm));
    if (pi != n_pl) fail($sformatf("payload beats %0d of %0d", pi, n_pl));
    if (ji != n_jop) fail($sformatf("join operations %0d of %0d", ji, n_jop));
    if (ci != n_rec) fail($sformatf("records %0d of %0d", ci, n_rec));
    for (int k = 0; k < `ATK_CP_W; k++) begin
      if (counters[k] != longint'(meta[7+k])) begin
        fail($sformatf("counter %0d is %0d, want %0d", k, counters[k], meta[7+k]));
      end
    end
    if (lat_n > 0) begin
      $display("live latency, last beat accepted to m_jop_valid: min %0d max %0d mean %0.2f over %0d joins",
               lat_min, lat_max, real'(lat_sum) / lat_n, lat_n);
      if (lat_limit > 0 && lat_max > lat_limit) begin
        fail($sformatf("latency %0d above the limit %0d", lat_max, lat_limit));
      end
    end
    if (resets > 0) $display("reset in mid-frame, then %0d beats of the second set", bi);
    $display("%0d cycles, %0d beats, %0d events, %0d joins, %0d refusals", cycle, bi, ei, ji, ci);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
