// Hot-row cache fill engine

module fsh_hot_fill
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
#(
    parameter  int HOT_SETS  = DEFAULT_HOT_SETS,
    parameter  int HOT_WAYS  = DEFAULT_HOT_WAYS,
    parameter  int HOT_BEATS = DEFAULT_HOT_BEATS,
    parameter  int D_MAX     = DEFAULT_D_MAX,
    localparam int SET_W     = $clog2(HOT_SETS),
    localparam int WAY_W     = $clog2(HOT_WAYS)
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic    job_valid,
    output logic    job_ready,
    input  hotjob_t job,
    output logic    end_valid,
    output hotend_t job_end,
    output logic    active,

    // Control reads
    output logic   creq_valid,
    input  logic   creq_ready,
    output creq_t  creq,
    input  logic   resp_valid,
    input  cresp_t resp,

    // Tag store
    output logic                    tag_rd_en,
    output logic     [   SET_W-1:0] tag_rd_set,
    input  hot_tag_t [HOT_WAYS-1:0] tag_rd_tag,
    input  logic     [HOT_WAYS-1:0] tag_rd_valid,
    input  logic     [HOT_WAYS-1:0] tag_rd_busy,
    output logic                    tag_wr_en,
    output logic     [   SET_W-1:0] tag_wr_set,
    output logic     [   WAY_W-1:0] tag_wr_way,
    output hot_tag_t                tag_wr_tag,
    output logic                    side_wr_en,
    output logic     [   SET_W-1:0] side_wr_set,
    output logic     [   WAY_W-1:0] side_wr_way,
    output logic     [HOT_SB_W-1:0] side_wr_data,
    output logic                    alloc_en,
    output logic     [   SET_W-1:0] alloc_set,
    output logic     [   WAY_W-1:0] alloc_way,
    output logic                    done_en,
    output logic                    done_ok,
    output logic     [   SET_W-1:0] done_set,
    output logic     [   WAY_W-1:0] done_way,
    output logic                    unpin_en,
    output logic     [   SET_W-1:0] unpin_set,
    output logic     [HOT_WAYS-1:0] unpin_ways,
    output logic                    free_failed,
    output logic                    clear_all,

    // Data store writes
    output logic                  data_wr_en,
    output logic [HOT_BEAT_W-1:0] data_wr_beat,
    output logic [AXI_DATA_W-1:0] data_wr_data,
    output logic                  data_wr_from_read,

    // Fill pointer
    output logic [HOT_BEAT_W:0] fill
);

  localparam int TAGS = 2 ** CTRL_TAG_W;

  // Job
  logic                                   active_q;
  logic                                   job_take;
  hot_job_e                               kind_q;
  logic        [            SAMPLE_W-1:0] count_q;
  logic                                   clear_q;
  logic                                   end_q;
  logic                                   job_idle;

  // Control read request and tags
  logic                                   creq_valid_q;
  creq_t                                  creq_q;
  logic                                   creq_load;
  logic                                   issue_go;
  logic                                   issue_row;
  logic        [             BURST_W-1:0] issue_burst;
  logic        [                TAGS-1:0] tag_busy_q;
  tag_entry_t  [                TAGS-1:0] tag_table_q;
  logic        [          CTRL_TAG_W-1:0] tag_free;
  logic                                   tag_free_any;
  logic                                   resp_take;
  tag_entry_t                             resp_entry;

  // List reader
  logic                                   list_issue_valid;
  logic        [             BURST_W-1:0] list_issue_burst;
  logic        [              LINE_W-1:0] list_issue_line;
  logic        [         LIST_SLOT_W-1:0] list_issue_slot;
  logic                                   issue_list_go;
  logic                                   list_issue_done;
  logic                                   rows_list_beat_valid;
  logic        [         LIST_SLOT_W-1:0] rows_list_beat_slot;
  logic                                   rows_list_beat_err;
  logic                                   list_entry_valid;
  logic                                   entry_list_ready;
  list_entry_t                            list_entry;
  logic        [            SAMPLE_W-1:0] list_entry_position;

  // Entry allocation
  logic                                   entry_idle;
  logic                                   entry_result_valid;
  logic        [            CQ_ERR_W-1:0] entry_result_code;
  logic        [            SAMPLE_W-1:0] entry_result_position;
  logic                                   entry_rows_alloc;
  logic                                   rows_entry_ready;
  logic        [               SET_W-1:0] entry_rows_set;
  logic        [               WAY_W-1:0] entry_rows_way;
  logic        [            SAMPLE_W-1:0] entry_rows_position;
  logic        [          HOT_BEAT_W-1:0] entry_rows_first;
  logic        [           ROW_CNT_W-1:0] entry_rows_beats;
  logic        [           ROW_CNT_W-1:0] entry_rows_even_beats;
  logic        [                     1:0] entry_rows_reads;
  logic        [              LINE_W-1:0] entry_rows_line;
  logic                                   entry_rows_quantized;
  logic        [           ROW_CNT_W-1:0] entry_rows_trailer_beat;
  logic        [      TRAILER_WORD_W-1:0] entry_rows_trailer_word;

  // Row tracker
  logic                                   rows_idle;
  logic                                   rows_issue_valid;
  logic        [             BURST_W-1:0] rows_issue_burst;
  logic        [              LINE_W-1:0] rows_issue_line;
  logic        [              SLOT_W-1:0] rows_issue_slot;
  logic        [          HOT_BEAT_W-1:0] rows_issue_beat;
  logic        [           ROW_CNT_W-1:0] rows_issue_index;
  logic                                   issue_rows_go;
  logic        [            SAMPLE_W-1:0] rows_done_position;

  // Job result
  logic        [        CQ_ERR_KINDS-1:0] errs_q;
  logic        [            CQ_ERR_W-1:0] first_err_q;
  logic        [            SAMPLE_W-1:0] first_entry_q;
  logic        [              SAMPLE_W:0] failed_q;
  logic                                   fail_act;
  logic                                   fail_done;
  logic        [$clog2(CQ_ERR_KINDS)-1:0] fail_act_bit;
  logic        [            CQ_ERR_W-1:0] fail_code;
  logic        [            SAMPLE_W-1:0] fail_position;

  // Accept a job while none runs
  assign job_ready = ~active_q;
  assign job_take  = job_valid & job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      kind_q   <= HOT_JOB_PIN;
      count_q  <= '0;
      clear_q  <= 1'b0;
      end_q    <= 1'b0;
    end else begin
      if (job_take) begin
        active_q <= 1'b1;
        kind_q   <= job.kind;
        count_q  <= (job.kind == HOT_JOB_UNPIN_ALL) ? '0 : job.count;
      end else if (end_q) begin
        active_q <= 1'b0;
      end
      clear_q <= job_take & (job.kind == HOT_JOB_UNPIN_ALL);
      end_q   <= job_idle;
    end
  end

  assign active = active_q;
  assign clear_all = clear_q;

  // Issue row reads ahead of list reads
  always_comb begin
    tag_free = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_q[t]) begin
        tag_free = CTRL_TAG_W'(t);
      end
    end
  end

  assign tag_free_any = ~&tag_busy_q;
  assign creq_load = ~creq_valid_q | creq_ready;
  assign issue_row = rows_issue_valid;
  assign issue_go = creq_load & tag_free_any & (rows_issue_valid | list_issue_valid);
  assign issue_burst = issue_row ? rows_issue_burst : list_issue_burst;
  assign issue_rows_go = issue_go & issue_row;
  assign issue_list_go = issue_go & ~issue_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creq_valid_q <= 1'b0;
    end else if (creq_load) begin
      creq_valid_q <= issue_go;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_go) begin
      creq_q.tag  <= tag_free;
      creq_q.addr <= {issue_row ? rows_issue_line : list_issue_line, {BEAT_OFFSET_W{1'b0}}};
      creq_q.len  <= AXI_LEN_W'(issue_burst - BURST_W'(1));
    end
  end

  assign creq_valid = creq_valid_q;
  assign creq = creq_q;

  // Mark tags outstanding from the request to their last beat
  assign resp_take = resp_valid & (resp.requester == CREQ_CMD) & active_q;
  assign resp_entry = tag_table_q[resp.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (issue_go && (tag_free == CTRL_TAG_W'(t))) begin
          tag_busy_q[t] <= 1'b1;
        end else if (resp_take && resp.last && (resp.tag == CTRL_TAG_W'(t))) begin
          tag_busy_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (issue_go && (tag_free == CTRL_TAG_W'(t))) begin
        tag_table_q[t].row   <= issue_row;
        tag_table_q[t].slot  <= rows_issue_slot;
        tag_table_q[t].beat  <= issue_row ? rows_issue_beat : HOT_BEAT_W'(list_issue_slot);
        tag_table_q[t].index <= rows_issue_index;
      end else if (resp_take && (resp.tag == CTRL_TAG_W'(t))) begin
        tag_table_q[t].beat  <= tag_table_q[t].beat + HOT_BEAT_W'(1);
        tag_table_q[t].index <= tag_table_q[t].index + ROW_CNT_W'(1);
      end
    end
  end

  // List reader
  fsh_hot_fill_list #(
      .D_MAX(D_MAX)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_take      (job_take),
      .job           (job),
      .active        (active_q),
      .count         (count_q),
      .issue_valid   (list_issue_valid),
      .issue_burst   (list_issue_burst),
      .issue_line    (list_issue_line),
      .issue_slot    (list_issue_slot),
      .issue_go      (issue_list_go),
      .issue_done    (list_issue_done),
      .beat_valid    (rows_list_beat_valid),
      .beat_slot     (rows_list_beat_slot),
      .beat_err      (rows_list_beat_err),
      .beat_data     (data_wr_data),
      .entry_valid   (list_entry_valid),
      .entry_ready   (entry_list_ready),
      .entry         (list_entry),
      .entry_position(list_entry_position)
  );

  // Entry allocation
  fsh_hot_fill_entry #(
      .HOT_SETS (HOT_SETS),
      .HOT_WAYS (HOT_WAYS),
      .HOT_BEATS(HOT_BEATS)
  ) u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .kind            (kind_q),
      .clear           (clear_q),
      .idle            (entry_idle),
      .entry_valid     (list_entry_valid),
      .entry_ready     (entry_list_ready),
      .entry           (list_entry),
      .entry_position  (list_entry_position),
      .result_valid    (entry_result_valid),
      .result_code     (entry_result_code),
      .result_position (entry_result_position),
      .tag_rd_en       (tag_rd_en),
      .tag_rd_set      (tag_rd_set),
      .tag_rd_tag      (tag_rd_tag),
      .tag_rd_valid    (tag_rd_valid),
      .tag_rd_busy     (tag_rd_busy),
      .tag_wr_en       (tag_wr_en),
      .tag_wr_set      (tag_wr_set),
      .tag_wr_way      (tag_wr_way),
      .tag_wr_tag      (tag_wr_tag),
      .side_wr_en      (side_wr_en),
      .alloc_en        (alloc_en),
      .alloc_set       (alloc_set),
      .alloc_way       (alloc_way),
      .unpin_en        (unpin_en),
      .unpin_set       (unpin_set),
      .unpin_ways      (unpin_ways),
      .row_alloc       (entry_rows_alloc),
      .row_ready       (rows_entry_ready),
      .row_set         (entry_rows_set),
      .row_way         (entry_rows_way),
      .row_position    (entry_rows_position),
      .row_first       (entry_rows_first),
      .row_beats       (entry_rows_beats),
      .row_even_beats  (entry_rows_even_beats),
      .row_reads       (entry_rows_reads),
      .row_line        (entry_rows_line),
      .row_quantized   (entry_rows_quantized),
      .row_trailer_beat(entry_rows_trailer_beat),
      .row_trailer_word(entry_rows_trailer_word),
      .fill            (fill)
  );

  // Row tracker
  fsh_hot_fill_rows #(
      .HOT_SETS(HOT_SETS),
      .HOT_WAYS(HOT_WAYS)
  ) u_rows (
      .clk               (clk),
      .rst_n             (rst_n),
      .idle              (rows_idle),
      .resp_take         (resp_take),
      .resp_entry        (resp_entry),
      .resp_err          (resp.err),
      .resp_last         (resp.last),
      .resp_data         (resp.data),
      .alloc_valid       (entry_rows_alloc),
      .alloc_ready       (rows_entry_ready),
      .alloc_set         (entry_rows_set),
      .alloc_way         (entry_rows_way),
      .alloc_position    (entry_rows_position),
      .alloc_first       (entry_rows_first),
      .alloc_beats       (entry_rows_beats),
      .alloc_even_beats  (entry_rows_even_beats),
      .alloc_reads       (entry_rows_reads),
      .alloc_line        (entry_rows_line),
      .alloc_quantized   (entry_rows_quantized),
      .alloc_trailer_beat(entry_rows_trailer_beat),
      .alloc_trailer_word(entry_rows_trailer_word),
      .issue_valid       (rows_issue_valid),
      .issue_burst       (rows_issue_burst),
      .issue_line        (rows_issue_line),
      .issue_slot        (rows_issue_slot),
      .issue_beat        (rows_issue_beat),
      .issue_index       (rows_issue_index),
      .issue_go          (issue_rows_go),
      .list_beat_valid   (rows_list_beat_valid),
      .list_beat_slot    (rows_list_beat_slot),
      .list_beat_err     (rows_list_beat_err),
      .data_wr_en        (data_wr_en),
      .data_wr_beat      (data_wr_beat),
      .data_wr_data      (data_wr_data),
      .data_wr_from_read (data_wr_from_read),
      .side_wr_en        (side_wr_en),
      .side_wr_set       (side_wr_set),
      .side_wr_way       (side_wr_way),
      .side_wr_data      (side_wr_data),
      .done_en           (done_en),
      .done_ok           (done_ok),
      .done_set          (done_set),
      .done_way          (done_way),
      .done_position     (rows_done_position)
  );

  // Gather failed entries, keeping the lowest list position first
  assign fail_act = entry_result_valid & (entry_result_code != '0);
  assign fail_act_bit = $clog2(CQ_ERR_KINDS)'(entry_result_code - CQ_ERR_W'(1));
  assign fail_done = done_en & ~done_ok;

  always_comb begin
    if (fail_act && (!fail_done || (entry_result_position < rows_done_position))) begin
      fail_code     = entry_result_code;
      fail_position = entry_result_position;
    end else begin
      fail_code     = CQ_ERR_W'(ERR_RD);
      fail_position = rows_done_position;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errs_q        <= '0;
      first_err_q   <= '0;
      first_entry_q <= '0;
      failed_q      <= '0;
    end else if (job_take) begin
      errs_q        <= '0;
      first_err_q   <= '0;
      first_entry_q <= '0;
      failed_q      <= '0;
    end else begin
      if (fail_act) begin
        errs_q[fail_act_bit] <= 1'b1;
      end
      if (fail_done) begin
        errs_q[ERR_RD-1] <= 1'b1;
      end
      failed_q <= failed_q + (SAMPLE_W + 1)'(fail_act) + (SAMPLE_W + 1)'(fail_done);
      if ((fail_act || fail_done) && ((first_err_q == '0) || (fail_position < first_entry_q))) begin
        first_err_q   <= fail_code;
        first_entry_q <= fail_position;
      end
    end
  end

  // End once every entry is taken and every read, pad and update is done
  assign job_idle = active_q & ~end_q & ~clear_q & (list_entry_position == count_q) & entry_idle &
      list_issue_done & ~creq_valid_q & (tag_busy_q == '0) & rows_idle & ~tag_wr_en;

  assign end_valid = end_q;
  assign free_failed = end_q & (kind_q == HOT_JOB_PIN);
  assign job_end.errs = errs_q;
  assign job_end.first_err = first_err_q;
  assign job_end.first_entry = first_entry_q;
  assign job_end.failed = failed_q;

endmodule
