// Host register block behind the AXI4-Lite slave.
`include "atk_defs.vh"

module atk_csr #(
    parameter NUM_PORTS     = 8,
    parameter NUM_FEEDS     = 32,
    parameter NUM_BANKS     = 8,
    parameter NUM_DOMAINS   = 64,
    parameter NUM_TEMPLATES = 64,
    parameter NUM_CELLS     = 1024
) (
    input  wire                               clk,
    input  wire                               rst,
    // AXI4-Lite slave
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                       15:0] s_axil_awaddr,       // byte offset ignored
    input  wire [                        2:0] s_axil_awprot,       // protection ignored
    // verilator lint_on UNUSEDSIGNAL
    input  wire                               s_axil_awvalid,
    output wire                               s_axil_awready,
    input  wire [                       31:0] s_axil_wdata,
    input  wire [                        3:0] s_axil_wstrb,
    input  wire                               s_axil_wvalid,
    output wire                               s_axil_wready,
    output wire [                        1:0] s_axil_bresp,
    output wire                               s_axil_bvalid,
    input  wire                               s_axil_bready,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                       15:0] s_axil_araddr,       // byte offset ignored
    input  wire [                        2:0] s_axil_arprot,       // protection ignored
    // verilator lint_on UNUSEDSIGNAL
    input  wire                               s_axil_arvalid,
    output wire                               s_axil_arready,
    output wire [                       31:0] s_axil_rdata,
    output wire [                        1:0] s_axil_rresp,
    output wire                               s_axil_rvalid,
    input  wire                               s_axil_rready,
    // configuration tables
    output wire [           64*`ATK_GT_W-1:0] cfg_group,
    output wire [    NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    output wire [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template,
    output wire [  NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    output wire [NUM_DOMAINS*4*`ATK_PM_W-1:0] cfg_pairmap,
    output wire [    NUM_PORTS*`ATK_PT_W-1:0] cfg_port,
    // global timing
    output wire [                       31:0] cfg_tick,
    output wire [                       31:0] cfg_resync_step,
    output wire [                       15:0] cfg_sweep_interval,
    output wire [                       31:0] cfg_aging_guard,
    // rings
    output wire [                   4*64-1:0] cfg_ring_base,
    output wire [                    4*5-1:0] cfg_ring_size_log2,
    output wire [                      4-1:0] cfg_ring_enable,
    output wire [                      4-1:0] cfg_ring_restart,
    output wire [                   4*32-1:0] cfg_ring_cons,
    input  wire [                   4*32-1:0] ring_prod,
    input  wire [                      4-1:0] ring_error,
    input  wire [                      4-1:0] ring_error_set,
    // histogram read
    output wire                               m_hrd_valid,
    input  wire                               m_hrd_ready,
    output wire [                        6:0] m_hrd_hist,
    output wire [                        6:0] m_hrd_word,
    input  wire                               s_hrd_valid,
    input  wire [                       63:0] s_hrd_data,
    output wire                               snapshot,
    input  wire                               stats_swap_ready,
    // status and counters
    input  wire                               init_done,
    input  wire [    NUM_PORTS*`ATK_CP_W-1:0] cnt_port,
    input  wire [    NUM_FEEDS*`ATK_CF_W-1:0] cnt_feed,
    input  wire [    NUM_FEEDS*`ATK_CO_W-1:0] cnt_out,
    input  wire [    NUM_BANKS*`ATK_CB_W-1:0] cnt_bank,
    input  wire [            4*`ATK_CR_W-1:0] cnt_ring,
    input  wire [              `ATK_CG_W-1:0] cnt_glob,
    input  wire [              NUM_FEEDS-1:0] feed_abandoning,
    // buffer occupancy
    input  wire [           `ATK_CELLS_W-1:0] free_cells,
    input  wire [ NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells,
    input  wire [ NUM_FEEDS*`ATK_CELLS_W-1:0] feed_cells_peak,
    output wire                               irq
);

  localparam NUM_RINGS = 4;
  localparam [31:0] ID_VALUE = 32'h41544B46;
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam integer HIST_COUNT = 64 + NUM_FEEDS;
  localparam [7:0] BUILD_PORTS = NUM_PORTS[7:0];
  localparam [7:0] BUILD_FEEDS = NUM_FEEDS[7:0];
  localparam [7:0] BUILD_BANKS = NUM_BANKS[7:0];
  localparam [7:0] BUILD_DOMAINS = NUM_DOMAINS[7:0];
  localparam [7:0] BUILD_TEMPLATES = NUM_TEMPLATES[7:0];
  localparam [7:0] BUILD_GROUPS = 8'd64;
  localparam [15:0] BUILD_CELLS = NUM_CELLS[15:0];
  localparam [31:0] TICK_RESET = 32'h00029AAB;
  localparam [31:0] RESYNC_STEP_RESET = 32'd1000000;
  localparam [15:0] SWEEP_INTERVAL_RESET = 16'd16;
  localparam [31:0] AGING_GUARD_RESET = 32'h00001800;
  localparam [4:0] RING_SIZE_RESET = 5'd10;
  localparam [4:0] RING_SIZE_MIN = 5'd4;
  localparam [4:0] RING_SIZE_MAX = 5'd20;
  localparam [6:0] HIST_WORD_LAST = 7'd67;
  localparam [7:0] HIST_LIMIT = HIST_COUNT[7:0];

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;

  // global register words (byte offset / 4)
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_VERSION = 6'd1;
  localparam [5:0] WORD_BUILD0 = 6'd2;
  localparam [5:0] WORD_BUILD1 = 6'd3;
  localparam [5:0] WORD_CONTROL = 6'd4;
  localparam [5:0] WORD_STATUS = 6'd5;
  localparam [5:0] WORD_IRQ_ENABLE = 6'd6;
  localparam [5:0] WORD_IRQ_CAUSE = 6'd7;
  localparam [5:0] WORD_SNAPSHOT = 6'd8;
  localparam [5:0] WORD_SCRATCH = 6'd9;
  localparam [5:0] WORD_TICK = 6'd12;
  localparam [5:0] WORD_RESYNC_STEP = 6'd13;
  localparam [5:0] WORD_SWEEP_INTERVAL = 6'd14;
  localparam [5:0] WORD_AGING_GUARD = 6'd15;

  // ring register words
  localparam [3:0] RING_BASE_LO = 4'd0;
  localparam [3:0] RING_BASE_HI = 4'd1;
  localparam [3:0] RING_SIZE = 4'd2;
  localparam [3:0] RING_CTRL = 4'd3;
  localparam [3:0] RING_CONS = 4'd4;
  localparam [3:0] RING_PROD = 4'd5;
  localparam [3:0] RING_STATUS = 4'd6;

  // histogram window words
  localparam [5:0] HIST_SELECT = 6'd0;
  localparam [5:0] HIST_DATA_LO = 6'd2;
  localparam [5:0] HIST_DATA_HI = 6'd3;

  // access engine states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SELECT = 4'd1;
  localparam [3:0] ST_PICK = 4'd2;
  localparam [3:0] ST_DATA = 4'd3;
  localparam [3:0] ST_READ_RESP = 4'd4;
  localparam [3:0] ST_MERGE = 4'd5;
  localparam [3:0] ST_CHECK = 4'd6;
  localparam [3:0] ST_COMMIT = 4'd7;
  localparam [3:0] ST_WRITE_RESP = 4'd8;

  // ACCEPT REGISTERS
  reg aw_held_reg;
  reg [15:2] aw_addr_reg;
  reg w_held_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg ar_held_reg;
  reg [15:2] ar_addr_reg;

  // Readies are low while rst is high, so nothing is taken during reset.
  assign s_axil_awready = !aw_held_reg && !rst;
  assign s_axil_wready  = !w_held_reg && !rst;
  assign s_axil_arready = !ar_held_reg && !rst;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;

  // ACCESS ENGINE
  reg [3:0] state_reg;
  reg write_turn_reg;
  reg [15:2] access_addr_reg;
  reg access_write_reg;
  reg [31:0] access_data_reg;
  reg [31:0] access_mask_reg;
  reg [31:0] data_reg;
  reg hit_reg;
  reg [31:0] merged_reg;
  reg [4:0] ones_reg;  // strobed one bits of the action and clear fields
  reg allow_reg;
  reg [1:0] bresp_reg;
  reg bvalid_reg;
  reg rvalid_reg;
  reg hist_busy_reg;

  wire aw_is_global = aw_addr_reg[15:8] == 8'h00;
  wire aw_is_hist = aw_addr_reg[15:8] == 8'h04;
  wire write_waits = hist_busy_reg && ((aw_is_hist && aw_addr_reg[7:2] == HIST_SELECT) ||
      (aw_is_global && aw_addr_reg[7:2] == WORD_SNAPSHOT));
  wire read_waits = hist_busy_reg && ar_addr_reg[15:8] == 8'h04 &&
      (ar_addr_reg[7:2] == HIST_DATA_LO || ar_addr_reg[7:2] == HIST_DATA_HI);
  wire write_ready = aw_held_reg && w_held_reg && !write_waits;
  wire read_ready = ar_held_reg && !read_waits;
  wire start_write = state_reg == ST_IDLE && write_ready && (write_turn_reg || !read_ready);
  wire start_read = state_reg == ST_IDLE && read_ready && !start_write;
  wire commit = state_reg == ST_COMMIT && allow_reg && hit_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      ar_held_reg <= 1'b0;
    end else begin
      if (aw_fire) aw_held_reg <= 1'b1;
      else if (start_write) aw_held_reg <= 1'b0;
      if (w_fire) w_held_reg <= 1'b1;
      else if (start_write) w_held_reg <= 1'b0;
      if (ar_fire) ar_held_reg <= 1'b1;
      else if (start_read) ar_held_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_fire) aw_addr_reg <= s_axil_awaddr[15:2];
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_fire) ar_addr_reg <= s_axil_araddr[15:2];
  end

  // Data regions answer two cycles after the address settles.
  wire [31:0] tables_rd_data;
  wire tables_rd_hit;
  wire tables_wr_allow;
  wire [31:0] counters_rd_data;
  wire counters_rd_hit;
  wire [31:0] occupancy_rd_data;
  wire occupancy_rd_hit;
  reg [31:0] local_rd_data_reg;
  reg local_rd_hit_reg;
  wire local_wr_allow;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      write_turn_reg <= 1'b1;
      access_addr_reg <= 14'd0;
      access_write_reg <= 1'b0;
      access_data_reg <= 32'd0;
      access_mask_reg <= 32'd0;
      data_reg <= 32'd0;
      hit_reg <= 1'b0;
      merged_reg <= 32'd0;
      ones_reg <= 5'd0;
      allow_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
      bvalid_reg <= 1'b0;
      rvalid_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start_write) begin
            state_reg <= ST_SELECT;
            write_turn_reg <= 1'b0;
            access_addr_reg <= aw_addr_reg;
            access_write_reg <= 1'b1;
            access_data_reg <= w_data_reg;
            access_mask_reg <= {
              {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
            };
          end else if (start_read) begin
            state_reg <= ST_SELECT;
            write_turn_reg <= 1'b1;
            access_addr_reg <= ar_addr_reg;
            access_write_reg <= 1'b0;
          end
        end
        ST_SELECT: state_reg <= ST_PICK;
        ST_PICK:   state_reg <= ST_DATA;
        ST_DATA: begin
          data_reg <= tables_rd_data | counters_rd_data | occupancy_rd_data | local_rd_data_reg;
          hit_reg  <= tables_rd_hit || counters_rd_hit || occupancy_rd_hit || local_rd_hit_reg;
          if (access_write_reg) state_reg <= ST_MERGE;
          else begin
            state_reg  <= ST_READ_RESP;
            rvalid_reg <= 1'b1;
          end
        end
        ST_READ_RESP: begin
          if (s_axil_rready) begin
            state_reg  <= ST_IDLE;
            rvalid_reg <= 1'b0;
          end
        end
        ST_MERGE: begin
          merged_reg <= (data_reg & ~access_mask_reg) | (access_data_reg & access_mask_reg);
          ones_reg   <= access_data_reg[4:0] & access_mask_reg[4:0];
          state_reg  <= ST_CHECK;
        end
        ST_CHECK: begin
          allow_reg <= tables_wr_allow || local_wr_allow;
          state_reg <= ST_COMMIT;
        end
        ST_COMMIT: begin
          if (!hit_reg) bresp_reg <= RESP_DECERR;
          else if (!allow_reg) bresp_reg <= RESP_SLVERR;
          else bresp_reg <= RESP_OKAY;
          bvalid_reg <= 1'b1;
          state_reg  <= ST_WRITE_RESP;
        end
        ST_WRITE_RESP: begin
          if (s_axil_bready) begin
            state_reg  <= ST_IDLE;
            bvalid_reg <= 1'b0;
          end
        end
        default:   state_reg <= ST_IDLE;
      endcase
    end
  end

  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp  = bresp_reg;
  assign s_axil_rvalid = rvalid_reg && !rst;
  assign s_axil_rdata  = data_reg;
  assign s_axil_rresp  = hit_reg ? RESP_OKAY : RESP_DECERR;

  // LOCAL DECODE
  wire [15:2] addr = access_addr_reg;
  wire in_global = addr[15:8] == 8'h00;
  wire in_ring = addr[15:8] == 8'h01;
  wire in_hist = addr[15:8] == 8'h04;
  wire [5:0] global_word = addr[7:2];
  wire [1:0] ring_index = addr[7:6];
  wire [3:0] ring_word = addr[5:2];
  wire [5:0] hist_word = addr[7:2];

  wire global_hit = in_global && (global_word <= WORD_SCRATCH ||
      (global_word >= WORD_TICK && global_word <= WORD_AGING_GUARD));
  wire ring_hit = in_ring && ring_word <= RING_STATUS;
  wire hist_hit = in_hist && (hist_word == HIST_SELECT || hist_word == HIST_DATA_LO ||
      hist_word == HIST_DATA_HI);
  wire local_hit = global_hit || ring_hit || hist_hit;

  // GLOBAL AND RING REGISTERS
  reg control_enable_reg;
  reg [4:0] irq_enable_reg;
  reg [4:0] irq_cause_reg;
  reg [31:0] snapshot_count_reg;
  reg [31:0] scratch_reg;
  reg [31:0] tick_reg;
  reg [31:0] resync_step_reg;
  reg [15:0] sweep_interval_reg;
  reg [31:0] aging_guard_reg;
  reg init_done_reg;
  reg irq_reg;
  reg snapshot_reg;
  reg clear_reg;
  reg snapshot_pending_reg;
  reg pending_clear_reg;
  reg [NUM_RINGS*27-1:0] ring_base_lo_reg;  // address bits 31:5
  reg [NUM_RINGS*32-1:0] ring_base_hi_reg;
  reg [NUM_RINGS*5-1:0] ring_size_reg;
  reg [NUM_RINGS-1:0] ring_enable_reg;
  reg [NUM_RINGS-1:0] ring_restart_reg;
  reg [NUM_RINGS*32-1:0] ring_cons_reg;
  reg [6:0] hist_select_hist_reg;
  reg [6:0] hist_select_word_reg;
  reg [63:0] hist_data_reg;
  reg hist_request_reg;

  wire [26:0] sel_base_lo = ring_base_lo_reg[ring_index*27+:27];
  wire [31:0] sel_base_hi = ring_base_hi_reg[ring_index*32+:32];
  wire [4:0] sel_size = ring_size_reg[ring_index*5+:5];
  wire [31:0] sel_cons = ring_cons_reg[ring_index*32+:32];
  wire [31:0] sel_prod = ring_prod[ring_index*32+:32];

  // LOCAL READ
  reg [31:0] local_word;
  always @(*) begin
    local_word = 32'd0;
    if (global_hit) begin
      case (global_word)
        WORD_ID: local_word = ID_VALUE;
        WORD_VERSION: local_word = VERSION_VALUE;
        WORD_BUILD0: local_word = {BUILD_DOMAINS, BUILD_BANKS, BUILD_FEEDS, BUILD_PORTS};
        WORD_BUILD1: local_word = {BUILD_CELLS, BUILD_GROUPS, BUILD_TEMPLATES};
        WORD_CONTROL: local_word = {31'd0, control_enable_reg};
        WORD_STATUS: local_word = {29'd0, snapshot_pending_reg, hist_busy_reg, init_done_reg};
        WORD_IRQ_ENABLE: local_word = {27'd0, irq_enable_reg};
        WORD_IRQ_CAUSE: local_word = {27'd0, irq_cause_reg};
        WORD_SNAPSHOT: local_word = snapshot_count_reg;
        WORD_SCRATCH: local_word = scratch_reg;
        WORD_TICK: local_word = tick_reg;
        WORD_RESYNC_STEP: local_word = resync_step_reg;
        WORD_SWEEP_INTERVAL: local_word = {16'd0, sweep_interval_reg};
        default: local_word = aging_guard_reg;
      endcase
    end else if (ring_hit) begin
      case (ring_word)
        RING_BASE_LO: local_word = {sel_base_lo, 5'd0};
        RING_BASE_HI: local_word = sel_base_hi;
        RING_SIZE: local_word = {27'd0, sel_size};
        RING_CTRL: local_word = {31'd0, ring_enable_reg[ring_index]};
        RING_CONS: local_word = sel_cons;
        RING_PROD: local_word = sel_prod;
        default: local_word = {31'd0, ring_error[ring_index]};
      endcase
    end else if (hist_hit) begin
      case (hist_word)
        HIST_SELECT: local_word = {17'd0, hist_select_hist_reg, 1'b0, hist_select_word_reg};
        HIST_DATA_LO: local_word = hist_data_reg[31:0];
        default: local_word = hist_data_reg[63:32];
      endcase
    end
  end

  // A second stage keeps the local registers in step with the table and counter blocks.
  reg [31:0] local_word_reg;
  reg local_hit_stage_reg;
  always @(posedge clk) begin
    if (rst) begin
      local_word_reg <= 32'd0;
      local_hit_stage_reg <= 1'b0;
      local_rd_data_reg <= 32'd0;
      local_rd_hit_reg <= 1'b0;
    end else begin
      local_word_reg <= local_word;
      local_hit_stage_reg <= local_hit;
      local_rd_data_reg <= local_word_reg;
      local_rd_hit_reg <= local_hit_stage_reg;
    end
  end

  // LOCAL WRITE RULES
  wire global_writable = global_word == WORD_CONTROL || global_word == WORD_IRQ_ENABLE ||
      global_word == WORD_IRQ_CAUSE || global_word == WORD_SNAPSHOT ||
      global_word == WORD_SCRATCH || global_word >= WORD_TICK;
  wire size_legal = merged_reg[4:0] >= RING_SIZE_MIN && merged_reg[4:0] <= RING_SIZE_MAX;
  wire ring_writable = ring_word == RING_CTRL || ring_word == RING_CONS ||
      (!ring_enable_reg[ring_index] && (ring_word == RING_BASE_LO || ring_word == RING_BASE_HI ||
      (ring_word == RING_SIZE && size_legal)));
  wire select_legal = merged_reg[6:0] <= HIST_WORD_LAST && {1'b0, merged_reg[14:8]} < HIST_LIMIT;
  wire hist_writable = hist_word == HIST_SELECT && select_legal;
  assign local_wr_allow = (global_hit && global_writable) || (ring_hit && ring_writable) ||
      (hist_hit && hist_writable);

  wire global_commit = commit && global_hit;
  wire ring_commit = commit && ring_hit;
  wire hist_commit = commit && hist_hit;
  wire take_snapshot = global_commit && global_word == WORD_SNAPSHOT && ones_reg[0];
  wire take_clear = take_snapshot && ones_reg[1];

  // SNAPSHOT HOLD
  // A TAKE that finds the statistics unit still scrubbing waits here, and a
  // later TAKE joins it. Counters and histograms then move on the same pulse.
  wire snapshot_held = snapshot_pending_reg && !snapshot_reg;
  wire snapshot_wanted = snapshot_held || take_snapshot;
  wire snapshot_fire = snapshot_wanted && stats_swap_ready;
  wire clear_wanted = (snapshot_held && pending_clear_reg) || take_clear;

  wire [4:0] cause_clear = (global_commit && global_word == WORD_IRQ_CAUSE) ? ones_reg[4:0] : 5'd0;
  wire [4:0] cause_set = {init_done && !init_done_reg, ring_error_set};

  always @(posedge clk) begin
    if (rst) begin
      control_enable_reg <= 1'b0;
      irq_enable_reg <= 5'd0;
      irq_cause_reg <= 5'd0;
      snapshot_count_reg <= 32'd0;
      scratch_reg <= 32'd0;
      tick_reg <= TICK_RESET;
      resync_step_reg <= RESYNC_STEP_RESET;
      sweep_interval_reg <= SWEEP_INTERVAL_RESET;
      aging_guard_reg <= AGING_GUARD_RESET;
      init_done_reg <= 1'b0;
      irq_reg <= 1'b0;
      snapshot_reg <= 1'b0;
      clear_reg <= 1'b0;
      snapshot_pending_reg <= 1'b0;
      pending_clear_reg <= 1'b0;
    end else begin
      init_done_reg <= init_done;
      irq_cause_reg <= (irq_cause_reg & ~cause_clear) | cause_set;
      irq_reg <= |(irq_cause_reg & irq_enable_reg);
      snapshot_reg <= snapshot_fire;
      clear_reg <= snapshot_fire && clear_wanted;
      // Pending still reads 1 in the pulse cycle and clears after it.
      snapshot_pending_reg <= snapshot_held || (take_snapshot && !stats_swap_ready);
      pending_clear_reg <= clear_wanted;
      if (snapshot_fire) snapshot_count_reg <= snapshot_count_reg + 32'd1;
      if (global_commit) begin
        case (global_word)
          WORD_CONTROL: control_enable_reg <= merged_reg[0];
          WORD_IRQ_ENABLE: irq_enable_reg <= merged_reg[4:0];
          WORD_SCRATCH: scratch_reg <= merged_reg;
          WORD_TICK: tick_reg <= merged_reg;
          WORD_RESYNC_STEP: resync_step_reg <= merged_reg;
          WORD_SWEEP_INTERVAL: sweep_interval_reg <= merged_reg[15:0];
          WORD_AGING_GUARD: aging_guard_reg <= merged_reg;
          default: ;
        endcase
      end
    end
  end

  genvar r;
  generate
    for (r = 0; r < NUM_RINGS; r = r + 1) begin : g_ring
      wire selected = ring_commit && ring_index == r;
      always @(posedge clk) begin
        if (rst) begin
          ring_base_lo_reg[r*27+:27] <= 27'd0;
          ring_base_hi_reg[r*32+:32] <= 32'd0;
          ring_size_reg[r*5+:5] <= RING_SIZE_RESET;
          ring_enable_reg[r] <= 1'b0;
          ring_restart_reg[r] <= 1'b0;
          ring_cons_reg[r*32+:32] <= 32'd0;
        end else begin
          ring_restart_reg[r] <= selected && ring_word == RING_CTRL && ones_reg[1];
          if (selected) begin
            case (ring_word)
              RING_BASE_LO: ring_base_lo_reg[r*27+:27] <= merged_reg[31:5];
              RING_BASE_HI: ring_base_hi_reg[r*32+:32] <= merged_reg;
              RING_SIZE: ring_size_reg[r*5+:5] <= merged_reg[4:0];
              RING_CTRL: ring_enable_reg[r] <= merged_reg[0];
              RING_CONS: ring_cons_reg[r*32+:32] <= merged_reg;
              default: ;
            endcase
          end
        end
      end
      assign cfg_ring_base[r*64+:64] = {
        ring_base_hi_reg[r*32+:32], ring_base_lo_reg[r*27+:27], 5'd0
      };
    end
  endgenerate

  assign cfg_ring_size_log2 = ring_size_reg;
  assign cfg_ring_enable = ring_enable_reg;
  assign cfg_ring_restart = ring_restart_reg;
  assign cfg_ring_cons = ring_cons_reg;

  // HISTOGRAM WINDOW
  always @(posedge clk) begin
    if (rst) begin
      hist_select_hist_reg <= 7'd0;
      hist_select_word_reg <= 7'd0;
      hist_data_reg <= 64'd0;
      hist_request_reg <= 1'b0;
      hist_busy_reg <= 1'b0;
    end else begin
      if (hist_commit && hist_word == HIST_SELECT) begin
        hist_select_hist_reg <= merged_reg[14:8];
        hist_select_word_reg <= merged_reg[6:0];
        hist_request_reg <= 1'b1;
        hist_busy_reg <= 1'b1;
      end else begin
        if (m_hrd_ready) hist_request_reg <= 1'b0;
        if (hist_busy_reg && s_hrd_valid) begin
          hist_data_reg <= s_hrd_data;
          hist_busy_reg <= 1'b0;
        end
      end
    end
  end

  assign m_hrd_valid = hist_request_reg;
  assign m_hrd_hist = hist_select_hist_reg;
  assign m_hrd_word = hist_select_word_reg;
  assign snapshot = snapshot_reg;
  assign irq = irq_reg;
  assign cfg_tick = tick_reg;
  assign cfg_resync_step = resync_step_reg;
  assign cfg_sweep_interval = sweep_interval_reg;
  assign cfg_aging_guard = aging_guard_reg;

  // DATA REGIONS
  wire wr_en = commit;

  atk_csr_tables #(
      .NUM_PORTS    (NUM_PORTS),
      .NUM_FEEDS    (NUM_FEEDS),
      .NUM_DOMAINS  (NUM_DOMAINS),
      .NUM_TEMPLATES(NUM_TEMPLATES),
      .NUM_CELLS    (NUM_CELLS)
  ) u_tables (
      .clk            (clk),
      .rst            (rst),
      .global_enable  (control_enable_reg),
      .access_addr    (access_addr_reg),
      .wr_en          (wr_en),
      .wr_data        (merged_reg),
      .wr_allow       (tables_wr_allow),
      .rd_data        (tables_rd_data),
      .rd_hit         (tables_rd_hit),
      .cfg_group      (cfg_group),
      .cfg_feed       (cfg_feed),
      .cfg_template   (cfg_template),
      .cfg_domain     (cfg_domain),
      .cfg_pairmap    (cfg_pairmap),
      .cfg_port       (cfg_port),
      .feed_abandoning(feed_abandoning)
  );

  atk_csr_counters #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_FEEDS(NUM_FEEDS),
      .NUM_BANKS(NUM_BANKS)
  ) u_counters (
      .clk        (clk),
      .rst        (rst),
      .cnt_port   (cnt_port),
      .cnt_feed   (cnt_feed),
      .cnt_out    (cnt_out),
      .cnt_bank   (cnt_bank),
      .cnt_ring   (cnt_ring),
      .cnt_glob   (cnt_glob),
      .snapshot   (snapshot_reg),
      .clear      (clear_reg),
      .access_addr(access_addr_reg),
      .rd_data    (counters_rd_data),
      .rd_hit     (counters_rd_hit)
  );

  atk_csr_occupancy #(
      .NUM_FEEDS(NUM_FEEDS)
  ) u_occupancy (
      .clk            (clk),
      .rst            (rst),
      .access_addr    (access_addr_reg),
      .rd_data        (occupancy_rd_data),
      .rd_hit         (occupancy_rd_hit),
      .free_cells     (free_cells),
      .feed_cells     (feed_cells),
      .feed_cells_peak(feed_cells_peak)
  );

endmodule
