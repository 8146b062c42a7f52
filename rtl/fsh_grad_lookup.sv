// Gradient group lookup

module fsh_grad_lookup
  import fsh_pkg::*;
  import fsh_grad_pkg::*;
#(
    parameter int GRAD_WORDS = DEFAULT_GRAD_WORDS,
    parameter int GRAD_SETS = DEFAULT_GRAD_SETS,
    parameter int GRAD_WAYS = DEFAULT_GRAD_WAYS,
    localparam int SET_W = $clog2(GRAD_SETS),
    localparam int WAY_W = (GRAD_WAYS > 1) ? $clog2(GRAD_WAYS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic job_start,
    input job_t job_q,

    // Row requests
    input  logic    idx_grad_row_valid,
    output logic    grad_idx_row_ready,
    input  rowreq_t idx_grad_row,

    // Head bag
    input  logic      head_valid,
    input  grad_bag_t head,
    output logic      head_done,
    output err_e      head_done_err,
    input  logic      bags_done,

    // Looked-up rows, to the word issue
    output logic         row_op_valid,
    input  logic         row_op_ready,
    output grad_row_op_t row_op,

    // Accumulator
    input  logic       wr_done,
    input  logic       wr_done_half,
    output logic [1:0] poison_clear,

    // Groups
    output logic                 close_valid,
    output logic                 close_half,
    output logic [GRAD_WORD_W:0] close_entries,
    output logic                 close_last,
    input  logic [          1:0] half_free,

    // Entry list
    input  logic                          list_rd_en,
    input  logic                          list_rd_half,
    input  logic        [GRAD_WORD_W-1:0] list_rd_index,
    output grad_entry_t                   list_rd_entry,

    // Counter pulses
    output logic cnt_contrib,
    output logic cnt_merged
);

  localparam int HALVES = 2;
  localparam int WORD_ADDR_W = $clog2(GRAD_WORDS);
  localparam int FILL_W = GRAD_WORD_W + 2;
  localparam int ROW_FIFO_DEPTH = 4;
  localparam int INFLIGHT_W = 6;

  if (GRAD_SETS < 4 || GRAD_SETS > 64 || (GRAD_SETS & (GRAD_SETS - 1)) != 0) begin : g_sets_check
    $error("fsh_grad_lookup: GRAD_SETS %0d is not a power of 2 from 4 to 64", GRAD_SETS);
  end

  if (GRAD_WAYS < 1 || GRAD_WAYS > 4) begin : g_ways_check
    $error("fsh_grad_lookup: GRAD_WAYS %0d is not 1 to 4", GRAD_WAYS);
  end

  // Row in the tag pipeline
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0]  addr;
    logic [SET_W-1:0]            set;
    logic                        contrib;
    logic                        release_slot;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]           feature;
    logic [GRAD_SLOT_W-1:0]      slot;
    logic [31:0]                 scalar;
  } lrow_t;

  logic [GRAD_ROW_WORDS_W-1:0] row_words;

  assign row_words = grad_row_words(job_q.dim);

  // Stage 0: pair the row with its bag

  logic row_in_valid;
  logic row_in_ready;
  rowreq_t row_in;
  logic t_advance;
  logic t0_fire;
  logic t0_last;
  logic [BAG_LEN_W-1:0] bag_rows_q;
  err_e bag_err_q;
  err_e row_err;
  lrow_t t0_row;

  fsh_skid #(
      .WIDTH($bits(rowreq_t))
  ) u_row_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (idx_grad_row_valid),
      .in_ready (grad_idx_row_ready),
      .in_data  (idx_grad_row),
      .out_valid(row_in_valid),
      .out_ready(row_in_ready),
      .out_data (row_in)
  );

  // A row waits until its bag's dY vector has landed
  assign row_in_ready = head_valid && t_advance;
  assign t0_fire = row_in_valid && row_in_ready;
  assign t0_last = bag_rows_q + BAG_LEN_W'(1) == head.rows;
  assign row_err = row_in.poison ? row_in.err : ERR_NONE;

  assign head_done = t0_fire && t0_last;
  assign head_done_err = err_first(bag_err_q, row_err);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_rows_q <= '0;
      bag_err_q  <= ERR_NONE;
    end else if (job_start) begin
      bag_rows_q <= '0;
      bag_err_q  <= ERR_NONE;
    end else if (t0_fire) begin
      bag_rows_q <= t0_last ? '0 : bag_rows_q + BAG_LEN_W'(1);
      bag_err_q  <= t0_last ? ERR_NONE : head_done_err;
    end
  end

  always_comb begin
    t0_row.addr = row_in.addr[ADDR_W-1:BEAT_OFFSET_W];
    t0_row.set = SET_W'(grad_set_fold(row_in.addr[ADDR_W-1:BEAT_OFFSET_W], SET_W));
    t0_row.contrib = !head.poison && !row_in.poison;
    t0_row.release_slot = t0_last;
    t0_row.sample = head.sample;
    t0_row.feature = head.feature;
    t0_row.slot = head.slot;
    case (job_q.mode)
      MODE_WSUM: t0_row.scalar = row_in.weight;
      MODE_MEAN: t0_row.scalar = head.recip;
      default:   t0_row.scalar = FP32_ONE;
    endcase
  end

  // Stage 1: read the set of the collecting half

  logic t1_valid_q;
  lrow_t t1_q;
  logic cur_q;
  grad_way_t [GRAD_WAYS-1:0] way_rd;
  logic tag_wr_en;
  logic tag_wr_half;
  logic [WAY_W-1:0] tag_wr_way;
  grad_way_t tag_wr_data;
  logic [SET_W-1:0] tag_wr_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
    end else if (job_start) begin
      t1_valid_q <= 1'b0;
    end else if (t_advance) begin
      t1_valid_q <= t0_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (t0_fire) begin
      t1_q <= t0_row;
    end
  end

  // One RAM per way, both halves in it. An allocation writes in the cycle of
  // the next request's read, which then finds the old way and is forwarded.
  for (genvar way = 0; way < GRAD_WAYS; way++) begin : g_way
    fsh_ram_1r1w #(
        .WIDTH($bits(grad_way_t)),
        .DEPTH(HALVES * GRAD_SETS)
    ) u_tags (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (tag_wr_en && tag_wr_way == WAY_W'(way)),
        .wr_addr({tag_wr_half, tag_wr_set}),
        .wr_data(tag_wr_data),
        .rd_en  (t1_valid_q && t_advance),
        .rd_addr({cur_q, t1_q.set}),
        .rd_data(way_rd[way])
    );
  end

  // Stage 2: compare, allocate or close

  logic t2_valid_q;
  lrow_t t2_q;
  logic [HALVES-1:0][GRAD_SETS-1:0][GRAD_WAYS-1:0] valid_q;
  logic fwd_valid_q;
  logic fwd_half_q;
  logic [SET_W-1:0] fwd_set_q;
  logic [WAY_W-1:0] fwd_way_q;
  grad_way_t fwd_data_q;
  logic [FILL_W-1:0] fill_q;
  logic [GRAD_WORD_W:0] entries_q;
  logic [HALVES-1:0] busy_q;
  logic [HALVES-1:0] free_low_q;
  logic close_pend_q;
  logic close_pend_half_q;
  logic [GRAD_WORD_W:0] close_pend_entries_q;
  logic [HALVES-1:0][INFLIGHT_W-1:0] inflight_q;

  grad_way_t [GRAD_WAYS-1:0] way_tag;
  logic [GRAD_WAYS-1:0] way_valid;
  logic [GRAD_WAYS-1:0] way_match;
  logic hit;
  grad_way_t hit_tag;
  logic [WAY_W-1:0] free_way;
  logic any_free;
  logic fits;
  logic need_alloc;
  logic need_close;
  logic other;
  logic other_usable;
  logic row_push;
  logic row_push_ready;
  logic t2_commit;
  logic alloc_here;
  logic alloc_other;
  logic alloc_half;
  logic [WAY_W-1:0] alloc_way;
  grad_way_t alloc_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
    end else if (job_start) begin
      t2_valid_q <= 1'b0;
    end else if (t_advance) begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (t_advance && t1_valid_q) begin
      t2_q <= t1_q;
    end
  end

  // Take the valid flags of the collecting half as they are now. A request
  // that read the tags of a half just closed is compared against the new
  // half, where only the forwarded allocation is valid, so it needs no
  // second read.
  always_comb begin
    for (int way = 0; way < GRAD_WAYS; way++) begin
      way_valid[way] = valid_q[cur_q][t2_q.set][way];
      way_tag[way] = (fwd_valid_q && fwd_half_q == cur_q && fwd_set_q == t2_q.set &&
                      fwd_way_q == WAY_W'(way)) ? fwd_data_q : way_rd[way];
      way_match[way] = way_valid[way] && way_tag[way].addr == t2_q.addr;
    end
  end

  always_comb begin
    hit_tag = '0;
    for (int way = 0; way < GRAD_WAYS; way++) begin
      hit_tag |= way_tag[way] & {$bits(grad_way_t) {way_match[way]}};
    end
  end

  // Lowest free way
  always_comb begin
    free_way = '0;
    for (int way = GRAD_WAYS - 1; way >= 0; way--) begin
      if (!way_valid[way]) begin
        free_way = WAY_W'(way);
      end
    end
  end

  assign hit = |way_match;
  assign any_free = !(&way_valid);
  assign fits = fill_q + FILL_W'(row_words) <= FILL_W'(GRAD_WORDS);
  assign need_alloc = t2_q.contrib && !hit;
  assign need_close = need_alloc && !(any_free && fits);
  assign other = !cur_q;
  assign other_usable = !busy_q[other] && half_free[other] && !close_pend_q;

  // Wait for the other half's flush before the group moves into it
  assign row_push = t2_q.contrib || t2_q.release_slot;
  assign t2_commit = t2_valid_q && (!row_push || row_push_ready) && (!need_close || other_usable);
  assign t_advance = !t2_valid_q || t2_commit;

  assign alloc_here = t2_commit && need_alloc && !need_close;
  assign alloc_other = t2_commit && need_close;
  assign alloc_half = need_close ? other : cur_q;
  assign alloc_way = need_close ? '0 : free_way;
  assign alloc_data.addr = t2_q.addr;
  assign alloc_data.word = need_close ? '0 : GRAD_WORD_W'(fill_q);
  assign alloc_data.entry = need_close ? '0 : GRAD_WORD_W'(entries_q);

  assign tag_wr_en = alloc_here || alloc_other;
  assign tag_wr_half = alloc_half;
  assign tag_wr_set = t2_q.set;
  assign tag_wr_way = alloc_way;
  assign tag_wr_data = alloc_data;

  // Forward the allocation to the request that read in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else if (job_start) begin
      fwd_valid_q <= 1'b0;
    end else if (t_advance) begin
      fwd_valid_q <= tag_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_wr_en) begin
      fwd_half_q <= alloc_half;
      fwd_set_q  <= t2_q.set;
      fwd_way_q  <= alloc_way;
      fwd_data_q <= alloc_data;
    end
  end

  // Valid flags, cleared in one cycle when a half starts a group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (job_start) begin
      valid_q <= '0;
    end else if (alloc_other) begin
      valid_q[other] <= '0;
      valid_q[other][t2_q.set][0] <= 1'b1;
    end else if (alloc_here) begin
      valid_q[cur_q][t2_q.set][free_way] <= 1'b1;
    end
  end

  assign poison_clear = job_start ? 2'b11 : (alloc_other ? 2'(1) << other : 2'b00);

  // Group state of the collecting half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q     <= 1'b0;
      fill_q    <= '0;
      entries_q <= '0;
    end else if (job_start) begin
      cur_q     <= 1'b0;
      fill_q    <= '0;
      entries_q <= '0;
    end else if (alloc_other) begin
      cur_q     <= other;
      fill_q    <= FILL_W'(row_words);
      entries_q <= (GRAD_WORD_W + 1)'(1);
    end else if (alloc_here) begin
      fill_q    <= fill_q + FILL_W'(row_words);
      entries_q <= entries_q + (GRAD_WORD_W + 1)'(1);
    end
  end

  // Entry list in allocation order
  grad_entry_t list_wr_data;

  assign list_wr_data.addr    = t2_q.addr;
  assign list_wr_data.word    = alloc_data.word;
  assign list_wr_data.sample  = t2_q.sample;
  assign list_wr_data.feature = t2_q.feature;

  fsh_ram_1r1w #(
      .WIDTH($bits(grad_entry_t)),
      .DEPTH(HALVES * GRAD_WORDS)
  ) u_list (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tag_wr_en),
      .wr_addr({alloc_half, WORD_ADDR_W'(alloc_data.entry)}),
      .wr_data(list_wr_data),
      .rd_en  (list_rd_en),
      .rd_addr({list_rd_half, WORD_ADDR_W'(list_rd_index)}),
      .rd_data(list_rd_entry)
  );

  // Rows to the word issue
  grad_row_op_t row_push_data;

  always_comb begin
    row_push_data.half = alloc_half;
    row_push_data.hit = hit;
    row_push_data.words = t2_q.contrib;
    row_push_data.release_slot = t2_q.release_slot;
    row_push_data.word = hit ? hit_tag.word : alloc_data.word;
    row_push_data.entry = hit ? hit_tag.entry : alloc_data.entry;
    row_push_data.slot = t2_q.slot;
    row_push_data.scalar = t2_q.scalar;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fsh_fifo #(
      .WIDTH($bits(grad_row_op_t)),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(t2_commit && row_push),
      .push_ready(row_push_ready),
      .push_data (row_push_data),
      .pop_valid (row_op_valid),
      .pop_ready (row_op_ready),
      .pop_data  (row_op),
      .level     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Contributions of each half not yet written
  logic [HALVES-1:0] inflight_inc;
  logic [HALVES-1:0] inflight_dec;

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      inflight_inc[half] = t2_commit && t2_q.contrib && alloc_half == 1'(half);
      inflight_dec[half] = wr_done && wr_done_half == 1'(half);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (inflight_inc[half] && !inflight_dec[half]) begin
          inflight_q[half] <= inflight_q[half] + INFLIGHT_W'(1);
        end else if (!inflight_inc[half] && inflight_dec[half]) begin
          inflight_q[half] <= inflight_q[half] - INFLIGHT_W'(1);
        end
      end
    end
  end

  // Close: a closed half is busy until its flush drops half_free and raises it again

  logic job_active_q;
  logic send_pend;
  logic send_end;

  assign send_pend = close_pend_q && inflight_q[close_pend_half_q] == '0;
  assign send_end = job_active_q && bags_done && !t1_valid_q && !t2_valid_q && !row_op_valid &&
      inflight_q[cur_q] == '0 && !close_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pend_q <= 1'b0;
      busy_q       <= '0;
      free_low_q   <= '0;
      job_active_q <= 1'b0;
    end else if (job_start) begin
      close_pend_q <= 1'b0;
      busy_q       <= '0;
      free_low_q   <= '0;
      job_active_q <= 1'b1;
    end else begin
      if (alloc_other) begin
        close_pend_q <= 1'b1;
      end else if (send_pend) begin
        close_pend_q <= 1'b0;
      end
      if (send_end) begin
        job_active_q <= 1'b0;
      end
      for (int half = 0; half < HALVES; half++) begin
        if (alloc_other && cur_q == 1'(half)) begin
          busy_q[half]     <= 1'b1;
          free_low_q[half] <= 1'b0;
        end else if (busy_q[half] && !(close_pend_q && close_pend_half_q == 1'(half))) begin
          if (!half_free[half]) begin
            free_low_q[half] <= 1'b1;
          end else if (free_low_q[half]) begin
            busy_q[half]     <= 1'b0;
            free_low_q[half] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_other) begin
      close_pend_half_q    <= cur_q;
      close_pend_entries_q <= entries_q;
    end
  end

  // Close pulse, sent once every write into the half is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid <= 1'b0;
      close_last  <= 1'b0;
    end else begin
      close_valid <= send_pend || send_end;
      close_last  <= send_end;
    end
  end

  always_ff @(posedge clk) begin
    if (send_pend || send_end) begin
      close_half    <= send_pend ? close_pend_half_q : cur_q;
      close_entries <= send_pend ? close_pend_entries_q : entries_q;
    end
  end

  // Count from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_contrib <= 1'b0;
      cnt_merged  <= 1'b0;
    end else begin
      cnt_contrib <= t2_commit && t2_q.contrib;
      cnt_merged  <= t2_commit && t2_q.contrib && hit;
    end
  end

endmodule
