// Row request stage

module fsh_idx_row
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] job_dense_addr[MAX_JOBS],
    input logic              job_hot_lookup[MAX_JOBS],

    // Table RAM write
    input logic                  table_we,
    input logic                  table_half,
    input logic    [TABLE_W-1:0] table_index,
    input rtable_t               table_fields,

    // Row records
    input  logic    rec_valid,
    output logic    rec_ready,
    input  rowrec_t rec,

    // Index and weight entries
    input  logic    ient_valid,
    output logic    ient_ready,
    input  lentry_t ient,
    input  logic    went_valid,
    output logic    went_ready,
    input  lentry_t went,

    // A token of a bag with rows has left
    input logic bag_rows_sent,

    // Row requests of gather jobs
    output logic    row_valid,
    input  logic    row_ready,
    output rowreq_t row,

    // Row requests of backward jobs
    output logic    grad_row_valid,
    input  logic    grad_row_ready,
    output rowreq_t grad_row,

    // Table RAM half released after the last row of a job
    output logic release_valid,
    output logic release_half
);

  localparam int TABLE_RAM_DEPTH = 2 * (2 ** TABLE_W);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int PIPE_W = 3;
  localparam int PRODUCT_W = ROWS_W + ROW_PITCH_W;
  localparam int SPAN_W = ROW_SIZE_W + 1;

  // Next record, with its table fields being read
  logic                         next_valid_q;
  rowrec_t                      next_rec_q;
  rtable_t                      next_table;

  // Current record
  logic                         cur_valid_q;
  rowrec_t                      cur_rec_q;
  rtable_t                      cur_table_q;
  logic    [     BAG_LEN_W-1:0] cur_left_q;
  logic    [        ADDR_W-1:0] dense_next_q;

  // Tokens of bags with rows sent ahead of their last row
  logic    [TOKEN_CREDIT_W-1:0] token_credit_q;

  // Stage 1, range check
  logic                         row_valid_q1;
  logic                         row_dense_q1;
  logic    [  LIST_ENTRY_W-1:0] row_index_q1;
  logic                         row_index_err_q1;
  logic    [              31:0] row_weight_q1;
  logic                         row_weight_err_q1;
  logic                         row_weighted_q1;
  rtable_t                      row_table_q1;
  logic    [         DIM_W-1:0] row_dim_q1;
  logic                         row_hot_q1;
  logic    [        ADDR_W-1:0] row_dense_addr_q1;
  logic                         row_backward_q1;

  // Stage 2, row offset
  logic                         row_valid_q2;
  logic    [        ROWS_W-1:0] row_index_q2;
  logic                         row_poison_q2;
  err_e                         row_err_q2;
  logic    [              31:0] row_weight_q2;
  logic    [        ADDR_W-1:0] row_base_q2;
  fmt_e                         row_fmt_q2;
  logic    [         DIM_W-1:0] row_dim_q2;
  logic                         row_hot_q2;
  logic                         row_backward_q2;

  // Stage 3, address
  logic                         row_valid_q3;
  logic    [     PRODUCT_W-1:0] row_product_q3;
  logic                         row_poison_q3;
  err_e                         row_err_q3;
  logic    [              31:0] row_weight_q3;
  logic    [        ADDR_W-1:0] row_base_q3;
  fmt_e                         row_fmt_q3;
  logic    [         DIM_W-1:0] row_dim_q3;
  logic                         row_hot_q3;
  logic                         row_backward_q3;

  // Stage 4, beats
  logic                         row_valid_q4;
  logic    [        ADDR_W-1:0] row_addr_q4;
  logic                         row_poison_q4;
  err_e                         row_err_q4;
  logic    [              31:0] row_weight_q4;
  fmt_e                         row_fmt_q4;
  logic    [         DIM_W-1:0] row_dim_q4;
  logic                         row_hot_q4;
  logic                         row_backward_q4;

  logic                         cur_table;
  logic                         cur_dense;
  logic                         cur_end;
  logic                         cur_last;
  logic                         entries_ready;
  logic                         credit_ok;
  logic                         token_ok;
  logic                         pipe_empty;
  logic                         row_fire;
  logic                         end_fire;
  logic                         cur_done;
  logic                         next_take;
  logic                         next_load;
  logic    [   OUT_LEVEL_W-1:0] out_level;
  logic    [        PIPE_W-1:0] in_flight;
  logic    [        ADDR_W-1:0] dense_addr;
  logic    [        ADDR_W-1:0] dense_bytes;
  logic                         index_out_of_range;
  logic                         row_poison;
  err_e                         row_err;
  logic    [   ROW_PITCH_W-1:0] pitch_units;
  logic    [    ROW_SIZE_W-1:0] row_size;
  logic    [    ROW_SIZE_W-1:0] payload_bytes;
  logic    [        SPAN_W-1:0] row_end;
  logic    [        SPAN_W-1:0] scale_offset;
  rowreq_t                      row_push;
  logic                         out_valid;
  logic                         out_ready;
  logic                         out_backward;
  rowreq_t                      out_row;

  // Current record
  assign cur_table = cur_valid_q & (cur_rec_q.kind == REC_TABLE);
  assign cur_dense = cur_valid_q & (cur_rec_q.kind == REC_DENSE);
  assign cur_end = cur_valid_q & (cur_rec_q.kind == REC_END);
  assign cur_last = cur_dense | (cur_left_q == BAG_LEN_W'(1));

  // Room in the output FIFO for this row and every row in flight
  assign in_flight = PIPE_W'(row_valid_q1) + PIPE_W'(row_valid_q2) + PIPE_W'(row_valid_q3) +
      PIPE_W'(row_valid_q4);
  assign credit_ok = (OUT_LEVEL_W'(out_level) + OUT_LEVEL_W'(in_flight)) < OUT_LEVEL_W'(OUT_DEPTH);
  assign pipe_empty = (in_flight == '0) & (out_level == '0);

  // The last row of a bag waits for the bag token
  assign token_ok = ~cur_last | (token_credit_q != '0);
  assign entries_ready = ient_valid & (~cur_rec_q.weighted | went_valid);

  assign row_fire = credit_ok & token_ok & (cur_dense | (cur_table & entries_ready));
  assign end_fire = cur_end & pipe_empty;
  assign cur_done = (row_fire & cur_last) | end_fire;

  assign ient_ready = row_fire & cur_table;
  assign went_ready = row_fire & cur_table & cur_rec_q.weighted;

  // Move the next record in when the current one ends
  assign next_take = next_valid_q & (~cur_valid_q | cur_done);
  assign next_load = rec_valid & (~next_valid_q | next_take);
  assign rec_ready = next_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q   <= 1'b0;
      cur_valid_q    <= 1'b0;
      token_credit_q <= '0;
      release_valid  <= 1'b0;
    end else begin
      if (next_load) begin
        next_valid_q <= 1'b1;
      end else if (next_take) begin
        next_valid_q <= 1'b0;
      end
      if (next_take) begin
        cur_valid_q <= 1'b1;
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end
      token_credit_q <= token_credit_q + TOKEN_CREDIT_W'(bag_rows_sent) -
          TOKEN_CREDIT_W'(row_fire & cur_last);
      release_valid <= end_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      next_rec_q <= rec;
    end
    if (next_take) begin
      cur_rec_q   <= next_rec_q;
      cur_table_q <= next_table;
      cur_left_q  <= next_rec_q.rows;
    end else if (row_fire) begin
      cur_left_q <= cur_left_q - BAG_LEN_W'(1);
    end
    if (end_fire) begin
      release_half <= cur_rec_q.half;
    end
  end

  fsh_ram_1r1w #(
      .WIDTH($bits(rtable_t)),
      .DEPTH(TABLE_RAM_DEPTH)
  ) u_table_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (table_we),
      .wr_addr({table_half, table_index}),
      .wr_data(table_fields),
      .rd_en  (next_load),
      .rd_addr({rec.half, rec.table_index}),
      .rd_data(next_table)
  );

  // Dense rows follow each other at D elements of 4 or 2 bytes
  assign dense_addr = cur_rec_q.first ? job_dense_addr[cur_rec_q.job] : dense_next_q;
  assign dense_bytes = cur_rec_q.dense_bf16 ? ADDR_W'({cur_rec_q.dim, 5'b00000}) + ADDR_W'(32) :
      ADDR_W'({cur_rec_q.dim, 6'b000000}) + ADDR_W'(64);

  always_ff @(posedge clk) begin
    if (row_fire && cur_dense) begin
      dense_next_q <= dense_addr + dense_bytes;
    end
  end

  // Stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q1 <= 1'b0;
      row_valid_q2 <= 1'b0;
      row_valid_q3 <= 1'b0;
      row_valid_q4 <= 1'b0;
    end else begin
      row_valid_q1 <= row_fire;
      row_valid_q2 <= row_valid_q1;
      row_valid_q3 <= row_valid_q2;
      row_valid_q4 <= row_valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (row_fire) begin
      row_dense_q1      <= cur_dense;
      row_index_q1      <= ient.data;
      row_index_err_q1  <= ient.err;
      row_weight_q1     <= went.data[31:0];
      row_weight_err_q1 <= went.err;
      row_weighted_q1   <= cur_rec_q.weighted;
      row_table_q1      <= cur_table_q;
      row_dim_q1        <= cur_rec_q.dim;
      row_hot_q1        <= cur_table && job_hot_lookup[cur_rec_q.job];
      row_dense_addr_q1 <= dense_addr;
      row_backward_q1   <= cur_rec_q.backward;
      if (cur_dense) begin
        row_table_q1.fmt <= cur_rec_q.dense_bf16 ? FMT_BF16 : FMT_FP32;
      end
    end
  end

  // Check the index. A failed index read is not range-checked, and the lower code wins
  assign index_out_of_range = (row_index_q1[LIST_ENTRY_W-1:ROWS_W] != '0) |
      (row_index_q1[ROWS_W-1:0] >= row_table_q1.rows);

  always_comb begin
    row_poison = 1'b0;
    row_err = ERR_NONE;
    if (!row_dense_q1) begin
      if (row_index_err_q1) begin
        row_poison = 1'b1;
        row_err = ERR_RD;
      end else if (index_out_of_range) begin
        row_poison = 1'b1;
        row_err = ERR_IDX_RANGE;
      end else if (row_weighted_q1 && row_weight_err_q1) begin
        row_poison = 1'b1;
        row_err = ERR_RD;
      end
    end
  end

  // Stage 2, a poisoned row carries the address of row 0 and weight 1.0
  always_ff @(posedge clk) begin
    if (row_valid_q1) begin
      row_index_q2  <= (row_dense_q1 || row_poison) ? '0 : row_index_q1[ROWS_W-1:0];
      row_poison_q2 <= row_poison;
      row_err_q2    <= row_err;
      row_weight_q2 <= (row_weighted_q1 && !row_poison) ? row_weight_q1 : FP32_ONE;
      row_base_q2   <= row_dense_q1 ? row_dense_addr_q1 : row_table_q1.base;
      row_fmt_q2    <= row_table_q1.fmt;
      row_dim_q2    <= row_dim_q1;
      row_hot_q2    <= row_hot_q1;
      row_backward_q2 <= row_backward_q1;
    end
  end

  // Pitch in 16-byte units
  assign pitch_units = row_pitch_units(row_fmt_q2, row_dim_q2);

  // Stage 3
  always_ff @(posedge clk) begin
    if (row_valid_q2) begin
      row_product_q3  <= PRODUCT_W'(row_index_q2) * PRODUCT_W'(pitch_units);
      row_poison_q3   <= row_poison_q2;
      row_err_q3      <= row_err_q2;
      row_weight_q3   <= row_weight_q2;
      row_base_q3     <= row_base_q2;
      row_fmt_q3      <= row_fmt_q2;
      row_dim_q3      <= row_dim_q2;
      row_hot_q3      <= row_hot_q2;
      row_backward_q3 <= row_backward_q2;
    end
  end

  // Stage 4
  always_ff @(posedge clk) begin
    if (row_valid_q3) begin
      row_addr_q4   <= row_base_q3 + ADDR_W'({row_product_q3, 4'b0000});
      row_poison_q4 <= row_poison_q3;
      row_err_q4    <= row_err_q3;
      row_weight_q4 <= row_weight_q3;
      row_fmt_q4    <= row_fmt_q3;
      row_dim_q4    <= row_dim_q3;
      row_hot_q4    <= row_hot_q3;
      row_backward_q4 <= row_backward_q3;
    end
  end

  // Row size and scale position
  assign payload_bytes = row_payload_bytes(row_fmt_q4, row_dim_q4);
  assign row_size = row_bytes(row_fmt_q4, row_dim_q4);

  assign row_end = SPAN_W'(row_addr_q4[BEAT_OFFSET_W-1:0]) + SPAN_W'(row_size) - SPAN_W'(1);
  assign scale_offset = SPAN_W'(row_addr_q4[BEAT_OFFSET_W-1:0]) + SPAN_W'(payload_bytes);

  always_comb begin
    row_push.addr       = row_addr_q4;
    row_push.fmt        = row_fmt_q4;
    row_push.dim        = row_dim_q4;
    row_push.hot_lookup = row_hot_q4;
    row_push.beats      = ROW_BEATS_W'(row_end >> BEAT_OFFSET_W) + ROW_BEATS_W'(1);
    row_push.poison     = row_poison_q4;
    row_push.err        = row_err_q4;
    row_push.weight     = row_weight_q4;
    row_push.sb_en      = fmt_quantized(row_fmt_q4);
    row_push.sb_beat    = '0;
    row_push.sb_word    = '0;
    if (row_push.sb_en) begin
      row_push.sb_beat = ROW_BEATS_W'(scale_offset >> BEAT_OFFSET_W);
      row_push.sb_word = scale_offset[BEAT_OFFSET_W-1:3];
    end
  end

  fsh_fifo #(
      .WIDTH($bits(rowreq_t) + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_valid_q4),
      .push_ready(),
      .push_data ({row_backward_q4, row_push}),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  ({out_backward, out_row}),
      .level     (out_level)
  );

  // Send backward rows to the gradient unit
  assign row_valid = out_valid & ~out_backward;
  assign grad_row_valid = out_valid & out_backward;
  assign row = out_row;
  assign grad_row = out_row;
  assign out_ready = out_backward ? grad_row_ready : row_ready;

endmodule
