// Configuration tables held in flops, with their host words and write rules.
`include "atk_defs.vh"

module atk_csr_tables #(
    parameter NUM_PORTS     = 8,
    parameter NUM_FEEDS     = 32,
    parameter NUM_DOMAINS   = 64,
    parameter NUM_TEMPLATES = 64,
    parameter NUM_CELLS     = 1024
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               global_enable,
    input  wire [                       15:2] access_addr,
    input  wire                               wr_en,
    input  wire [                       31:0] wr_data,
    output wire                               wr_allow,
    output reg  [                       31:0] rd_data,
    output reg                                rd_hit,
    output wire [           64*`ATK_GT_W-1:0] cfg_group,
    output wire [    NUM_FEEDS*`ATK_FT_W-1:0] cfg_feed,
    output wire [NUM_TEMPLATES*`ATK_TT_W-1:0] cfg_template,
    output wire [  NUM_DOMAINS*`ATK_DT_W-1:0] cfg_domain,
    output wire [NUM_DOMAINS*4*`ATK_PM_W-1:0] cfg_pairmap,
    output wire [    NUM_PORTS*`ATK_PT_W-1:0] cfg_port,
    input  wire [              NUM_FEEDS-1:0] feed_abandoning
);

  localparam NUM_GROUPS = 64;
  localparam NUM_PAIRS = NUM_DOMAINS * 4;
  localparam GT_W = `ATK_GT_W;
  localparam FT_W = `ATK_FT_W;
  localparam TT_W = `ATK_TT_W;
  localparam DT_W = `ATK_DT_W;
  localparam PM_W = `ATK_PM_W;
  localparam PT_W = `ATK_PT_W;
  localparam MAX_KEY_BYTES = 32;
  localparam FEED_IW = (NUM_FEEDS > 1) ? $clog2(NUM_FEEDS) : 1;
  localparam MAX_WINDOW = 64;
  localparam QUOTA_SHARE = NUM_CELLS / NUM_FEEDS;
  localparam [3:0] FEED_STATUS = 4'd12;
  localparam [10:0] DEFAULT_QUOTA = (QUOTA_SHARE > 2047) ? 11'd2047 : QUOTA_SHARE[10:0];

  // ADDRESS DECODE
  wire [15:2] addr = access_addr;
  wire in_port = addr[15:9] == 7'h01;
  wire in_feed = addr[15:12] == 4'h1;
  wire in_group = addr[15:12] == 4'h2;
  wire in_template = addr[15:12] == 4'h3;
  wire in_domain = addr[15:12] == 4'h4;
  wire in_pair = addr[15:12] == 4'h5;

  wire [31:0] port_index = {27'd0, addr[8:4]};
  wire [31:0] feed_index = {26'd0, addr[11:6]};
  wire [31:0] group_index = {24'd0, addr[11:4]};
  wire [31:0] template_index = {25'd0, addr[11:5]};
  wire [31:0] domain_index = {25'd0, addr[11:5]};
  wire [31:0] pair_index = {22'd0, addr[11:2]};
  wire [1:0] port_word = addr[3:2];
  wire [3:0] feed_word = addr[5:2];
  wire [1:0] group_word = addr[3:2];
  wire [2:0] template_word = addr[4:2];
  wire [2:0] domain_word = addr[4:2];

  wire port_hit = in_port && port_index < NUM_PORTS && port_word <= 2'd1;
  wire feed_hit = in_feed && feed_index < NUM_FEEDS &&
      (feed_word <= 4'd9 || feed_word == FEED_STATUS);
  wire group_hit = in_group && group_index < NUM_GROUPS && group_word <= 2'd2;
  wire template_hit = in_template && template_index < NUM_TEMPLATES && template_word <= 3'd5;
  wire domain_hit = in_domain && domain_index < NUM_DOMAINS && domain_word <= 3'd5;
  wire pair_hit = in_pair && pair_index < NUM_PAIRS;

  // Indices are forced to zero off their region so every part select stays in range.
  wire [31:0] port_sel = port_hit ? port_index : 32'd0;
  wire [31:0] feed_sel = feed_hit ? feed_index : 32'd0;
  wire [31:0] group_sel = group_hit ? group_index : 32'd0;
  wire [31:0] template_sel = template_hit ? template_index : 32'd0;
  wire [31:0] domain_sel = domain_hit ? domain_index : 32'd0;
  wire [31:0] pair_sel = pair_hit ? pair_index : 32'd0;

  // TABLE STORAGE
  wire [NUM_PORTS*PT_W-1:0] port_flat;
  wire [NUM_FEEDS*FT_W-1:0] feed_flat;
  wire [NUM_GROUPS*GT_W-1:0] group_flat;
  wire [NUM_TEMPLATES*TT_W-1:0] template_flat;
  wire [NUM_DOMAINS*DT_W-1:0] domain_flat;
  wire [NUM_PAIRS*PM_W-1:0] pair_flat;

  wire [7:0] port_enable;  // padded to the port field range
  wire [31:0] feed_enable;  // padded to the feed field range
  wire [63:0] domain_enable;  // padded to the domain field range

  // HOST WORD WRITES
  function [PT_W-1:0] port_write;
    input [PT_W-1:0] entry;
    input [1:0] word;
    input [23:0] data;
    begin
      port_write = entry;
      case (word)
        2'd0: port_write[`ATK_PT_ENABLE] = data[0];
        default: port_write[`ATK_PT_BYTE_TIME] = data[23:0];
      endcase
    end
  endfunction

  function [FT_W-1:0] feed_write;
    input [FT_W-1:0] entry;
    input [3:0] word;
    input [31:0] data;
    reg [63:0] sequence_start;
    begin
      feed_write = entry;
      sequence_start = entry[`ATK_FT_START_SEQ];
      case (word)
        4'd0: begin
          feed_write[`ATK_FT_ENABLE] = data[0];
          feed_write[`ATK_FT_OUT_EN] = data[1];
        end
        4'd1: begin
          feed_write[`ATK_FT_LINE_EN] = data[2:0];
          feed_write[`ATK_FT_PORT_A]  = data[6:4];
          feed_write[`ATK_FT_PORT_B]  = data[10:8];
          feed_write[`ATK_FT_PORT_R]  = data[14:12];
          feed_write[`ATK_FT_LANE]    = data[18:16];
        end
        4'd2: feed_write[`ATK_FT_WINDOW] = data[6:0];
        4'd3: begin
          feed_write[`ATK_FT_ADM_QUOTA] = data[10:0];
          feed_write[`ATK_FT_OUT_QUOTA] = data[26:16];
        end
        4'd4: begin
          sequence_start[31:0] = data;
          feed_write[`ATK_FT_START_SEQ] = sequence_start;
        end
        4'd5: begin
          sequence_start[63:32] = data;
          feed_write[`ATK_FT_START_SEQ] = sequence_start;
        end
        4'd6: feed_write[`ATK_FT_REORDER_TO] = data;
        4'd7: feed_write[`ATK_FT_RECOVER_TO] = data;
        4'd8: feed_write[`ATK_FT_SILENCE_TO] = data;
        default: feed_write[`ATK_FT_DRAIN_TO] = data;
      endcase
    end
  endfunction

  function [FT_W-1:0] feed_default;
    input [2:0] lane;
    begin
      feed_default = {FT_W{1'b0}};
      feed_default[`ATK_FT_LANE] = lane;
      feed_default[`ATK_FT_ADM_QUOTA] = DEFAULT_QUOTA;
      feed_default[`ATK_FT_OUT_QUOTA] = DEFAULT_QUOTA;
      feed_default[`ATK_FT_START_SEQ] = 64'd1;
    end
  endfunction

  function [GT_W-1:0] group_write;
    input [GT_W-1:0] entry;
    input [1:0] word;
    input [31:0] data;
    begin
      group_write = entry;
      case (word)
        2'd0: begin
          group_write[`ATK_GT_VALID] = data[0];
          group_write[`ATK_GT_PORT]  = data[6:4];
          group_write[`ATK_GT_LINE]  = data[9:8];
          group_write[`ATK_GT_FEED]  = data[20:16];
        end
        2'd1: group_write[`ATK_GT_UDP] = data[15:0];
        default: group_write[`ATK_GT_IP] = data;
      endcase
    end
  endfunction

  function [TT_W-1:0] template_write;
    input [TT_W-1:0] entry;
    input [2:0] word;
    // verilator lint_off UNUSEDSIGNAL
    input [23:0] data;  // bits 15:13 are reserved in every template word
    // verilator lint_on UNUSEDSIGNAL
    begin
      template_write = entry;
      case (word)
        3'd0: begin
          template_write[`ATK_TT_VALID] = data[0];
          template_write[`ATK_TT_FEED]  = data[12:8];
          template_write[`ATK_TT_TYPE]  = data[23:16];
        end
        3'd1: begin
          template_write[`ATK_TT_DOMAIN] = data[5:0];
          template_write[`ATK_TT_SLOT]   = data[9:8];
        end
        3'd2: begin
          template_write[`ATK_TT_OFF0] = data[7:0];
          template_write[`ATK_TT_LEN0] = data[21:16];
        end
        3'd3: begin
          template_write[`ATK_TT_OFF1] = data[7:0];
          template_write[`ATK_TT_LEN1] = data[21:16];
        end
        3'd4: begin
          template_write[`ATK_TT_OFF2] = data[7:0];
          template_write[`ATK_TT_LEN2] = data[21:16];
        end
        default: begin
          template_write[`ATK_TT_OFF3] = data[7:0];
          template_write[`ATK_TT_LEN3] = data[21:16];
        end
      endcase
    end
  endfunction

  function [DT_W-1:0] domain_write;
    input [DT_W-1:0] entry;
    input [2:0] word;
    input [31:0] data;
    reg [63:0] seed;
    begin
      domain_write = entry;
      seed = entry[`ATK_DT_SEED];
      case (word)
        3'd0: domain_write[`ATK_DT_ENABLE] = data[0];
        3'd1: begin
          domain_write[`ATK_DT_MEMBERS]  = data[3:0];
          domain_write[`ATK_DT_SAMPLE_K] = data[12:8];
        end
        3'd2: domain_write[`ATK_DT_WINDOW] = data[30:0];
        3'd3: domain_write[`ATK_DT_THRESHOLD] = data;
        3'd4: begin
          seed[31:0] = data;
          domain_write[`ATK_DT_SEED] = seed;
        end
        default: begin
          seed[63:32] = data;
          domain_write[`ATK_DT_SEED] = seed;
        end
      endcase
    end
  endfunction

  function [PM_W-1:0] pair_write;
    // verilator lint_off UNUSEDSIGNAL
    input [13:0] data;  // bits 7:1 are reserved
    // verilator lint_on UNUSEDSIGNAL
    begin
      pair_write = {PM_W{1'b0}};
      pair_write[`ATK_PM_VALID] = data[0];
      pair_write[`ATK_PM_HIST] = data[13:8];
    end
  endfunction

  // ENTRIES
  genvar i;
  generate
    for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_port
      reg [PT_W-1:0] entry_reg;
      always @(posedge clk) begin
        if (rst) entry_reg <= {PT_W{1'b0}};
        else if (wr_en && port_hit && port_index == i)
          entry_reg <= port_write(entry_reg, port_word, wr_data[23:0]);
      end
      assign port_flat[i*PT_W+:PT_W] = entry_reg;
    end

    for (i = 0; i < 8; i = i + 1) begin : g_port_enable
      if (i < NUM_PORTS) begin : g_used
        assign port_enable[i] = port_flat[i*PT_W+`ATK_PT_ENABLE];
      end else begin : g_unused
        assign port_enable[i] = 1'b0;
      end
    end

    for (i = 0; i < NUM_FEEDS; i = i + 1) begin : g_feed
      localparam integer LANE_NUMBER = i % NUM_PORTS;
      localparam [2:0] DEFAULT_LANE = LANE_NUMBER[2:0];
      reg [FT_W-1:0] entry_reg;
      always @(posedge clk) begin
        if (rst) entry_reg <= feed_default(DEFAULT_LANE);
        else if (wr_en && feed_hit && feed_index == i)
          entry_reg <= feed_write(entry_reg, feed_word, wr_data);
      end
      assign feed_flat[i*FT_W+:FT_W] = entry_reg;
    end

    for (i = 0; i < 32; i = i + 1) begin : g_feed_enable
      if (i < NUM_FEEDS) begin : g_used
        assign feed_enable[i] = feed_flat[i*FT_W+`ATK_FT_ENABLE];
      end else begin : g_unused
        assign feed_enable[i] = 1'b0;
      end
    end

    for (i = 0; i < NUM_GROUPS; i = i + 1) begin : g_group
      reg [GT_W-1:0] entry_reg;
      always @(posedge clk) begin
        if (rst) entry_reg <= {GT_W{1'b0}};
        else if (wr_en && group_hit && group_index == i)
          entry_reg <= group_write(entry_reg, group_word, wr_data);
      end
      assign group_flat[i*GT_W+:GT_W] = entry_reg;
    end

    for (i = 0; i < NUM_TEMPLATES; i = i + 1) begin : g_template
      reg [TT_W-1:0] entry_reg;
      always @(posedge clk) begin
        if (rst) entry_reg <= {TT_W{1'b0}};
        else if (wr_en && template_hit && template_index == i)
          entry_reg <= template_write(entry_reg, template_word, wr_data[23:0]);
      end
      assign template_flat[i*TT_W+:TT_W] = entry_reg;
    end

    for (i = 0; i < NUM_DOMAINS; i = i + 1) begin : g_domain
      reg [DT_W-1:0] entry_reg;
      always @(posedge clk) begin
        if (rst) entry_reg <= {DT_W{1'b0}};
        else if (wr_en && domain_hit && domain_index == i)
          entry_reg <= domain_write(entry_reg, domain_word, wr_data);
      end
      assign domain_flat[i*DT_W+:DT_W] = entry_reg;
    end

    for (i = 0; i < 64; i = i + 1) begin : g_domain_enable
      if (i < NUM_DOMAINS) begin : g_used
        assign domain_enable[i] = domain_flat[i*DT_W+`ATK_DT_ENABLE];
      end else begin : g_unused
        assign domain_enable[i] = 1'b0;
      end
    end

    for (i = 0; i < NUM_PAIRS; i = i + 1) begin : g_pair
      reg [PM_W-1:0] entry_reg;
      always @(posedge clk) begin
        if (rst) entry_reg <= {PM_W{1'b0}};
        else if (wr_en && pair_hit && pair_index == i) entry_reg <= pair_write(wr_data[13:0]);
      end
      assign pair_flat[i*PM_W+:PM_W] = entry_reg;
    end

    // The global enable reaches the ports through their table entries.
    for (i = 0; i < NUM_PORTS; i = i + 1) begin : g_port_out
      assign cfg_port[i*PT_W+:PT_W] = {
        port_flat[i*PT_W+1+:PT_W-1], port_flat[i*PT_W+`ATK_PT_ENABLE] & global_enable
      };
    end
  endgenerate

  assign cfg_feed = feed_flat;
  assign cfg_group = group_flat;
  assign cfg_template = template_flat;
  assign cfg_domain = domain_flat;
  assign cfg_pairmap = pair_flat;

  // SELECTED ENTRIES
  wire [PT_W-1:0] port_entry = port_flat[port_sel*PT_W+:PT_W];
  wire [FT_W-1:0] feed_entry = feed_flat[feed_sel*FT_W+:FT_W];
  wire [GT_W-1:0] group_entry = group_flat[group_sel*GT_W+:GT_W];
  wire [TT_W-1:0] template_entry = template_flat[template_sel*TT_W+:TT_W];
  wire [DT_W-1:0] domain_entry = domain_flat[domain_sel*DT_W+:DT_W];
  wire [PM_W-1:0] pair_entry = pair_flat[pair_sel*PM_W+:PM_W];

  // WRITE RULES
  wire [4:0] group_old_feed = group_entry[`ATK_GT_FEED];
  wire [4:0] group_new_feed = wr_data[20:16];
  wire [4:0] template_old_feed = template_entry[`ATK_TT_FEED];
  wire [4:0] template_new_feed = wr_data[12:8];
  wire [5:0] pair_domain = pair_sel[7:2];

  wire port_allow = port_word == 2'd0 || !(port_enable[port_sel[2:0]] && global_enable);

  wire lines_legal = {29'd0, wr_data[6:4]} < NUM_PORTS && {29'd0, wr_data[10:8]} < NUM_PORTS &&
      {29'd0, wr_data[14:12]} < NUM_PORTS && {29'd0, wr_data[18:16]} < NUM_PORTS;
  wire window_legal = {25'd0, wr_data[6:0]} <= MAX_WINDOW;
  // A feed with abandoned packets left takes no enable and no new lines, because
  // the sequencer follows those packets on the lines they came from.
  wire feed_abandoned = feed_abandoning[feed_sel[FEED_IW-1:0]];
  wire feed_ctrl_allow = !(wr_data[0] && feed_abandoned);
  wire feed_table_allow = !feed_enable[feed_sel[4:0]] &&
      (feed_word != 4'd1 || (lines_legal && !feed_abandoned)) &&
      (feed_word != 4'd2 || window_legal);
  wire feed_allow = feed_word != FEED_STATUS &&
      (feed_word == 4'd0 ? feed_ctrl_allow : feed_table_allow);

  wire group_map_legal = {27'd0, group_new_feed} < NUM_FEEDS && !feed_enable[group_new_feed] &&
      {29'd0, wr_data[6:4]} < NUM_PORTS && wr_data[9:8] != 2'd3;
  wire group_allow = !feed_enable[group_old_feed] && (group_word != 2'd0 || group_map_legal);

  reg [7:0] key_bytes;
  always @(*) begin
    key_bytes = {2'd0, template_entry[`ATK_TT_LEN0]} + {2'd0, template_entry[`ATK_TT_LEN1]} +
        {2'd0, template_entry[`ATK_TT_LEN2]} + {2'd0, template_entry[`ATK_TT_LEN3]};
    case (template_word)
      3'd2: key_bytes = key_bytes - {2'd0, template_entry[`ATK_TT_LEN0]} + {2'd0, wr_data[21:16]};
      3'd3: key_bytes = key_bytes - {2'd0, template_entry[`ATK_TT_LEN1]} + {2'd0, wr_data[21:16]};
      3'd4: key_bytes = key_bytes - {2'd0, template_entry[`ATK_TT_LEN2]} + {2'd0, wr_data[21:16]};
      3'd5: key_bytes = key_bytes - {2'd0, template_entry[`ATK_TT_LEN3]} + {2'd0, wr_data[21:16]};
      default: ;
    endcase
  end

  wire template_match_legal = {27'd0, template_new_feed} < NUM_FEEDS &&
      !feed_enable[template_new_feed];
  wire template_join_legal = {26'd0, wr_data[5:0]} < NUM_DOMAINS;
  wire template_field_legal = key_bytes <= MAX_KEY_BYTES;
  wire template_allow = !feed_enable[template_old_feed] &&
      (template_word != 3'd0 || template_match_legal) &&
      (template_word != 3'd1 || template_join_legal) &&
      (template_word < 3'd2 || template_field_legal);

  wire domain_allow = domain_word == 3'd0 || !domain_enable[domain_sel[5:0]];
  wire pair_allow = !domain_enable[pair_domain];

  assign wr_allow = (port_hit && port_allow) || (feed_hit && feed_allow) ||
      (group_hit && group_allow) || (template_hit && template_allow) ||
      (domain_hit && domain_allow) || (pair_hit && pair_allow);

  // READ PIPELINE
  localparam [2:0] REGION_PORT = 3'd0;
  localparam [2:0] REGION_FEED = 3'd1;
  localparam [2:0] REGION_GROUP = 3'd2;
  localparam [2:0] REGION_TEMPLATE = 3'd3;
  localparam [2:0] REGION_DOMAIN = 3'd4;
  localparam [2:0] REGION_PAIR = 3'd5;

  reg [2:0] region;
  always @(*) begin
    if (feed_hit) region = REGION_FEED;
    else if (group_hit) region = REGION_GROUP;
    else if (template_hit) region = REGION_TEMPLATE;
    else if (domain_hit) region = REGION_DOMAIN;
    else if (pair_hit) region = REGION_PAIR;
    else region = REGION_PORT;
  end

  reg [PT_W-1:0] port_entry_reg;
  reg [FT_W-1:0] feed_entry_reg;
  reg [FEED_IW-1:0] feed_sel_reg;
  reg [GT_W-1:0] group_entry_reg;
  reg [TT_W-1:0] template_entry_reg;
  reg [DT_W-1:0] domain_entry_reg;
  reg [PM_W-1:0] pair_entry_reg;
  reg [2:0] region_reg;
  reg [3:0] word_reg;
  reg hit_reg;

  always @(posedge clk) begin
    if (rst) begin
      region_reg <= REGION_PORT;
      word_reg   <= 4'd0;
      hit_reg    <= 1'b0;
    end else begin
      region_reg <= region;
      word_reg   <= addr[5:2];
      hit_reg    <= port_hit || feed_hit || group_hit || template_hit || domain_hit || pair_hit;
    end
  end

  always @(posedge clk) begin
    port_entry_reg     <= port_entry;
    feed_entry_reg     <= feed_entry;
    feed_sel_reg       <= feed_sel[FEED_IW-1:0];
    group_entry_reg    <= group_entry;
    template_entry_reg <= template_entry;
    domain_entry_reg   <= domain_entry;
    pair_entry_reg     <= pair_entry;
  end

  // HOST WORD VIEWS
  reg [31:0] port_word_view;
  reg [31:0] feed_word_view;
  reg [31:0] group_word_view;
  reg [31:0] template_word_view;
  reg [31:0] domain_word_view;
  wire [31:0] pair_word_view = {
    18'd0, pair_entry_reg[`ATK_PM_HIST], 7'd0, pair_entry_reg[`ATK_PM_VALID]
  };
  wire [63:0] feed_sequence = feed_entry_reg[`ATK_FT_START_SEQ];
  wire [63:0] domain_seed = domain_entry_reg[`ATK_DT_SEED];

  always @(*) begin
    case (word_reg[1:0])
      2'd0: port_word_view = {31'd0, port_entry_reg[`ATK_PT_ENABLE]};
      default: port_word_view = {8'd0, port_entry_reg[`ATK_PT_BYTE_TIME]};
    endcase

    case (word_reg)
      4'd0:
      feed_word_view = {30'd0, feed_entry_reg[`ATK_FT_OUT_EN], feed_entry_reg[`ATK_FT_ENABLE]};
      4'd1:
      feed_word_view = {
        13'd0,
        feed_entry_reg[`ATK_FT_LANE],
        1'b0,
        feed_entry_reg[`ATK_FT_PORT_R],
        1'b0,
        feed_entry_reg[`ATK_FT_PORT_B],
        1'b0,
        feed_entry_reg[`ATK_FT_PORT_A],
        1'b0,
        feed_entry_reg[`ATK_FT_LINE_EN]
      };
      4'd2: feed_word_view = {25'd0, feed_entry_reg[`ATK_FT_WINDOW]};
      4'd3:
      feed_word_view = {
        5'd0, feed_entry_reg[`ATK_FT_OUT_QUOTA], 5'd0, feed_entry_reg[`ATK_FT_ADM_QUOTA]
      };
      4'd4: feed_word_view = feed_sequence[31:0];
      4'd5: feed_word_view = feed_sequence[63:32];
      4'd6: feed_word_view = feed_entry_reg[`ATK_FT_REORDER_TO];
      4'd7: feed_word_view = feed_entry_reg[`ATK_FT_RECOVER_TO];
      4'd8: feed_word_view = feed_entry_reg[`ATK_FT_SILENCE_TO];
      // Read a cycle after the table words, so that a read started right after
      // a disable already sees the ports' marks.
      FEED_STATUS: feed_word_view = {31'd0, feed_abandoning[feed_sel_reg]};
      default: feed_word_view = feed_entry_reg[`ATK_FT_DRAIN_TO];
    endcase

    case (word_reg[1:0])
      2'd0:
      group_word_view = {
        11'd0,
        group_entry_reg[`ATK_GT_FEED],
        6'd0,
        group_entry_reg[`ATK_GT_LINE],
        1'b0,
        group_entry_reg[`ATK_GT_PORT],
        3'd0,
        group_entry_reg[`ATK_GT_VALID]
      };
      2'd1: group_word_view = {16'd0, group_entry_reg[`ATK_GT_UDP]};
      default: group_word_view = group_entry_reg[`ATK_GT_IP];
    endcase

    case (word_reg[2:0])
      3'd0:
      template_word_view = {
        8'd0,
        template_entry_reg[`ATK_TT_TYPE],
        3'd0,
        template_entry_reg[`ATK_TT_FEED],
        7'd0,
        template_entry_reg[`ATK_TT_VALID]
      };
      3'd1:
      template_word_view = {
        22'd0, template_entry_reg[`ATK_TT_SLOT], 2'd0, template_entry_reg[`ATK_TT_DOMAIN]
      };
      3'd2:
      template_word_view = {
        10'd0, template_entry_reg[`ATK_TT_LEN0], 8'd0, template_entry_reg[`ATK_TT_OFF0]
      };
      3'd3:
      template_word_view = {
        10'd0, template_entry_reg[`ATK_TT_LEN1], 8'd0, template_entry_reg[`ATK_TT_OFF1]
      };
      3'd4:
      template_word_view = {
        10'd0, template_entry_reg[`ATK_TT_LEN2], 8'd0, template_entry_reg[`ATK_TT_OFF2]
      };
      default:
      template_word_view = {
        10'd0, template_entry_reg[`ATK_TT_LEN3], 8'd0, template_entry_reg[`ATK_TT_OFF3]
      };
    endcase

    case (word_reg[2:0])
      3'd0: domain_word_view = {31'd0, domain_entry_reg[`ATK_DT_ENABLE]};
      3'd1:
      domain_word_view = {
        19'd0, domain_entry_reg[`ATK_DT_SAMPLE_K], 4'd0, domain_entry_reg[`ATK_DT_MEMBERS]
      };
      3'd2: domain_word_view = {1'b0, domain_entry_reg[`ATK_DT_WINDOW]};
      3'd3: domain_word_view = domain_entry_reg[`ATK_DT_THRESHOLD];
      3'd4: domain_word_view = domain_seed[31:0];
      default: domain_word_view = domain_seed[63:32];
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_data <= 32'd0;
      rd_hit  <= 1'b0;
    end else begin
      rd_hit <= hit_reg;
      if (!hit_reg) rd_data <= 32'd0;
      else begin
        case (region_reg)
          REGION_FEED: rd_data <= feed_word_view;
          REGION_GROUP: rd_data <= group_word_view;
          REGION_TEMPLATE: rd_data <= template_word_view;
          REGION_DOMAIN: rd_data <= domain_word_view;
          REGION_PAIR: rd_data <= pair_word_view;
          default: rd_data <= port_word_view;
        endcase
      end
    end
  end

endmodule
