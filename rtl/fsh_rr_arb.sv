// Round-robin arbiter

module fsh_rr_arb #(
    parameter int N = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [                        N-1:0] req,
    input  logic                                 advance,
    output logic [                        N-1:0] grant,
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  // Requesters at or above the priority pointer
  logic [N-1:0] arb_mask_q;
  logic [N-1:0] arb_mask_d;
  logic [N-1:0] req_masked;
  logic [N-1:0] grant_masked;
  logic [N-1:0] grant_unmasked;

  assign req_masked = req & arb_mask_q;

  // Pick the lowest requester of each set
  always_comb begin
    grant_masked   = '0;
    grant_unmasked = '0;
    for (int i = 0; i < N; i++) begin
      if (req_masked[i] && (grant_masked == '0)) begin
        grant_masked[i] = 1'b1;
      end
      if (req[i] && (grant_unmasked == '0)) begin
        grant_unmasked[i] = 1'b1;
      end
    end
  end

  assign grant = (req_masked != '0) ? grant_masked : grant_unmasked;

  // Encode the grant
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = grant_index | INDEX_W'(i);
      end
    end
  end

  // Move the pointer just past the granted requester
  always_comb begin
    arb_mask_d = '0;
    for (int i = 1; i < N; i++) begin
      arb_mask_d[i] = arb_mask_d[i-1] | grant[i-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= '1;
    end else if (advance && (req != '0)) begin
      arb_mask_q <= (arb_mask_d == '0) ? '1 : arb_mask_d;
    end
  end

endmodule
