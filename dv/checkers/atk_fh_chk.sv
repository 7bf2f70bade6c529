`include "atk_defs.vh"

module atk_fh_chk #(
    parameter integer NUM_PORTS = 8
) (
    input logic                           clk,
    input logic                           rst,
    input logic [          NUM_PORTS-1:0] ev_valid,
    input logic [NUM_PORTS*`ATK_EV_W-1:0] ev_data,
    input logic [          NUM_PORTS-1:0] start_request,
    input logic [          NUM_PORTS-1:0] start_grant
);

  // PACKET STARTS OF THE BLOCK
  int starts;
  logic [`ATK_EV_W-1:0] word;

  always_comb begin
    starts = 0;
    word   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      word = ev_data[p*`ATK_EV_W+:`ATK_EV_W];
      if (ev_valid[p] && (word[`ATK_EV_KIND] == `ATK_EV_PKT || word[`ATK_EV_KIND] == `ATK_EV_REFUSED)) begin
        starts++;
      end
    end
  end

  a_one_start :
  assert property (@(posedge clk) disable iff (rst) starts <= 1)
  else $error("atk_fh_chk: %0d PKT, heartbeat or REFUSED events in one cycle", starts);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(start_grant))
  else $error("atk_fh_chk: start grant to more than one port");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (start_grant & ~start_request) == '0)
  else $error("atk_fh_chk: start grant without a request");

  // A port that asks for a start is granted within NUM_PORTS cycles, the
  // last for the registered grant.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wait
    a_start_wait :
    assert property (@(posedge clk) disable iff (rst)
        start_request[p] |-> ##[0:NUM_PORTS] start_grant[p])
    else $error("atk_fh_chk: port %0d waited more than %0d cycles for the start grant", p, NUM_PORTS);
  end

endmodule

bind atk_fh atk_fh_chk #(
    .NUM_PORTS(NUM_PORTS)
) chk (
    .clk          (clk),
    .rst          (rst),
    .ev_valid     (ev_valid),
    .ev_data      (ev_data),
    .start_request(start_request),
    .start_grant  (start_grant_reg)
);
