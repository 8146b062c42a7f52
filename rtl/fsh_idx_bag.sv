// Bag token stage

module fsh_idx_bag
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
  import fsh_idx_recip_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input jinfo_t job_info[MAX_JOBS],

    // Bag records
    input  logic    tok_valid,
    output logic    tok_ready,
    input  tokrec_t tok,

    // Bag tokens of gather jobs
    output logic bag_valid,
    input  logic bag_ready,
    output bag_t bag,

    // Bag tokens of backward jobs
    output logic grad_bag_valid,
    input  logic grad_bag_ready,
    output bag_t grad_bag,

    // A token of a bag with rows has left
    output logic bag_rows_sent
);

  jinfo_t        info;
  logic          mean_bag;
  logic          long_bag;
  logic          div_started_q;
  logic          div_start;
  logic          div_start_ready;
  logic          div_done_valid;
  logic   [31:0] div_recip;
  logic   [31:0] table_recip;
  logic          push_valid;
  logic          push_ready;
  bag_t          push_bag;
  logic          out_valid;
  logic          out_ready;
  logic          out_backward;
  bag_t          out_bag;

  assign info = job_info[tok.job];

  // Mean bags above the table length take the iterative unit
  assign mean_bag = (tok.mode == MODE_MEAN) & (tok.feature != '0) & ~tok.poison & (tok.rows != '0);
  assign long_bag = mean_bag & (tok.rows > BAG_LEN_W'(RECIP_TABLE_LEN));
  assign table_recip = RECIP_TABLE[5'(tok.rows-BAG_LEN_W'(1))];

  assign div_start = tok_valid & long_bag & ~div_started_q;

  fsh_idx_recip u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(div_start),
      .start_ready(div_start_ready),
      .start_len  (tok.rows),
      .done_valid (div_done_valid),
      .done_ready (push_valid & push_ready & long_bag),
      .done_recip (div_recip)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_started_q <= 1'b0;
    end else if (push_valid && push_ready) begin
      div_started_q <= 1'b0;
    end else if (div_start && div_start_ready) begin
      div_started_q <= 1'b1;
    end
  end

  // Form the token
  assign push_valid = tok_valid & (~long_bag | div_done_valid);
  assign tok_ready  = push_valid & push_ready;

  always_comb begin
    push_bag.meta.job = tok.job;
    push_bag.meta.serial = '0;
    push_bag.meta.sample = tok.sample;
    push_bag.meta.last_sample = tok.last_sample;
    push_bag.meta.last_feature = info.last_feature;
    push_bag.meta.dim = info.dim;
    push_bag.meta.out_bf16 = info.out_bf16;
    push_bag.meta.dense_first = info.dense_first;
    push_bag.feature = tok.feature;
    push_bag.fmt = tok.fmt;
    push_bag.mode = tok.mode;
    push_bag.rows = tok.rows;
    push_bag.poison = tok.poison;
    push_bag.err = tok.err;
    if (long_bag) begin
      push_bag.recip = div_recip;
    end else if (mean_bag) begin
      push_bag.recip = table_recip;
    end else begin
      push_bag.recip = FP32_ONE;
    end
  end

  fsh_skid #(
      .WIDTH($bits(bag_t) + 1)
  ) u_bag_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  ({info.backward, push_bag}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data ({out_backward, out_bag})
  );

  // Send backward bags to the gradient unit
  assign bag_valid = out_valid & ~out_backward;
  assign grad_bag_valid = out_valid & out_backward;
  assign bag = out_bag;
  assign grad_bag = out_bag;
  assign out_ready = out_backward ? grad_bag_ready : bag_ready;

  // Count tokens of bags with rows for the row stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_rows_sent <= 1'b0;
    end else begin
      bag_rows_sent <= out_valid & out_ready & (out_bag.rows != '0);
    end
  end

endmodule
