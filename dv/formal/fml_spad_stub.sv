// Scratchpad stand-in

module fml_spad_stub
  import fsh_pkg::*;
#(
    parameter  int ARRAY_N     = DEFAULT_ARRAY_N,
    parameter  int D_MAX       = DEFAULT_D_MAX,
    parameter  int F_MAX       = DEFAULT_F_MAX,
    localparam int CHUNK_BITS  = 64 * 16,
    localparam int CHUNK_ELEMS = 64 / ARRAY_N
) (
    input logic clk,
    input logic rst_n,

    // Free choices
    input logic                    any_start,
    input logic   [    FEAT_W-1:0] any_last_feature,
    input logic   [     DIM_W-1:0] any_dim,
    input logic                    any_dense_first,
    input logic                    any_out_bf16,
    input sstat_t                  any_stat,
    input logic   [CHUNK_BITS-1:0] any_rd_data,
    input logic   [   ARRAY_N-1:0] any_rd_ue,

    // Start through the open gate
    input  logic    start_gate,
    output logic    spad_ia_start_valid,
    output sample_t spad_ia_start,

    // Operand reads
    input  logic                  ia_spad_rd_valid,
    input  logic [   ARRAY_N-1:0] ia_spad_rd_mask,
    output logic                  spad_ia_rd_valid,
    output logic [CHUNK_BITS-1:0] spad_ia_rd_data,
    output logic [   ARRAY_N-1:0] spad_ia_rd_ue
);

  logic [SERIAL_W-1:0] spad_serial_q;
  logic [SAMPLE_W-1:0] spad_sample_q;
  logic [SPAD_RD_LAT-1:0] spad_rd_valid_q;
  logic [ARRAY_N-1:0] spad_rd_mask_q[SPAD_RD_LAT];

  // Number the samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_serial_q <= '0;
      spad_sample_q <= '0;
    end else if (spad_ia_start_valid) begin
      spad_serial_q <= spad_serial_q + SERIAL_W'(1);
      spad_sample_q <= spad_sample_q + SAMPLE_W'(1);
    end
  end

  assign spad_ia_start_valid = rst_n && any_start && start_gate;

  // Fold the free choices into F from 2 to F_MAX and D up to D_MAX
  always_comb begin
    spad_ia_start = '0;
    spad_ia_start.meta.serial = spad_serial_q;
    spad_ia_start.meta.sample = spad_sample_q;
    spad_ia_start.meta.last_feature =
        (any_last_feature == '0 || int'(any_last_feature) >= F_MAX) ? FEAT_W'(1) : any_last_feature;
    spad_ia_start.meta.dim = (int'(any_dim) >= D_MAX / DIM_STEP) ? '0 : any_dim;
    spad_ia_start.meta.dense_first = any_dense_first;
    spad_ia_start.meta.out_bf16 = any_out_bf16;
    spad_ia_start.stat = any_stat;
  end

  // Answer reads after SPAD_RD_LAT cycles, masked lanes zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_rd_valid_q <= '0;
    end else begin
      spad_rd_valid_q <= {spad_rd_valid_q[SPAD_RD_LAT-2:0], ia_spad_rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    spad_rd_mask_q[0] <= ia_spad_rd_mask;
    for (int stage = 1; stage < SPAD_RD_LAT; stage++) begin
      spad_rd_mask_q[stage] <= spad_rd_mask_q[stage-1];
    end
  end

  always_comb begin
    spad_ia_rd_valid = spad_rd_valid_q[SPAD_RD_LAT-1];
    spad_ia_rd_data = '0;
    spad_ia_rd_ue = '0;
    if (spad_ia_rd_valid) begin
      for (int lane = 0; lane < ARRAY_N; lane++) begin
        if (spad_rd_mask_q[SPAD_RD_LAT-1][lane]) begin
          spad_ia_rd_data[lane*CHUNK_ELEMS*16+:CHUNK_ELEMS*16] =
              any_rd_data[lane*CHUNK_ELEMS*16+:CHUNK_ELEMS*16];
          spad_ia_rd_ue[lane] = any_rd_ue[lane];
        end
      end
    end
  end

endmodule
