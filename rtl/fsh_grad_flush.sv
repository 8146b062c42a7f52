// Gradient flush engine

module fsh_grad_flush
  import fsh_pkg::*;
  import fsh_grad_flush_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic job_start,
    // Only the row size is read from the job
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t job_q,
    /* verilator lint_on UNUSEDSIGNAL */

    // Closed groups and free halves
    input  logic                 close_valid,
    input  logic                 close_half,
    input  logic [GRAD_WORD_W:0] close_entries,
    input  logic                 close_last,
    output logic [          1:0] half_free,

    // Entry list
    output logic                          list_rd_en,
    output logic                          list_rd_half,
    output logic        [GRAD_WORD_W-1:0] list_rd_index,
    input  grad_entry_t                   list_rd_entry,
    input  logic                          list_rd_poison,

    // Accumulator words
    output logic                      acc_rd_en,
    output logic                      acc_rd_half,
    output logic [   GRAD_WORD_W-1:0] acc_rd_word,
    input  logic [GRAD_WORD_BITS-1:0] acc_rd_data,
    input  logic                      acc_rd_ue,

    // Bag errors of the job, valid with the last close
    input gend_t bag_status,

    // Destination row reads
    output logic                      row_rd_valid,
    input  logic                      row_rd_ready,
    output drd_t                      row_rd,
    input  logic   [NUM_RD_PORTS-1:0] row_beat_valid,
    input  dbeat_t                    row_beat      [NUM_RD_PORTS],

    // Row writes and job status
    output logic    grad_ow_beat_valid,
    input  logic    ow_grad_beat_ready,
    output gwbeat_t grad_ow_beat,
    output logic    grad_ow_end_valid,
    input  logic    ow_grad_end_ready,
    output gend_t   grad_ow_end,
    input  logic    ow_grad_row_done,

    // Counter increments
    output logic cnt_rows,
    output logic cnt_groups,
    output logic cnt_hold,

    output logic job_done
);

  localparam int WALK_DEPTH = 4;
  localparam int WALK_LEVEL_W = $clog2(WALK_DEPTH + 1);
  localparam int LIST_LAT = GRAD_LIST_RD_LAT;
  localparam int CREDIT_W = $clog2(WALK_DEPTH + LIST_LAT + 1);

  typedef struct packed {
    logic                 half;
    logic [GRAD_WORD_W:0] entries;
    logic                 last;
  } close_t;

  // Slot of a read, written at issue and read at the row's sum
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0]  addr;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]           feature;
    logic [GRAD_WORD_W-1:0]      word;
    logic                        half;
    logic                        group_last;
    logic                        poison;
    logic [RD_PORT_W-1:0]        port;
    logic [LAND_W-1:0]           land;
  } info_t;

  logic [ROW_BEATS_W-1:0] job_beats;

  assign job_beats = ROW_BEATS_W'(job_q.dim) + ROW_BEATS_W'(1);

  // Closed groups

  close_t close_in;
  close_t close_head;
  logic close_head_valid;
  logic close_pop;
  logic walk_done_q;
  logic [GRAD_WORD_W:0] walk_index_q;
  logic walk_take;
  // Two halves bound the closed groups, so the queue never refuses one
  /* verilator lint_off UNUSEDSIGNAL */
  logic close_push_ready;
  logic [1:0] close_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign close_in.half = close_half;
  assign close_in.entries = close_entries;
  assign close_in.last = close_last;

  fsh_fifo #(
      .WIDTH($bits(close_t)),
      .DEPTH(2)
  ) u_close (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(close_valid),
      .push_ready(close_push_ready),
      .push_data (close_in),
      .pop_valid (close_head_valid),
      .pop_ready (close_pop),
      .pop_data  (close_head),
      .level     (close_level)
  );

  // Walk the entry list of each closed group in allocation order

  logic [LIST_LAT:1] list_valid_q;
  logic [LIST_LAT:1] list_half_q;
  logic [LIST_LAT:1] list_last_q;
  logic [CREDIT_W-1:0] walk_used;
  logic walk_valid;
  logic walk_pop;
  walk_t walk_in;
  walk_t walk_head;
  logic [WALK_LEVEL_W-1:0] walk_level;
  // The entry queue is paced by walk_used
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    walk_used = CREDIT_W'(walk_level);
    for (int s = 1; s <= LIST_LAT; s++) begin
      walk_used += CREDIT_W'(list_valid_q[s]);
    end
  end

  assign walk_take = close_head_valid && (walk_index_q != close_head.entries) &&
      (walk_used < CREDIT_W'(WALK_DEPTH));
  assign close_pop = close_head_valid && ((close_head.entries == '0) ||
      (walk_take && (walk_index_q == close_head.entries - (GRAD_WORD_W + 1)'(1))));

  assign list_rd_en = walk_take;
  assign list_rd_half = close_head.half;
  assign list_rd_index = walk_index_q[GRAD_WORD_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q <= '0;
      walk_done_q  <= 1'b0;
      list_valid_q <= '0;
    end else begin
      if (close_pop) begin
        walk_index_q <= '0;
      end else if (walk_take) begin
        walk_index_q <= walk_index_q + (GRAD_WORD_W + 1)'(1);
      end
      if (job_start || job_done) begin
        walk_done_q <= 1'b0;
      end else if (close_pop && close_head.last) begin
        walk_done_q <= 1'b1;
      end
      list_valid_q[1] <= walk_take;
      for (int s = 2; s <= LIST_LAT; s++) begin
        list_valid_q[s] <= list_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    list_half_q[1] <= close_head.half;
    list_last_q[1] <= close_pop && (close_head.entries != '0);
    for (int s = 2; s <= LIST_LAT; s++) begin
      list_half_q[s] <= list_half_q[s-1];
      list_last_q[s] <= list_last_q[s-1];
    end
  end

  always_comb begin
    walk_in.entry = list_rd_entry;
    walk_in.poison = list_rd_poison;
    walk_in.half = list_half_q[LIST_LAT];
    walk_in.group_last = list_last_q[LIST_LAT];
  end

  fsh_fifo #(
      .WIDTH($bits(walk_t)),
      .DEPTH(WALK_DEPTH)
  ) u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(list_valid_q[LIST_LAT]),
      .push_ready(walk_push_ready),
      .push_data (walk_in),
      .pop_valid (walk_valid),
      .pop_ready (walk_pop),
      .pop_data  (walk_head),
      .level     (walk_level)
  );

  // Read issue: compare, hold, reserve

  logic a_valid_q;
  walk_t a_q;
  logic a_move;
  logic b_valid_q;
  walk_t b_q;
  logic b_hold_valid_q;
  logic [SLOT_W-1:0] b_hold_slot_q;
  logic b_hold;
  logic b_go;
  logic b_forward;
  logic r_valid_q;
  drd_t r_q;

  logic [SLOT_W:0] alloc_ptr;
  logic [SLOT_W-1:0] alloc_slot;
  logic alloc_full;
  logic cmp_match;
  logic [SLOT_W-1:0] cmp_slot;
  logic hold_live;
  logic rsv_ok;
  logic [RD_PORT_W-1:0] rsv_port;
  logic [LAND_W-1:0] rsv_beat;

  assign alloc_slot = alloc_ptr[SLOT_W-1:0];

  assign b_hold = b_hold_valid_q && hold_live;
  assign b_go = b_valid_q && !b_hold && !alloc_full && rsv_ok && (!r_valid_q || row_rd_ready);
  assign a_move = a_valid_q && (!b_valid_q || b_go);
  assign walk_pop = !a_valid_q || a_move;

  // The read leaving B this cycle is not yet in the table
  assign b_forward = b_go && (b_q.entry.addr == a_q.entry.addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (walk_pop) begin
        a_valid_q <= walk_valid;
      end
      if (a_move) begin
        b_valid_q <= 1'b1;
      end else if (b_go) begin
        b_valid_q <= 1'b0;
      end
      if (b_go) begin
        r_valid_q <= 1'b1;
      end else if (row_rd_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_pop && walk_valid) begin
      a_q <= walk_head;
    end
    if (a_move) begin
      b_q            <= a_q;
      b_hold_valid_q <= b_forward || cmp_match;
      b_hold_slot_q  <= b_forward ? alloc_slot : cmp_slot;
    end
    if (b_go) begin
      r_q.port  <= rsv_port;
      r_q.addr  <= {b_q.entry.addr, 6'b000000};
      r_q.beats <= job_beats;
      r_q.tag   <= GRAD_TAG_W'({1'b1, {(GRAD_TAG_ROW - SLOT_W) {1'b0}}, alloc_slot});
      r_q.beat  <= ROB_BEAT_W'(rsv_beat);
    end
  end

  assign row_rd_valid = r_valid_q;
  assign row_rd = r_q;
  assign cnt_hold = b_valid_q && b_hold;

  // Slot table and landing buffers

  logic [SLOT_W:0] hand_ptr_q;
  logic [SLOT_W:0] hand_ptr_d;
  logic [SLOT_W-1:0] hand_slot;
  logic query_complete;
  logic query_err;
  logic land_rd_en;
  logic [RD_PORT_W-1:0] land_rd_port;
  logic [LAND_W-1:0] land_rd_beat;
  logic [AXI_DATA_W-1:0] land_rd_data;
  logic retire_en;
  logic [SLOT_W-1:0] retire_slot;
  logic write_en;
  logic [SLOT_W-1:0] write_slot;
  logic write_ready;
  // Empty flags are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic wtab_empty;
  logic land_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hand_slot = hand_ptr_q[SLOT_W-1:0];

  fsh_grad_wtab u_wtab (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_en        (b_go),
      .alloc_addr      (b_q.entry.addr),
      .alloc_ptr       (alloc_ptr),
      .alloc_full      (alloc_full),
      .cmp_addr        (a_q.entry.addr),
      .cmp_match       (cmp_match),
      .cmp_slot        (cmp_slot),
      .hold_slot       (b_hold_slot_q),
      .hold_live       (hold_live),
      .retire_en       (retire_en),
      .retire_slot     (retire_slot),
      .write_en        (write_en),
      .write_slot      (write_slot),
      .write_ready     (write_ready),
      .ow_grad_row_done(ow_grad_row_done),
      .empty           (wtab_empty)
  );

  fsh_grad_land #(
      .NUM_RD_PORTS(NUM_RD_PORTS)
  ) u_land (
      .clk           (clk),
      .rst_n         (rst_n),
      .rsv_beats     (job_beats),
      .rsv_ok        (rsv_ok),
      .rsv_port      (rsv_port),
      .rsv_beat      (rsv_beat),
      .rsv_en        (b_go),
      .rsv_slot      (alloc_slot),
      .row_beat_valid(row_beat_valid),
      .row_beat      (row_beat),
      .query_slot    (hand_slot),
      .query_complete(query_complete),
      .query_err     (query_err),
      .rd_en         (land_rd_en),
      .rd_port       (land_rd_port),
      .rd_beat       (land_rd_beat),
      .rd_data       (land_rd_data),
      .empty         (land_empty)
  );

  // Slot information, read ahead at the next slot to sum

  info_t info_wr;
  info_t info_rd;
  logic  info_stale_q;
  logic  sum_valid;
  logic  sum_ready;
  srow_t sum_row;

  always_comb begin
    info_wr.addr = b_q.entry.addr;
    info_wr.sample = b_q.entry.sample;
    info_wr.feature = b_q.entry.feature;
    info_wr.word = b_q.entry.word;
    info_wr.half = b_q.half;
    info_wr.group_last = b_q.group_last;
    info_wr.poison = b_q.poison;
    info_wr.port = rsv_port;
    info_wr.land = rsv_beat;
  end

  fsh_ram_1r1w #(
      .WIDTH($bits(info_t)),
      .DEPTH(ROW_SLOTS)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (b_go),
      .wr_addr(alloc_slot),
      .wr_data(info_wr),
      .rd_en  (1'b1),
      .rd_addr(hand_ptr_d[SLOT_W-1:0]),
      .rd_data(info_rd)
  );

  // A read of the slot written in the same cycle returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_stale_q <= 1'b0;
    end else begin
      info_stale_q <= b_go && (alloc_slot == hand_ptr_d[SLOT_W-1:0]);
    end
  end

  assign sum_valid  = (hand_ptr_q != alloc_ptr) && query_complete && !info_stale_q;
  assign hand_ptr_d = hand_ptr_q + ((sum_valid && sum_ready) ? (SLOT_W + 1)'(1) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_ptr_q <= '0;
    end else begin
      hand_ptr_q <= hand_ptr_d;
    end
  end

  always_comb begin
    sum_row.addr = info_rd.addr;
    sum_row.sample = info_rd.sample;
    sum_row.feature = info_rd.feature;
    sum_row.word = info_rd.word;
    sum_row.half = info_rd.half;
    sum_row.group_last = info_rd.group_last;
    sum_row.poison = info_rd.poison;
    sum_row.rd_err = query_err;
    sum_row.slot = hand_slot;
    sum_row.port = info_rd.port;
    sum_row.land = info_rd.land;
  end

  // Row sum and hand-over

  logic half_done;
  logic half_done_half;
  logic report_valid;
  logic [SAMPLE_W-1:0] report_sample;
  logic [FEAT_W-1:0] report_feature;
  err_e report_err;
  logic sum_idle;

  fsh_grad_sum u_sum (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_beats         (job_beats),
      .row_valid         (sum_valid),
      .row_ready         (sum_ready),
      .row               (sum_row),
      .land_rd_en        (land_rd_en),
      .land_rd_port      (land_rd_port),
      .land_rd_beat      (land_rd_beat),
      .land_rd_data      (land_rd_data),
      .acc_rd_en         (acc_rd_en),
      .acc_rd_half       (acc_rd_half),
      .acc_rd_word       (acc_rd_word),
      .acc_rd_data       (acc_rd_data),
      .acc_rd_ue         (acc_rd_ue),
      .half_done         (half_done),
      .half_done_half    (half_done_half),
      .retire_en         (retire_en),
      .retire_slot       (retire_slot),
      .write_en          (write_en),
      .write_slot        (write_slot),
      .write_ready       (write_ready),
      .report_valid      (report_valid),
      .report_sample     (report_sample),
      .report_feature    (report_feature),
      .report_err        (report_err),
      .grad_ow_beat_valid(grad_ow_beat_valid),
      .ow_grad_beat_ready(ow_grad_beat_ready),
      .grad_ow_beat      (grad_ow_beat),
      .cnt_rows          (cnt_rows),
      .idle              (sum_idle)
  );

  // Halves free to collect

  logic [1:0] half_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_free_q <= 2'b11;
    end else if (job_start) begin
      half_free_q <= 2'b11;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (close_valid && (close_half == 1'(h)) && (close_entries != '0)) begin
          half_free_q[h] <= 1'b0;
        end else if (half_done && (half_done_half == 1'(h))) begin
          half_free_q[h] <= 1'b1;
        end
      end
    end
  end

  assign half_free  = half_free_q;
  assign cnt_groups = close_valid && (close_entries != '0);

  // Job status: row errors, lowest sample, feature and code first

  gend_t bag_q;
  gend_t rows_q;
  gend_t end_d;
  gend_t end_q;
  logic  end_valid_q;
  logic  end_now;
  logic  report_first;
  logic  rows_first;

  assign report_first = (rows_q.first_err == ERR_NONE) ||
      ({report_sample, report_feature, report_err} <
       {rows_q.first_sample, rows_q.first_feature, rows_q.first_err});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q <= '0;
    end else if (job_start) begin
      rows_q <= '0;
    end else if (report_valid) begin
      rows_q.errs <= rows_q.errs | err_bit(report_err);
      rows_q.poisoned <= rows_q.poisoned + 32'd1;
      if (report_first) begin
        rows_q.first_err <= report_err;
        rows_q.first_sample <= report_sample;
        rows_q.first_feature <= report_feature;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid && close_last) begin
      bag_q <= bag_status;
    end
  end

  // Merge bag and row errors
  assign rows_first = (bag_q.first_err == ERR_NONE) || ((rows_q.first_err != ERR_NONE) &&
      ({rows_q.first_sample, rows_q.first_feature, rows_q.first_err} <
       {bag_q.first_sample, bag_q.first_feature, bag_q.first_err}));

  always_comb begin
    end_d.errs = bag_q.errs | rows_q.errs;
    end_d.poisoned = bag_q.poisoned + rows_q.poisoned;
    end_d.first_err = rows_first ? rows_q.first_err : bag_q.first_err;
    end_d.first_sample = rows_first ? rows_q.first_sample : bag_q.first_sample;
    end_d.first_feature = rows_first ? rows_q.first_feature : bag_q.first_feature;
  end

  // Send the status once the last row has left and every slot is summed
  assign end_now = walk_done_q && !end_valid_q && !close_head_valid && (list_valid_q == '0) &&
      !walk_valid && !a_valid_q && !b_valid_q && !r_valid_q && (hand_ptr_q == alloc_ptr) &&
      sum_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else if (end_now) begin
      end_valid_q <= 1'b1;
    end else if (ow_grad_end_ready) begin
      end_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (end_now) begin
      end_q <= end_d;
    end
  end

  assign grad_ow_end_valid = end_valid_q;
  assign grad_ow_end = end_q;
  assign job_done = end_valid_q && ow_grad_end_ready;

endmodule
