// Takes one feed's three lines from the ports' event buses.
`include "atk_defs.vh"

module atk_seq_lines #(
    parameter integer FEED      = 0,
    parameter integer NUM_PORTS = 8
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [          NUM_PORTS-1:0] s_ev_valid,
    input  wire [NUM_PORTS*`ATK_EV_W-1:0] s_ev_data,
    input  wire                           feed_enable,
    input  wire [                    2:0] line_enable,
    input  wire [      3*`ATK_PORT_W-1:0] line_ports,
    output reg  [                    2:0] ev_valid,
    output reg  [        3*`ATK_EV_W-1:0] ev_data,
    output reg  [                    2:0] ev_abandon      // packet start of a disabled feed or line
);

  localparam integer LINES = 3;
  localparam integer EV_W = `ATK_EV_W;
  localparam integer PORT_W = `ATK_PORT_W;

  // PORT SELECT
  reg [LINES-1:0] port_valid;
  reg [LINES*EV_W-1:0] port_data;

  always @(*) begin : select
    integer line;
    integer port;
    port_valid = {LINES{1'b0}};
    port_data  = {LINES * EV_W{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        if (line_ports[line*PORT_W+:PORT_W] == port[PORT_W-1:0]) begin
          port_valid[line] = s_ev_valid[port];
          port_data[line*EV_W+:EV_W] = s_ev_data[port*EV_W+:EV_W];
        end
      end
    end
  end

  // FILTER AND PACKET TRACKING
  // MSG and END events follow a taken PKT until the END, even after the feed
  // or the line is disabled. The ports admit no packet of a disabled feed, so
  // a packet start of a disabled feed or line belongs to a packet admitted
  // before the disable. It is taken as abandoned to give it its outcome.
  reg [LINES-1:0] open_reg;
  reg [LINES-1:0] take;
  reg [LINES-1:0] abandon;
  reg [LINES-1:0] open_next;

  always @(*) begin : filter
    integer line;
    reg [EV_W-1:0] event_data;
    reg ours;
    for (line = 0; line < LINES; line = line + 1) begin
      event_data = port_data[line*EV_W+:EV_W];
      ours = port_valid[line] && event_data[`ATK_EV_FEED] == FEED[`ATK_FEED_W-1:0] &&
          event_data[`ATK_EV_LINE] == line[1:0];
      take[line] = 1'b0;
      abandon[line] = 1'b0;
      open_next[line] = open_reg[line];
      case (event_data[`ATK_EV_KIND])
        `ATK_EV_PKT: begin
          if (event_data[`ATK_EV_HEARTBEAT]) begin
            take[line] = ours && feed_enable && line_enable[line];
          end else begin
            take[line] = ours;
            abandon[line] = !(feed_enable && line_enable[line]);
            if (take[line]) open_next[line] = 1'b1;
          end
        end
        `ATK_EV_REFUSED: take[line] = ours && feed_enable && line_enable[line];
        `ATK_EV_MSG: take[line] = ours && open_reg[line];
        default: begin
          take[line] = ours && open_reg[line];
          if (take[line]) open_next[line] = 1'b0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {LINES{1'b0}};
      ev_valid <= {LINES{1'b0}};
    end else begin
      open_reg <= open_next;
      ev_valid <= take;
    end
    ev_data <= port_data;
    ev_abandon <= abandon;
  end

endmodule
