module atk_rr_arb_chk #(
    parameter integer N = 4
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic         grant_valid
);

  // GRANT SHAPE
  a_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("atk_rr_arb_chk: grant %b is not one-hot", grant);

  a_only_requesters :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req) == '0)
  else $error("atk_rr_arb_chk: grant %b to a non-requester, req %b", grant, req);

  a_valid_matches :
  assert property (@(posedge clk) disable iff (rst) grant_valid == (req != '0))
  else $error("atk_rr_arb_chk: grant_valid %b with req %b", grant_valid, req);

  a_granted_when_valid :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> grant != '0)
  else $error("atk_rr_arb_chk: no grant while requests are pending");

  // CALLER RULE
  a_advance_with_grant :
  assert property (@(posedge clk) disable iff (rst) advance |-> grant_valid)
  else $error("atk_rr_arb_chk: advance without a grant");

  // FAIRNESS
  // Each requester that keeps its request up is passed over by at most N-1
  // taken grants.
  logic [N-1:0][$clog2(N+1)-1:0] passed;

  always_ff @(posedge clk) begin
    if (rst) begin
      passed <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          passed[i] <= '0;
        end else if (advance) begin
          passed[i] <= passed[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_bounded_wait :
    assert property (@(posedge clk) disable iff (rst) req[i] |-> int'(passed[i]) < N)
    else $error("atk_rr_arb_chk: requester %0d passed over %0d times", i, passed[i]);
  end

endmodule

bind atk_rr_arb atk_rr_arb_chk #(
    .N(N)
) u_atk_rr_arb_chk (
    .clk        (clk),
    .rst        (rst),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid)
);
