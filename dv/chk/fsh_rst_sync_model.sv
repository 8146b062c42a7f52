// Engine reset synchronizer model

module fsh_rst_sync_model (
    input  logic clk,
    input  logic rst_n,
    output logic out_of_reset
);

  logic sync_q1;

  // Leave reset at the second edge after rst_n rises, as the engine does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q1      <= 1'b0;
      out_of_reset <= 1'b0;
    end else begin
      sync_q1      <= 1'b1;
      out_of_reset <= sync_q1;
    end
  end

endmodule
