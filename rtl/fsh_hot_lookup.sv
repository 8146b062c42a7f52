// Hot-row cache lookup

module fsh_hot_lookup
  import fsh_pkg::*;
  import fsh_secded_pkg::*;
#(
    parameter int HOT_SETS = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS = DEFAULT_HOT_WAYS,
    localparam int SET_W = $clog2(HOT_SETS),
    localparam int SIDE_W = SECDED_DATA_W + SECDED_CHECK_W
) (
    input logic clk,
    input logic rst_n,

    // Row requests in
    input  logic    idx_hot_row_valid,
    output logic    hot_idx_row_ready,
    input  rowreq_t idx_hot_row,

    // Row requests out
    output logic    hot_issue_row_valid,
    input  logic    issue_hot_row_ready,
    output hotreq_t hot_issue_row,

    // Tag store read
    output logic                                tag_rd_en,
    output logic                                tag_rd_side_en,
    output logic     [   SET_W-1:0]             tag_rd_set,
    input  hot_tag_t [HOT_WAYS-1:0]             tag_rd_tag,
    input  logic     [HOT_WAYS-1:0]             tag_rd_parity_ok,
    input  logic     [HOT_WAYS-1:0]             tag_rd_valid,
    input  logic     [HOT_WAYS-1:0][SIDE_W-1:0] tag_rd_side,

    // Counter pulses
    output logic count_lookup,
    output logic count_hit,
    output logic count_parity,
    output logic count_side_corrected,
    output logic count_side_ue
);

  // A request holds its credit for four cycles when the issuer takes it at
  // once, so five credits keep one request a cycle flowing. The sixth
  // absorbs a one-cycle gap in the issuer's ready without a bubble.
  localparam int FIFO_DEPTH = 6;
  localparam int CREDIT_W = $clog2(FIFO_DEPTH + 1);

  // Stage 1: accept, fold the set

  logic in_accept;
  logic s1_valid_q;
  logic s1_look_q;
  rowreq_t s1_req_q;
  logic [SET_W-1:0] s1_set_q;
  logic [SET_W-1:0] in_set;

  assign in_accept = idx_hot_row_valid && hot_idx_row_ready;
  assign in_set    = SET_W'(hot_set_fold(idx_hot_row.addr[ADDR_W-1:4], SET_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_look_q  <= 1'b0;
    end else begin
      s1_valid_q <= in_accept;
      s1_look_q  <= in_accept && idx_hot_row.hot_lookup && !idx_hot_row.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      s1_req_q <= idx_hot_row;
      s1_set_q <= in_set;
    end
  end

  // Stage 2: read every way of the set

  logic s2_valid_q;
  logic s2_look_q;
  rowreq_t s2_req_q;

  // Only quantized rows use the side codeword
  assign tag_rd_en      = s1_look_q;
  assign tag_rd_side_en = s1_look_q && fmt_quantized(s1_req_q.fmt);
  assign tag_rd_set     = s1_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_look_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_look_q  <= s1_look_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_req_q <= s1_req_q;
    end
  end

  // Stage 3: compare the ways and select the hit

  logic [HOT_WAYS-1:0] way_match;
  logic [HOT_WAYS-1:0] way_select;
  logic way_parity_bad;
  logic [HOT_BEAT_W-1:0] hit_beat;
  logic [SIDE_W-1:0] hit_side;
  logic s3_valid_q;
  logic s3_look_q;
  logic s3_hit_q;
  logic s3_parity_q;
  rowreq_t s3_req_q;
  logic [HOT_BEAT_W-1:0] s3_beat_q;
  logic [SIDE_W-1:0] s3_side_q;

  always_comb begin
    for (int way = 0; way < HOT_WAYS; way++) begin
      way_match[way] = tag_rd_valid[way] && tag_rd_parity_ok[way] &&
          tag_rd_tag[way].addr == s2_req_q.addr[ADDR_W-1:4] &&
          tag_rd_tag[way].fmt == s2_req_q.fmt && tag_rd_tag[way].dim == s2_req_q.dim;
    end
  end

  // Take the lowest matching way. Pin jobs keep entries unique, so at most
  // one matches and the checker asserts it.
  always_comb begin
    way_select = '0;
    for (int way = HOT_WAYS - 1; way >= 0; way--) begin
      if (way_match[way]) begin
        way_select = HOT_WAYS'(1) << way;
      end
    end
  end

  always_comb begin
    hit_beat = '0;
    hit_side = '0;
    for (int way = 0; way < HOT_WAYS; way++) begin
      hit_beat |= tag_rd_tag[way].beat & {HOT_BEAT_W{way_select[way]}};
      hit_side |= tag_rd_side[way] & {SIDE_W{way_select[way]}};
    end
  end

  assign way_parity_bad = |(tag_rd_valid & ~tag_rd_parity_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q  <= 1'b0;
      s3_look_q   <= 1'b0;
      s3_hit_q    <= 1'b0;
      s3_parity_q <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_look_q   <= s2_look_q;
      s3_hit_q    <= s2_look_q && (|way_match);
      s3_parity_q <= s2_look_q && way_parity_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_req_q  <= s2_req_q;
      s3_beat_q <= hit_beat;
      s3_side_q <= hit_side;
    end
  end

  // Stage 4: correct the scale and bias, write the FIFO

  logic [SECDED_DATA_W-1:0] side_data;
  logic side_single;
  logic side_double;
  logic s3_quant;
  logic out_ue;
  hotreq_t out_row;

  fsh_secded_dec u_side_dec (
      .data_in   (s3_side_q[SECDED_DATA_W-1:0]),
      .check_in  (s3_side_q[SIDE_W-1:SECDED_DATA_W]),
      .data_out  (side_data),
      .err_single(side_single),
      .err_double(side_double)
  );

  assign s3_quant = s3_hit_q && fmt_quantized(s3_req_q.fmt);
  assign out_ue   = s3_quant && side_double;

  always_comb begin
    out_row     = '0;
    out_row.req = s3_req_q;
    if (out_ue) begin
      out_row.req.poison = 1'b1;
      out_row.req.err    = ERR_ECC_UE;
    end else if (s3_hit_q) begin
      out_row.hit  = 1'b1;
      out_row.beat = s3_beat_q;
      if (s3_quant) begin
        out_row.sb = side_data;
      end
    end
  end

  // Count from a register, so the counter adders see no decode
  logic count_lookup_q;
  logic count_hit_q;
  logic count_parity_q;
  logic count_side_corrected_q;
  logic count_side_ue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_lookup_q         <= 1'b0;
      count_hit_q            <= 1'b0;
      count_parity_q         <= 1'b0;
      count_side_corrected_q <= 1'b0;
      count_side_ue_q        <= 1'b0;
    end else begin
      count_lookup_q         <= s3_look_q;
      count_hit_q            <= s3_hit_q;
      count_parity_q         <= s3_parity_q;
      count_side_corrected_q <= s3_quant && side_single;
      count_side_ue_q        <= out_ue;
    end
  end

  assign count_lookup         = count_lookup_q;
  assign count_hit            = count_hit_q;
  assign count_parity         = count_parity_q;
  assign count_side_corrected = count_side_corrected_q;
  assign count_side_ue        = count_side_ue_q;

  // Output FIFO and credits

  // The credits keep the FIFO from filling. Its push ready is kept for the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_pop;
  logic [CREDIT_W-1:0] credits_used_d;
  logic [CREDIT_W-1:0] credits_used_q;
  logic in_ready_q;

  /* verilator lint_off PINCONNECTEMPTY */
  fsh_fifo #(
      .WIDTH($bits(hotreq_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s3_valid_q),
      .push_ready(fifo_push_ready),
      .push_data (out_row),
      .pop_valid (hot_issue_row_valid),
      .pop_ready (issue_hot_row_ready),
      .pop_data  (hot_issue_row),
      .level     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_pop = hot_issue_row_valid && issue_hot_row_ready;

  always_comb begin
    credits_used_d = credits_used_q;
    if (in_accept && !out_pop) begin
      credits_used_d = credits_used_q + CREDIT_W'(1);
    end else if (!in_accept && out_pop) begin
      credits_used_d = credits_used_q - CREDIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used_q <= '0;
      in_ready_q     <= 1'b0;
    end else begin
      credits_used_q <= credits_used_d;
      in_ready_q     <= credits_used_d != CREDIT_W'(FIFO_DEPTH);
    end
  end

  assign hot_idx_row_ready = in_ready_q;

endmodule
