// Release window proof harness

module fml_win_top
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = 1,
    parameter int BAGS         = 4
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the index fetch
    input logic       any_bag,
    input logic [1:0] any_rows,
    input logic [2:0] any_fmt,
    input logic [1:0] any_mode,
    input logic       any_bag_poison,
    input logic       any_row,
    input logic [1:0] any_row_gran,
    input logic       any_row_poison,

    // Free choices of the row arrivals, the pooling unit and the scratchpad
    input logic                   any_arrive,
    input logic [ROB_ENTRY_W-1:0] any_arrive_entry,
    input logic                   any_arrive_err,
    input logic                   any_pipe_en,
    input logic                   any_grant,
    input logic                   any_write
);

  localparam int BAG_W = $clog2(BAGS + 1);
  localparam int ENTRY_COUNT_W = ROB_ENTRY_W + 1;

  logic idx_rob_bag_valid;
  logic rob_idx_bag_ready;
  bag_t idx_rob_bag;
  logic alloc_valid;
  rob_alloc_t alloc;
  logic [ROB_ENTRY_W-1:0] look_entry;
  logic look_done;
  logic look_err;
  logic [NUM_RD_PORTS-1:0] done_valid;
  logic [NUM_RD_PORTS-1:0][ROB_ENTRY_W-1:0] done_entry;
  logic [NUM_RD_PORTS-1:0] done_err;
  logic pool_pipe_en;
  logic [SERIAL_W-1:0] spad_rob_granted;
  logic [SERIAL_W-1:0] spad_rob_written;
  logic sel_valid;
  rob_piece_t sel_piece;
  rob_rd_t sel_rd;
  logic rel_valid;
  logic [ROB_ENTRY_W-1:0] rel_entry;
  rowreq_t row_seen;
  rel_t piece_seen;

  // Index fetch and issuer stand-in: samples of two features at D = 16, each
  // bag's token ahead of its zero to three rows, a row-table entry for every
  // row in request order, at most BAGS bags not yet released
  logic gen_rows_q;
  logic [1:0] gen_left_q;
  logic gen_feature_q;
  logic [31:0] gen_tag_q;
  logic [SAMPLE_W-1:0] gen_sample_q;
  logic [BAG_W-1:0] bags_out_q;
  logic [ROB_ENTRY_W-1:0] entry_next_q;
  logic [ENTRY_COUNT_W-1:0] entries_used_q;
  logic bag_fire;
  logic bag_done;
  logic entry_free;

  assign idx_rob_bag_valid = rst_n && !gen_rows_q && any_bag && bags_out_q != BAG_W'(BAGS);
  assign bag_fire = idx_rob_bag_valid && rob_idx_bag_ready;
  assign alloc_valid = rst_n && gen_rows_q && any_row &&
      entries_used_q != ENTRY_COUNT_W'(ROB_ENTRIES);
  assign bag_done = sel_valid && sel_piece.last_piece && (sel_piece.empty || sel_piece.last_row);

  always_comb begin
    idx_rob_bag = '0;
    idx_rob_bag.meta.sample = gen_sample_q;
    idx_rob_bag.meta.last_feature = FEAT_W'(1);
    idx_rob_bag.feature = FEAT_W'(gen_feature_q);
    idx_rob_bag.fmt = any_fmt > 3'd4 ? FMT_FP32 : fmt_e'(any_fmt);
    idx_rob_bag.mode = any_mode == 2'd3 ? MODE_SUM : mode_e'(any_mode);
    idx_rob_bag.recip = FP32_ONE;
    idx_rob_bag.poison = any_bag_poison && any_rows == '0;
    idx_rob_bag.err = idx_rob_bag.poison ? ERR_OFFSET : ERR_NONE;
    idx_rob_bag.rows = BAG_LEN_W'(any_rows);
  end

  always_comb begin
    alloc = '0;
    alloc.entry = entry_next_q;
    alloc.beats = any_row_poison ? '0 : ROW_BEATS_W'(1 + int'(any_row_gran != '0));
    alloc.gran = any_row_gran;
    alloc.bursts = any_row_poison ? '0 : ROB_BURSTS_W'(1);
    alloc.poison = any_row_poison;
    alloc.err = any_row_poison ? ERR_IDX_RANGE : ERR_NONE;
    alloc.weight = gen_tag_q;
    row_seen = '0;
    row_seen.weight = gen_tag_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_rows_q <= 1'b0;
      gen_left_q <= '0;
      gen_feature_q <= 1'b0;
      gen_tag_q <= '0;
      gen_sample_q <= '0;
      bags_out_q <= '0;
      entry_next_q <= '0;
      entries_used_q <= '0;
    end else begin
      bags_out_q <= bags_out_q + BAG_W'(bag_fire) - BAG_W'(bag_done);
      entries_used_q <= entries_used_q + ENTRY_COUNT_W'(alloc_valid) - ENTRY_COUNT_W'(entry_free);
      if (bag_fire) begin
        gen_rows_q <= any_rows != '0;
        gen_left_q <= any_rows;
        gen_feature_q <= !gen_feature_q;
        if (gen_feature_q) gen_sample_q <= gen_sample_q + SAMPLE_W'(1);
      end
      if (alloc_valid) begin
        gen_tag_q <= gen_tag_q + 32'd1;
        gen_left_q <= gen_left_q - 2'd1;
        entry_next_q <= entry_next_q + ROB_ENTRY_W'(1);
        if (gen_left_q == 2'd1) gen_rows_q <= 1'b0;
      end
    end
  end

  // Row arrivals in any order, one a cycle, each reported one cycle after
  // its entry counts as arrived, as the reorder buffer does
  logic [ROB_ENTRIES-1:0] pending_q;
  logic [ROB_ENTRIES-1:0] arrived_q;
  logic [ROB_ENTRIES-1:0] failed_q;
  logic [ROB_ENTRIES-1:0] released_q;
  logic [ROB_ENTRY_W-1:0] tail_q;
  logic arrive;
  logic done_valid_q;
  logic [ROB_ENTRY_W-1:0] done_entry_q;
  logic done_err_q;

  assign arrive = rst_n && any_arrive && pending_q[any_arrive_entry];
  assign look_done = arrived_q[look_entry];
  assign look_err = failed_q[look_entry];
  assign entry_free = released_q[tail_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      arrived_q <= '0;
      failed_q <= '0;
      released_q <= '0;
      tail_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= arrive;
      if (arrive) begin
        pending_q[any_arrive_entry] <= 1'b0;
        arrived_q[any_arrive_entry] <= 1'b1;
        failed_q[any_arrive_entry]  <= any_arrive_err;
      end
      if (alloc_valid) begin
        pending_q[alloc.entry] <= !alloc.poison;
        arrived_q[alloc.entry] <= alloc.poison;
        failed_q[alloc.entry]  <= 1'b0;
      end
      if (rel_valid) released_q[rel_entry] <= 1'b1;
      if (entry_free) begin
        released_q[tail_q] <= 1'b0;
        tail_q <= tail_q + ROB_ENTRY_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      done_entry_q <= any_arrive_entry;
      done_err_q   <= any_arrive_err;
    end
  end

  always_comb begin
    done_valid = '0;
    done_entry = '0;
    done_err = '0;
    done_valid[0] = done_valid_q;
    done_entry[0] = done_entry_q;
    done_err[0] = done_err_q;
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
      if (bag_done && sel_piece.feature == FEAT_W'(1)) samples_done_q <= samples_done_q + 1'b1;
      if (any_write && spad_rob_written != samples_done_q) begin
        spad_rob_written <= spad_rob_written + 1'b1;
      end
      if (any_grant && spad_rob_granted != spad_rob_written + SERIAL_W'(2)) begin
        spad_rob_granted <= spad_rob_granted + 1'b1;
      end
    end
  end

  assign pool_pipe_en = any_pipe_en;

  fsh_rob_win #(
      .NUM_RD_PORTS(NUM_RD_PORTS)
  ) u_win (
      .clk         (clk),
      .rst_n       (rst_n),
      .bag_valid   (idx_rob_bag_valid),
      .bag_ready   (rob_idx_bag_ready),
      .bag         (idx_rob_bag),
      .alloc_valid (alloc_valid),
      .alloc       (alloc),
      .look_entry  (look_entry),
      .look_done   (look_done),
      .look_err    (look_err),
      .done_valid  (done_valid),
      .done_entry  (done_entry),
      .done_err    (done_err),
      .pool_pipe_en(pool_pipe_en),
      .granted     (spad_rob_granted),
      .written     (spad_rob_written),
      .sel_valid   (sel_valid),
      .sel_piece   (sel_piece),
      .sel_rd      (sel_rd),
      .rel_valid   (rel_valid),
      .rel_entry   (rel_entry)
  );

  // The selected piece as the checker sees a released one
  always_comb begin
    piece_seen = '0;
    piece_seen.ctl.meta = sel_piece.meta;
    piece_seen.ctl.feature = sel_piece.feature;
    piece_seen.ctl.fmt = sel_piece.fmt;
    piece_seen.ctl.empty = sel_piece.empty;
    piece_seen.ctl.first_row = sel_piece.first_row;
    piece_seen.ctl.last_row = sel_piece.last_row;
    piece_seen.last_piece = sel_piece.last_piece;
    piece_seen.ctl.weight = sel_piece.weight;
  end

  fml_rob_chk #(
      .BAGS(BAGS)
  ) u_rob_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .idx_rob_bag_valid  (idx_rob_bag_valid),
      .rob_idx_bag_ready  (rob_idx_bag_ready),
      .idx_rob_bag        (idx_rob_bag),
      .idx_issue_row_valid(alloc_valid),
      .issue_idx_row_ready(1'b1),
      .idx_issue_row      (row_seen),
      .rob_deq_valid      (sel_valid),
      .rob_deq_piece      (piece_seen),
      .pool_pipe_en       (1'b1)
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
