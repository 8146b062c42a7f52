// Reset synchronizer

module fsh_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic sync_meta_q;
  logic sync_out_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_meta_q <= 1'b0;
      sync_out_q  <= 1'b0;
    end else begin
      sync_meta_q <= 1'b1;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign rst_n_out = sync_out_q;

endmodule
