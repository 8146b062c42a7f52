// Round-robin arbiter checker

module fsh_rr_arb_chk #(
    parameter int N = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                        N-1:0] req,
    input logic                                 advance,
    input logic [                        N-1:0] grant,
    input logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Grant shape
  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("fsh_rr_arb_chk: grant %b not one-hot", grant);

  a_grant_requested :
  assert property ((grant & ~req) == '0)
  else $error("fsh_rr_arb_chk: grant %b outside request %b", grant, req);

  a_grant_live :
  assert property ((req != '0) |-> (grant != '0))
  else $error("fsh_rr_arb_chk: request %b without grant", req);

  a_grant_index :
  assert property ((grant != '0) |-> grant[grant_index])
  else $error("fsh_rr_arb_chk: index %0d does not match grant %b", grant_index, grant);

  // Advance only when a grant was taken
  a_advance_granted :
  assert property (advance |-> (req != '0))
  else $error("fsh_rr_arb_chk: advance without request");

endmodule

bind fsh_rr_arb fsh_rr_arb_chk #(
    .N(N)
) u_fsh_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);
