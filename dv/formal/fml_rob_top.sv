// Reorder buffer proof harness

module fml_rob_top
  import fsh_pkg::*;
#(
    parameter  int NUM_RD_PORTS = 2,
    parameter  int IDS_PER_PORT = 4,
    parameter  int BAGS         = 4,
    localparam int P            = NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the index fetch
    input logic        any_bag,
    input logic [ 1:0] any_rows,
    input logic [ 2:0] any_fmt,
    input logic [ 1:0] any_mode,
    input logic        any_bag_poison,
    input logic        any_row,
    input logic [11:4] any_row_addr,
    input logic        any_row_poison,

    // Free choices of the pooling unit, the scratchpad and the memory
    input logic                                   any_pipe_en,
    input logic                                   any_grant,
    input logic                                   any_write,
    input logic [P-1:0]                           any_arready,
    input logic [P-1:0]                           any_beat,
    input logic [P-1:0][$clog2(IDS_PER_PORT)-1:0] any_beat_id,
    input logic [P-1:0][                     1:0] any_rresp
);

  localparam int BAG_W = $clog2(BAGS + 1);

  logic idx_issue_row_valid;
  logic issue_idx_row_ready;
  rowreq_t idx_issue_row;
  logic idx_rob_bag_valid;
  logic rob_idx_bag_ready;
  bag_t idx_rob_bag;
  logic [P-1:0] m_axi_rd_arvalid;
  logic [P-1:0][ADDR_W-1:0] m_axi_rd_araddr;
  logic [P-1:0][AXI_ID_W-1:0] m_axi_rd_arid;
  logic [P-1:0][AXI_LEN_W-1:0] m_axi_rd_arlen;
  logic [P-1:0] m_axi_rd_rvalid;
  logic [P-1:0][AXI_ID_W-1:0] m_axi_rd_rid;
  logic [P-1:0][1:0] m_axi_rd_rresp;
  logic [P-1:0] m_axi_rd_rlast;
  logic issue_rob_alloc_valid;
  rob_alloc_t issue_rob_alloc;
  logic [P-1:0] issue_rob_burst_valid;
  rob_burst_t [P-1:0] issue_rob_burst;
  logic rob_issue_free_valid;
  rob_free_t rob_issue_free;
  logic [P-1:0] rob_issue_id_free_valid;
  logic [P-1:0][RD_ID_W-1:0] rob_issue_id_free_id;
  logic rob_deq_valid;
  rel_t rob_deq_piece;
  logic pool_pipe_en;
  logic [SERIAL_W-1:0] spad_rob_granted;
  logic [SERIAL_W-1:0] spad_rob_written;

  // Index fetch stand-in: samples of two features at D = 16, each bag's
  // token ahead of its zero to three rows, at most BAGS bags not yet released
  logic gen_rows_q;
  logic [1:0] gen_left_q;
  logic gen_feature_q;
  fmt_e gen_fmt_q;
  logic [31:0] gen_tag_q;
  logic [SAMPLE_W-1:0] gen_sample_q;
  logic [BAG_W-1:0] bags_out_q;
  logic bag_fire;
  logic row_fire;
  logic bag_done;
  fmt_e bag_fmt;
  logic [7:0] row_bytes;
  logic [7:0] row_end;
  logic [7:0] sb_offset;

  assign bag_fmt = any_fmt > 3'd4 ? FMT_FP32 : fmt_e'(any_fmt);
  assign idx_rob_bag_valid = rst_n && !gen_rows_q && any_bag && bags_out_q != BAG_W'(BAGS);
  assign bag_fire = idx_rob_bag_valid && rob_idx_bag_ready;
  assign idx_issue_row_valid = rst_n && gen_rows_q && any_row;
  assign row_fire = idx_issue_row_valid && issue_idx_row_ready;
  assign bag_done = rob_deq_valid && pool_pipe_en && rob_deq_piece.last_piece &&
      (rob_deq_piece.empty || rob_deq_piece.last_row);

  always_comb begin
    idx_rob_bag = '0;
    idx_rob_bag.meta.sample = gen_sample_q;
    idx_rob_bag.meta.last_feature = FEAT_W'(1);
    idx_rob_bag.feature = FEAT_W'(gen_feature_q);
    idx_rob_bag.fmt = bag_fmt;
    idx_rob_bag.mode = any_mode == 2'd3 ? MODE_SUM : mode_e'(any_mode);
    idx_rob_bag.recip = FP32_ONE;
    idx_rob_bag.poison = any_bag_poison && any_rows == '0;
    idx_rob_bag.err = idx_rob_bag.poison ? ERR_OFFSET : ERR_NONE;
    idx_rob_bag.rows = BAG_LEN_W'(any_rows);
  end

  // Rows of 16 elements, with scale and bias after the elements when quantized
  always_comb begin
    case (gen_fmt_q)
      FMT_FP32: row_bytes = 8'd64;
      FMT_FP16, FMT_BF16: row_bytes = 8'd32;
      FMT_INT8: row_bytes = 8'd24;
      default: row_bytes = 8'd16;
    endcase
    row_end = {any_row_addr[5:4], 4'h0} + row_bytes;
    sb_offset = {any_row_addr[5:4], 4'h0} + (gen_fmt_q == FMT_INT8 ? 8'd16 : 8'd8);
    idx_issue_row = '0;
    idx_issue_row.addr[11:4] = any_row_addr;
    idx_issue_row.beats = ROW_BEATS_W'((int'(row_end) + 63) / 64);
    idx_issue_row.poison = any_row_poison;
    idx_issue_row.err = any_row_poison ? ERR_IDX_RANGE : ERR_NONE;
    idx_issue_row.weight = gen_tag_q;
    idx_issue_row.sb_en = gen_fmt_q inside {FMT_INT8, FMT_INT4};
    idx_issue_row.sb_beat = ROW_BEATS_W'(sb_offset[7:6]);
    idx_issue_row.sb_word = sb_offset[5:3];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_rows_q <= 1'b0;
      gen_left_q <= '0;
      gen_feature_q <= 1'b0;
      gen_fmt_q <= FMT_FP32;
      gen_tag_q <= '0;
      gen_sample_q <= '0;
      bags_out_q <= '0;
    end else begin
      bags_out_q <= bags_out_q + BAG_W'(bag_fire) - BAG_W'(bag_done);
      if (bag_fire) begin
        gen_rows_q <= any_rows != '0;
        gen_left_q <= any_rows;
        gen_fmt_q <= bag_fmt;
        gen_feature_q <= !gen_feature_q;
        if (gen_feature_q) gen_sample_q <= gen_sample_q + SAMPLE_W'(1);
      end
      if (row_fire) begin
        gen_tag_q  <= gen_tag_q + 32'd1;
        gen_left_q <= gen_left_q - 2'd1;
        if (gen_left_q == 2'd1) gen_rows_q <= 1'b0;
      end
    end
  end

  // Scratchpad stand-in: a sample is written once its bags have left, and a
  // slot is granted once the sample two before is written
  logic [SERIAL_W-1:0] samples_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_done_q   <= '0;
      spad_rob_written <= '0;
      spad_rob_granted <= SERIAL_W'(2);
    end else begin
      if (bag_done && rob_deq_piece.feature == FEAT_W'(1)) samples_done_q <= samples_done_q + 1'b1;
      if (any_write && spad_rob_written != samples_done_q) begin
        spad_rob_written <= spad_rob_written + 1'b1;
      end
      if (any_grant && spad_rob_granted != spad_rob_written + SERIAL_W'(2)) begin
        spad_rob_granted <= spad_rob_granted + 1'b1;
      end
    end
  end

  assign pool_pipe_en = any_pipe_en;

  /* verilator lint_off PINCONNECTEMPTY */
  fsh_issue #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .idx_issue_row_valid    (idx_issue_row_valid),
      .issue_idx_row_ready    (issue_idx_row_ready),
      .idx_issue_row          (idx_issue_row),
      .cmd_issue_creq_valid   (1'b0),
      .issue_cmd_creq_ready   (),
      .cmd_issue_creq         ('0),
      .idx_issue_creq_valid   ('0),
      .issue_idx_creq_ready   (),
      .idx_issue_creq         ('{default: '0}),
      .m_axi_rd_arvalid       (m_axi_rd_arvalid),
      .m_axi_rd_arready       (any_arready),
      .m_axi_rd_araddr        (m_axi_rd_araddr),
      .m_axi_rd_arid          (m_axi_rd_arid),
      .m_axi_rd_arlen         (m_axi_rd_arlen),
      .m_axi_rd_arsize        (),
      .m_axi_rd_arburst       (),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc        (issue_rob_alloc),
      .issue_rob_burst_valid  (issue_rob_burst_valid),
      .issue_rob_burst        (issue_rob_burst),
      .rob_issue_free_valid   (rob_issue_free_valid),
      .rob_issue_free         (rob_issue_free),
      .rob_issue_id_free_valid(rob_issue_id_free_valid),
      .rob_issue_id_free_id   (rob_issue_id_free_id)
  );

  fsh_rob #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_rd_rvalid        (m_axi_rd_rvalid),
      .m_axi_rd_rready        (),
      .m_axi_rd_rid           (m_axi_rd_rid),
      .m_axi_rd_rdata         ('0),
      .m_axi_rd_rresp         (m_axi_rd_rresp),
      .m_axi_rd_rlast         (m_axi_rd_rlast),
      .rob_ctl_resp_valid     (),
      .rob_ctl_resp           (),
      .idx_rob_bag_valid      (idx_rob_bag_valid),
      .rob_idx_bag_ready      (rob_idx_bag_ready),
      .idx_rob_bag            (idx_rob_bag),
      .rob_deq_valid          (rob_deq_valid),
      .rob_deq_piece          (rob_deq_piece),
      .pool_pipe_en           (pool_pipe_en),
      .spad_rob_granted       (spad_rob_granted),
      .spad_rob_written       (spad_rob_written),
      .rob_cmd_stray          (),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc        (issue_rob_alloc),
      .issue_rob_burst_valid  (issue_rob_burst_valid),
      .issue_rob_burst        (issue_rob_burst),
      .rob_issue_free_valid   (rob_issue_free_valid),
      .rob_issue_free         (rob_issue_free),
      .rob_issue_id_free_valid(rob_issue_id_free_valid),
      .rob_issue_id_free_id   (rob_issue_id_free_id)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fml_rd_mem #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .any_beat        (any_beat),
      .any_beat_id     (any_beat_id),
      .any_rresp       (any_rresp),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(any_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast)
  );

  fml_id_chk #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_id_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(any_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rlast  (m_axi_rd_rlast)
  );

  fml_rob_chk #(
      .BAGS(BAGS)
  ) u_rob_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .idx_rob_bag_valid  (idx_rob_bag_valid),
      .rob_idx_bag_ready  (rob_idx_bag_ready),
      .idx_rob_bag        (idx_rob_bag),
      .idx_issue_row_valid(idx_issue_row_valid),
      .issue_idx_row_ready(issue_idx_row_ready),
      .idx_issue_row      (idx_issue_row),
      .rob_deq_valid      (rob_deq_valid),
      .rob_deq_piece      (rob_deq_piece),
      .pool_pipe_en       (pool_pipe_en)
  );

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic fml_first_q = 1'b1;

  always_ff @(posedge clk) fml_first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !fml_first_q);
  end
`endif

endmodule
