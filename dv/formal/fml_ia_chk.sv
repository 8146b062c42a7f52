// Interaction array timing checks

module fml_ia_chk
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX   = DEFAULT_D_MAX,
    parameter int F_MAX   = DEFAULT_F_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                  spad_ia_start_valid,
    input sample_t               spad_ia_start,
    input logic                  ia_spad_start_ready,
    input logic                  ia_flat_start_valid,
    input logic                  ia_flat_row_valid,
    input logic    [ FEAT_W-1:0] ia_flat_row_feature,
    input logic    [ FEAT_W-1:0] ia_flat_row_col,
    input logic    [ARRAY_N-1:0] ia_flat_row_mask,
    input logic                  ia_flat_dense_valid,
    input logic    [        7:0] ia_flat_dense_index,
    input logic                  ia_flat_done_valid
);

  logic gate;
  logic stream_start;
  logic dense_valid;
  logic [7:0] dense_index;
  logic row_valid;
  logic [FEAT_W-1:0] row_feature;
  logic [FEAT_W-1:0] row_col;
  logic [ARRAY_N-1:0] row_mask;
  logic done;
  logic overlap;

  /* verilator lint_off PINCONNECTEMPTY */
  fml_ia_model #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_model (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (spad_ia_start_valid),
      .start             (spad_ia_start),
      .gate              (gate),
      .stream_start      (stream_start),
      .dense_valid       (dense_valid),
      .dense_index       (dense_index),
      .row_valid         (row_valid),
      .row_feature       (row_feature),
      .row_col           (row_col),
      .row_mask          (row_mask),
      .done              (done),
      .overlap           (overlap),
      .entry_busy        (),
      .entry_elapsed     (),
      .entry_last_feature(),
      .entry_dim         (),
      .latest            (),
      .start_seen        (),
      .settled           (),
      .started           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin : immediate
    if (rst_n) begin
      // Start gate and stream start at their cycles
      a_ia_gate : assert (ia_spad_start_ready == gate);
      a_ia_stream :
      assert (ia_flat_start_valid == stream_start && ia_flat_dense_valid == dense_valid);
      if (dense_valid) begin
        a_ia_dense_index : assert (ia_flat_dense_index == dense_index);
      end

      // Every tile row at its cycle, exact masks, done with the last row
      a_ia_row : assert (ia_flat_row_valid == row_valid && ia_flat_done_valid == done && !overlap);
      if (row_valid) begin
        a_ia_row_pairs :
        assert (ia_flat_row_feature == row_feature && ia_flat_row_col == row_col &&
                ia_flat_row_mask == row_mask);
      end
    end
  end

`ifndef FORMAL
  // Same properties in concurrent form for simulation
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Start gate and stream start at their cycles
  a_ia_gate :
  assert property (ia_spad_start_ready == gate)
  else $error("fml_ia_chk: start gate %0b, schedule says %0b", ia_spad_start_ready, gate);

  a_ia_stream :
  assert property (ia_flat_start_valid == stream_start && ia_flat_dense_valid == dense_valid)
  else $error("fml_ia_chk: stream start or dense element off its cycle");

  a_ia_dense_index :
  assert property (dense_valid |-> ia_flat_dense_index == dense_index)
  else $error("fml_ia_chk: dense index %0d, expected %0d", ia_flat_dense_index, dense_index);

  // Every tile row at its cycle, exact masks, done with the last row
  a_ia_row :
  assert property (ia_flat_row_valid == row_valid && ia_flat_done_valid == done && !overlap)
  else
    $error(
        "fml_ia_chk: row valid %0b or done %0b off the schedule",
        ia_flat_row_valid,
        ia_flat_done_valid
    );

  a_ia_row_pairs :
  assert property (row_valid |->
      ia_flat_row_feature == row_feature && ia_flat_row_col == row_col &&
      ia_flat_row_mask == row_mask)
  else
    $error(
        "fml_ia_chk: row %0d column %0d mask %b, expected row %0d column %0d mask %b",
        ia_flat_row_feature,
        ia_flat_row_col,
        ia_flat_row_mask,
        row_feature,
        row_col,
        row_mask
    );
`endif

endmodule

bind fsh_ia fml_ia_chk #(
    .ARRAY_N(ARRAY_N),
    .D_MAX  (D_MAX),
    .F_MAX  (F_MAX)
) u_fml_ia_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .spad_ia_start_valid(spad_ia_start_valid),
    .spad_ia_start      (spad_ia_start),
    .ia_spad_start_ready(ia_spad_start_ready),
    .ia_flat_start_valid(ia_flat_start_valid),
    .ia_flat_row_valid  (ia_flat_row_valid),
    .ia_flat_row_feature(ia_flat_row_feature),
    .ia_flat_row_col    (ia_flat_row_col),
    .ia_flat_row_mask   (ia_flat_row_mask),
    .ia_flat_dense_valid(ia_flat_dense_valid),
    .ia_flat_dense_index(ia_flat_dense_index),
    .ia_flat_done_valid (ia_flat_done_valid)
);
