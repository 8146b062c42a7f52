// Hot-row cache fill engine

module fsh_hot_fill
  import fsh_pkg::*;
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

  localparam int LINE_W = ADDR_W - BEAT_OFFSET_W;
  localparam int PAGE_LINES = 4096 / BEAT_BYTES;
  localparam int PAGE_LINE_W = $clog2(PAGE_LINES);
  localparam int BURST_W = $clog2(CTRL_MAX_BEATS) + 1;
  localparam int ROOM_W = PAGE_LINE_W + 1;
  localparam int TAGS = 2 ** CTRL_TAG_W;
  localparam int FILL_W = HOT_BEAT_W + 1;
  localparam int DIM_SHIFT = $clog2(DIM_STEP);

  // List buffer of whole beats, four entries each
  localparam int LIST_BEATS = 32;
  localparam int LIST_SLOT_W = $clog2(LIST_BEATS);
  localparam int LIST_CREDIT_W = LIST_SLOT_W + 1;
  localparam int LIST_ENTRIES = BEAT_BYTES / HOT_LIST_ENTRY_BYTES;
  localparam int LIST_INDEX_W = $clog2(LIST_ENTRIES);
  localparam int LIST_LEFT_W = SAMPLE_W - LIST_INDEX_W + 1;

  // Rows in flight
  localparam int ROW_SLOTS = 8;
  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int ROW_CNT_W = ROW_BEATS_W;
  localparam int TRAILER_WORD_W = $clog2(HOT_CODEWORDS);

  // List entry as it arrives, byte 0 in the low bits
  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [15:0] dim;
    logic [7:0]  reserved;
    logic [7:0]  format;
    logic [63:0] addr;
  } list_raw_t;

  // Checked list entry as held in the list buffer
  typedef struct packed {
    err_e                      err;
    logic [HOT_TAG_ADDR_W-1:0] addr;
    fmt_e                      fmt;
    logic [DIM_W-1:0]          dim;
  } list_entry_t;

  typedef list_entry_t [LIST_ENTRIES-1:0] list_beat_t;

  // Outstanding control read
  typedef struct packed {
    logic                  row;
    logic [SLOT_W-1:0]     slot;
    logic [HOT_BEAT_W-1:0] beat;
    logic [ROW_CNT_W-1:0]  index;
  } tag_entry_t;

  // Row being filled
  typedef struct packed {
    logic [SET_W-1:0]          set;
    logic [WAY_W-1:0]          way;
    logic [SAMPLE_W-1:0]       position;
    logic [HOT_BEAT_W-1:0]     first;
    logic [ROW_CNT_W-1:0]      beats;
    logic                      quantized;
    logic [ROW_CNT_W-1:0]      trailer_beat;
    logic [TRAILER_WORD_W-1:0] trailer_word;
  } slot_t;

  typedef enum logic [1:0] {
    ENT_IDLE,
    ENT_READ,
    ENT_COMPARE,
    ENT_ACT
  } ent_state_e;

  // Size a control read, at most 16 beats and never across 4 KB
  function automatic logic [BURST_W-1:0] burst_beats(logic [BURST_W-1:0] left,
                                                     logic [PAGE_LINE_W-1:0] page_line);
    logic [ROOM_W-1:0] room;
    room = ROOM_W'(PAGE_LINES) - ROOM_W'(page_line);
    burst_beats = left;
    if (ROOM_W'(burst_beats) > room) begin
      burst_beats = BURST_W'(room);
    end
  endfunction

  // Check one list entry. A failed list beat reports RD_ERR whatever its
  // entries hold.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic list_entry_t list_check(list_raw_t raw, logic beat_err);
    logic bad;
    bad = (raw.addr[3:0] != '0) || (raw.addr[63:ADDR_W] != '0) ||
        (raw.format > 8'(FMT_FP8_E5M2)) || (raw.dim[DIM_SHIFT-1:0] != '0) ||
        (raw.dim < 16'(DIM_STEP)) || (raw.dim > 16'(D_MAX));
    list_check.addr = raw.addr[ADDR_W-1:4];
    list_check.fmt = fmt_e'(raw.format[2:0]);
    list_check.dim = DIM_W'(raw.dim[DIM_SHIFT+:DIM_W+1] - (DIM_W + 1)'(1));
    if (beat_err) begin
      list_check.err = ERR_RD;
    end else if (bad) begin
      list_check.err = ERR_DESC_INVALID;
    end else begin
      list_check.err = ERR_NONE;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Job
  logic                                        active_q;
  logic                                        job_take;
  hot_job_e                                    kind_q;
  logic        [            SAMPLE_W-1:0]      count_q;
  logic                                        clear_q;
  logic                                        end_q;
  logic                                        job_idle;

  // List reads
  logic        [              LINE_W-1:0]      list_line_q;
  logic        [         LIST_LEFT_W-1:0]      list_left_q;
  logic        [         LIST_SLOT_W-1:0]      list_tail_q;
  logic        [       LIST_CREDIT_W-1:0]      list_credit_q;
  logic        [             BURST_W-1:0]      list_burst;
  logic                                        list_go;

  // Row reads
  logic                                        row_valid_q;
  logic        [              LINE_W-1:0]      row_line_q;
  logic        [           ROW_CNT_W-1:0]      row_left_q;
  logic        [              SLOT_W-1:0]      row_slot_q;
  logic        [          HOT_BEAT_W-1:0]      row_beat_q;
  logic        [           ROW_CNT_W-1:0]      row_index_q;
  logic        [             BURST_W-1:0]      row_burst;

  // Control read request and tags
  logic                                        creq_valid_q;
  creq_t                                       creq_q;
  logic                                        creq_load;
  logic                                        issue_go;
  logic                                        issue_row;
  logic        [             BURST_W-1:0]      issue_burst;
  logic        [                TAGS-1:0]      tag_busy_q;
  tag_entry_t  [                TAGS-1:0]      tag_table_q;
  logic        [          CTRL_TAG_W-1:0]      tag_free;
  logic                                        tag_free_any;

  // Response capture
  logic                                        resp_take;
  tag_entry_t                                  resp_entry;
  logic                                        beat_valid_q;
  logic                                        beat_row_q;
  logic        [              SLOT_W-1:0]      beat_slot_q;
  logic        [         LIST_SLOT_W-1:0]      beat_list_slot_q;
  logic        [           ROW_CNT_W-1:0]      beat_index_q;
  logic                                        beat_err_q;
  logic                                        beat_last_q;
  logic                                        beat_row_last;
  logic                                        beat_trailer;

  // Data store write register
  logic                                        data_wr_en_q;
  logic        [          HOT_BEAT_W-1:0]      data_wr_beat_q;
  logic        [          AXI_DATA_W-1:0]      data_wr_data_q;
  logic                                        data_wr_from_read_q;
  // The slot of a data write is for the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [              SLOT_W-1:0]      data_wr_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad beats
  logic                                        pad_go;
  logic        [              SLOT_W-1:0]      pad_slot;

  // List buffer
  logic                                        list_wr_en;
  list_beat_t                                  list_wr_data;
  logic                                        list_rd_en;
  list_beat_t                                  list_rd_data;
  logic        [          LIST_BEATS-1:0]      list_filled_q;
  logic        [         LIST_SLOT_W-1:0]      list_head_q;
  logic                                        list_held_q;
  logic        [        LIST_INDEX_W-1:0]      list_index_q;
  logic        [            SAMPLE_W-1:0]      position_q;
  logic                                        entry_take;
  logic                                        entry_last_of_beat;
  list_entry_t                                 entry_next;

  // Entry pipeline
  ent_state_e                                  ent_state_q;
  list_entry_t                                 ent_q;
  logic        [            SAMPLE_W-1:0]      ent_position_q;
  logic        [               SET_W-1:0]      ent_set_q;
  logic        [               SET_W-1:0]      ent_set;
  logic                                        ent_free;

  // Row geometry of the entry
  logic        [          ROW_SIZE_W-1:0]      geo_offset;
  logic        [          ROW_SIZE_W-1:0]      geo_end;
  logic        [          ROW_SIZE_W-1:0]      geo_trailer;
  logic        [           ROW_CNT_W-1:0]      geo_beats;
  logic        [             BURST_W-1:0]      geo_first_burst;
  logic        [           ROW_CNT_W-1:0]      geo_beats_q;
  logic        [           ROW_CNT_W-1:0]      geo_even_q;
  logic        [                     1:0]      geo_reads_q;
  logic        [           ROW_CNT_W-1:0]      geo_trailer_beat_q;
  logic        [      TRAILER_WORD_W-1:0]      geo_trailer_word_q;

  // Set compare
  logic        [            HOT_WAYS-1:0]      way_equal;
  logic        [            HOT_WAYS-1:0]      way_taken;
  logic        [               WAY_W-1:0]      way_free;
  logic                                        dup_q;
  logic                                        way_free_any_q;
  logic        [               WAY_W-1:0]      way_free_q;
  logic                                        room_q;
  logic        [            HOT_WAYS-1:0]      unpin_match_q;

  // Entry outcome
  logic                                        tag_wr_en_q;
  logic        [               SET_W-1:0]      tag_wr_set_q;
  logic        [               WAY_W-1:0]      tag_wr_way_q;
  hot_tag_t                                    tag_wr_tag_q;
  logic                                        act_want_alloc;
  logic                                        act_stall;
  logic                                        act_done;
  logic                                        act_alloc;
  logic        [            CQ_ERR_W-1:0]      act_code;
  logic        [$clog2(CQ_ERR_KINDS)-1:0]      act_bit;

  // Row slots
  slot_t       [           ROW_SLOTS-1:0]      slot_q;
  logic        [           ROW_SLOTS-1:0][1:0] slot_reads_q;
  logic        [           ROW_SLOTS-1:0]      slot_failed_q;
  logic        [           ROW_SLOTS-1:0]      slot_pad_q;
  logic        [           ROW_SLOTS-1:0]      slot_idle;
  logic        [           ROW_SLOTS-1:0]      slot_done_q;
  logic        [           ROW_SLOTS-1:0]      slot_report;
  logic                                        report_any;
  logic        [              SLOT_W-1:0]      report_slot;
  logic        [              SLOT_W-1:0]      slot_free;
  logic                                        slot_free_any;
  logic        [              FILL_W-1:0]      fill_q;

  // Row completion
  logic                                        done_en_q;
  logic                                        done_ok_q;
  logic        [               SET_W-1:0]      done_set_q;
  logic        [               WAY_W-1:0]      done_way_q;
  logic        [            SAMPLE_W-1:0]      done_position_q;

  // Side write register
  logic                                        side_wr_en_q;
  logic        [               SET_W-1:0]      side_wr_set_q;
  logic        [               WAY_W-1:0]      side_wr_way_q;
  logic        [            HOT_SB_W-1:0]      side_wr_data_q;

  // Job result
  logic        [        CQ_ERR_KINDS-1:0]      errs_q;
  logic        [            CQ_ERR_W-1:0]      first_err_q;
  logic        [            SAMPLE_W-1:0]      first_entry_q;
  logic        [              SAMPLE_W:0]      failed_q;
  logic                                        fail_act;
  logic                                        fail_done;
  logic        [            CQ_ERR_W-1:0]      fail_code;
  logic        [            SAMPLE_W-1:0]      fail_position;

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

  // Issue list reads while the list buffer has room for every beat
  assign list_burst = burst_beats(
      (list_left_q < LIST_LEFT_W'(CTRL_MAX_BEATS)) ? BURST_W'(list_left_q) : BURST_W'(CTRL_MAX_BEATS),
      list_line_q[PAGE_LINE_W-1:0]
  );
  assign list_go = (list_left_q != '0) & (list_credit_q >= LIST_CREDIT_W'(list_burst));

  // Issue row reads ahead of list reads
  assign row_burst = burst_beats(
      (row_left_q < ROW_CNT_W'(CTRL_MAX_BEATS)) ? BURST_W'(row_left_q) : BURST_W'(CTRL_MAX_BEATS),
      row_line_q[PAGE_LINE_W-1:0]
  );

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
  assign issue_row = row_valid_q;
  assign issue_go = creq_load & tag_free_any & (row_valid_q | list_go);
  assign issue_burst = issue_row ? row_burst : list_burst;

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
      creq_q.addr <= {issue_row ? row_line_q : list_line_q, {BEAT_OFFSET_W{1'b0}}};
      creq_q.len  <= AXI_LEN_W'(issue_burst - BURST_W'(1));
    end
  end

  assign creq_valid = creq_valid_q;
  assign creq = creq_q;

  // Start the list at the job's address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_left_q   <= '0;
      list_tail_q   <= '0;
      list_credit_q <= '0;
    end else begin
      if (job_take) begin
        list_left_q <= (job.kind == HOT_JOB_UNPIN_ALL) ? '0 :
            LIST_LEFT_W'(({1'b0, job.count} + (SAMPLE_W + 1)'(LIST_ENTRIES - 1)) >> LIST_INDEX_W);
        list_tail_q <= '0;
      end else if (issue_go && !issue_row) begin
        list_left_q <= list_left_q - LIST_LEFT_W'(list_burst);
        list_tail_q <= list_tail_q + LIST_SLOT_W'(list_burst);
      end
      if (job_take) begin
        list_credit_q <= LIST_CREDIT_W'(LIST_BEATS);
      end else begin
        list_credit_q <= list_credit_q - ((issue_go && !issue_row) ?
            LIST_CREDIT_W'(list_burst) : '0) + LIST_CREDIT_W'(list_rd_en);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      list_line_q <= job.list_addr[ADDR_W-1:BEAT_OFFSET_W];
    end else if (issue_go && !issue_row) begin
      list_line_q <= list_line_q + LINE_W'(list_burst);
    end
  end

  // Mark tags outstanding from the request to their last beat
  assign resp_take  = resp_valid & (resp.requester == CREQ_CMD) & active_q;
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
        tag_table_q[t].slot  <= row_slot_q;
        tag_table_q[t].beat  <= issue_row ? row_beat_q : HOT_BEAT_W'(list_tail_q);
        tag_table_q[t].index <= row_index_q;
      end else if (resp_take && (resp.tag == CTRL_TAG_W'(t))) begin
        tag_table_q[t].beat  <= tag_table_q[t].beat + HOT_BEAT_W'(1);
        tag_table_q[t].index <= tag_table_q[t].index + ROW_CNT_W'(1);
      end
    end
  end

  // Capture each beat with its place. Pad beats take the data write only in
  // cycles without a response beat.
  always_comb begin
    pad_slot = '0;
    for (int s = ROW_SLOTS - 1; s >= 0; s--) begin
      if (slot_pad_q[s]) begin
        pad_slot = SLOT_W'(s);
      end
    end
  end

  assign pad_go = ~resp_take & (|slot_pad_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      data_wr_en_q <= 1'b0;
    end else begin
      beat_valid_q <= resp_take;
      data_wr_en_q <= (resp_take & resp_entry.row) | pad_go;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_take) begin
      beat_row_q       <= resp_entry.row;
      beat_slot_q      <= resp_entry.slot;
      beat_list_slot_q <= resp_entry.beat[LIST_SLOT_W-1:0];
      beat_index_q     <= resp_entry.index;
      beat_err_q       <= resp.err;
      beat_last_q      <= resp.last;
    end
    if (resp_take || pad_go) begin
      data_wr_beat_q      <= resp_take ? resp_entry.beat :
          slot_q[pad_slot].first + HOT_BEAT_W'(slot_q[pad_slot].beats) - HOT_BEAT_W'(1);
      data_wr_data_q <= resp_take ? resp.data : '0;
      data_wr_from_read_q <= resp_take;
      data_wr_slot_q <= resp_take ? resp_entry.slot : pad_slot;
    end
  end

  assign data_wr_en = data_wr_en_q;
  assign data_wr_beat = data_wr_beat_q;
  assign data_wr_data = data_wr_data_q;
  assign data_wr_from_read = data_wr_from_read_q;

  // Check list beats on their way into the list buffer
  always_comb begin
    for (int e = 0; e < LIST_ENTRIES; e++) begin
      list_wr_data[e] = list_check(list_raw_t'(data_wr_data_q[e*128+:128]), beat_err_q);
    end
  end

  assign list_wr_en = beat_valid_q & ~beat_row_q;

  fsh_ram_1r1w #(
      .WIDTH($bits(list_beat_t)),
      .DEPTH(LIST_BEATS)
  ) u_list_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (list_wr_en),
      .wr_addr(beat_list_slot_q),
      .wr_data(list_wr_data),
      .rd_en  (list_rd_en),
      .rd_addr(list_head_q),
      .rd_data(list_rd_data)
  );

  // Hand list entries over in order. The list RAM holds its read data until
  // the next read, so it serves as the beat register.
  assign entry_take = ent_free & list_held_q & (position_q != count_q) & active_q;
  assign entry_last_of_beat = (list_index_q == LIST_INDEX_W'(LIST_ENTRIES - 1)) |
      (position_q + SAMPLE_W'(1) == count_q);
  assign entry_next = list_rd_data[list_index_q];
  assign list_rd_en = list_filled_q[list_head_q] & (~list_held_q | (entry_take & entry_last_of_beat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_filled_q <= '0;
      list_head_q   <= '0;
      list_held_q   <= 1'b0;
      list_index_q  <= '0;
      position_q    <= '0;
    end else begin
      for (int b = 0; b < LIST_BEATS; b++) begin
        if (list_wr_en && (beat_list_slot_q == LIST_SLOT_W'(b))) begin
          list_filled_q[b] <= 1'b1;
        end else if (list_rd_en && (list_head_q == LIST_SLOT_W'(b))) begin
          list_filled_q[b] <= 1'b0;
        end
      end
      if (job_take) begin
        list_head_q  <= '0;
        list_held_q  <= 1'b0;
        list_index_q <= '0;
        position_q   <= '0;
      end else begin
        if (list_rd_en) begin
          list_head_q <= list_head_q + LIST_SLOT_W'(1);
          list_held_q <= 1'b1;
        end else if (entry_take && entry_last_of_beat) begin
          list_held_q <= 1'b0;
        end
        if (entry_take) begin
          list_index_q <= entry_last_of_beat ? '0 : list_index_q + LIST_INDEX_W'(1);
          position_q   <= position_q + SAMPLE_W'(1);
        end
      end
    end
  end

  // Step each entry through read, compare and act
  assign ent_set  = SET_W'(hot_set_fold(entry_next.addr, SET_W));
  assign ent_free = (ent_state_q == ENT_IDLE) | act_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_state_q <= ENT_IDLE;
    end else begin
      case (ent_state_q)
        ENT_IDLE: begin
          if (entry_take) begin
            ent_state_q <= ENT_READ;
          end
        end
        ENT_READ: begin
          if (!side_wr_en_q && !tag_wr_en_q) begin
            ent_state_q <= ENT_COMPARE;
          end
        end
        ENT_COMPARE: ent_state_q <= ENT_ACT;
        ENT_ACT: begin
          if (act_done) begin
            ent_state_q <= entry_take ? ENT_READ : ENT_IDLE;
          end
        end
        default: ent_state_q <= ENT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (entry_take) begin
      ent_q          <= entry_next;
      ent_position_q <= position_q;
      ent_set_q      <= ent_set;
    end
  end

  // Read the set. The tag store takes no read in a cycle with a tag or side
  // write, so a read waits out the previous entry's tag write and the side
  // write of a returning trailer beat.
  assign tag_rd_en = (ent_state_q == ENT_READ) & ~side_wr_en_q & ~tag_wr_en_q &
      (ent_q.err == ERR_NONE);
  assign tag_rd_set = ent_set_q;

  // Size the row while the set is read
  assign geo_offset = ROW_SIZE_W'({ent_q.addr[1:0], 4'b0000});
  assign geo_end = geo_offset + row_bytes(ent_q.fmt, ent_q.dim);
  assign geo_trailer = geo_offset + row_payload_bytes(ent_q.fmt, ent_q.dim);
  assign geo_beats = ROW_CNT_W'((geo_end + ROW_SIZE_W'(BEAT_BYTES - 1)) >> BEAT_OFFSET_W);
  assign geo_first_burst = burst_beats(
      (geo_beats < ROW_CNT_W'(CTRL_MAX_BEATS)) ? BURST_W'(geo_beats) : BURST_W'(CTRL_MAX_BEATS),
      ent_q.addr[PAGE_LINE_W+1:2]
  );

  always_ff @(posedge clk) begin
    if (ent_state_q == ENT_READ) begin
      geo_beats_q        <= geo_beats;
      geo_even_q         <= geo_beats + ROW_CNT_W'(geo_beats[0]);
      geo_reads_q        <= (geo_beats > ROW_CNT_W'(geo_first_burst)) ? 2'd2 : 2'd1;
      geo_trailer_beat_q <= ROW_CNT_W'(geo_trailer >> BEAT_OFFSET_W);
      geo_trailer_word_q <= geo_trailer[BEAT_OFFSET_W-1:3];
    end
  end

  // Compare the ways without parity
  always_comb begin
    for (int w = 0; w < HOT_WAYS; w++) begin
      way_equal[w] = (tag_rd_tag[w].addr == ent_q.addr) && (tag_rd_tag[w].fmt == ent_q.fmt) &&
          (tag_rd_tag[w].dim == ent_q.dim);
      way_taken[w] = tag_rd_valid[w] | tag_rd_busy[w];
    end
    way_free = '0;
    for (int w = HOT_WAYS - 1; w >= 0; w--) begin
      if (!way_taken[w]) begin
        way_free = WAY_W'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ent_state_q == ENT_COMPARE) begin
      dup_q <= |(way_equal & way_taken);
      way_free_any_q <= ~&way_taken;
      way_free_q <= way_free;
      room_q <= ((FILL_W + 1)'(fill_q) + (FILL_W + 1)'(geo_even_q)) <= (FILL_W + 1)'(HOT_BEATS);
      unpin_match_q <= way_equal & tag_rd_valid;
    end
  end

  // Decide the entry. An allocation waits for a free row slot and an idle
  // row issuer.
  always_comb begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      slot_idle[s] = (slot_reads_q[s] == '0) && !slot_pad_q[s] && !slot_done_q[s];
    end
    slot_free = '0;
    for (int s = ROW_SLOTS - 1; s >= 0; s--) begin
      if (slot_idle[s]) begin
        slot_free = SLOT_W'(s);
      end
    end
  end

  assign slot_free_any = |slot_idle;

  assign act_want_alloc = (kind_q == HOT_JOB_PIN) & (ent_q.err == ERR_NONE) & ~dup_q &
      way_free_any_q & room_q;
  assign act_stall = act_want_alloc & (~slot_free_any | row_valid_q);
  assign act_done = (ent_state_q == ENT_ACT) & ~act_stall;
  assign act_alloc = act_done & act_want_alloc;

  always_comb begin
    if (ent_q.err != ERR_NONE) begin
      act_code = CQ_ERR_W'(ent_q.err);
    end else if ((kind_q == HOT_JOB_PIN) && !dup_q && !(way_free_any_q && room_q)) begin
      act_code = CQ_ERR_HOT_FULL;
    end else begin
      act_code = '0;
    end
  end

  assign act_bit = $clog2(CQ_ERR_KINDS)'(act_code - CQ_ERR_W'(1));

  // Write the tag and claim the way from registers, because the tag RAM takes
  // its pins at the falling edge behind the parity tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_en_q <= 1'b0;
    end else begin
      tag_wr_en_q <= act_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (act_alloc) begin
      tag_wr_set_q        <= ent_set_q;
      tag_wr_way_q        <= way_free_q;
      tag_wr_tag_q.addr   <= ent_q.addr;
      tag_wr_tag_q.fmt    <= ent_q.fmt;
      tag_wr_tag_q.dim    <= ent_q.dim;
      tag_wr_tag_q.beat   <= fill_q[HOT_BEAT_W-1:0];
      tag_wr_tag_q.parity <= 1'b0;
    end
  end

  assign tag_wr_en  = tag_wr_en_q;
  assign tag_wr_set = tag_wr_set_q;
  assign tag_wr_way = tag_wr_way_q;
  assign tag_wr_tag = tag_wr_tag_q;
  assign alloc_en   = tag_wr_en_q;
  assign alloc_set  = tag_wr_set_q;
  assign alloc_way  = tag_wr_way_q;

  // Clear matching ways of an unpin entry
  assign unpin_en   = act_done & (kind_q == HOT_JOB_UNPIN) & (ent_q.err == ERR_NONE);
  assign unpin_set  = ent_set_q;
  assign unpin_ways = unpin_match_q;

  // Advance the fill pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (clear_q) begin
      fill_q <= '0;
    end else if (act_alloc) begin
      fill_q <= fill_q + FILL_W'(geo_even_q);
    end
  end

  assign fill = fill_q;

  // Hand the row to the row issuer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else if (act_alloc) begin
      row_valid_q <= 1'b1;
    end else if (issue_go && issue_row && (row_left_q == ROW_CNT_W'(row_burst))) begin
      row_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (act_alloc) begin
      row_line_q  <= ent_q.addr[HOT_TAG_ADDR_W-1:2];
      row_left_q  <= geo_beats_q;
      row_slot_q  <= slot_free;
      row_beat_q  <= fill_q[HOT_BEAT_W-1:0];
      row_index_q <= '0;
    end else if (issue_go && issue_row) begin
      row_line_q  <= row_line_q + LINE_W'(row_burst);
      row_left_q  <= row_left_q - ROW_CNT_W'(row_burst);
      row_beat_q  <= row_beat_q + HOT_BEAT_W'(row_burst);
      row_index_q <= row_index_q + ROW_CNT_W'(row_burst);
    end
  end

  // Track every row slot from allocation to its last beat and pad
  assign beat_row_last = beat_valid_q & beat_row_q & beat_last_q &
      (slot_reads_q[beat_slot_q] == 2'd1);
  assign beat_trailer = beat_valid_q & beat_row_q & slot_q[beat_slot_q].quantized &
      (beat_index_q == slot_q[beat_slot_q].trailer_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_reads_q  <= '0;
      slot_failed_q <= '0;
      slot_pad_q    <= '0;
      slot_done_q   <= '0;
    end else begin
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (act_alloc && (slot_free == SLOT_W'(s))) begin
          slot_reads_q[s]  <= geo_reads_q;
          slot_failed_q[s] <= 1'b0;
          slot_pad_q[s]    <= geo_beats_q[0];
          slot_done_q[s]   <= 1'b0;
        end else begin
          if (beat_row_last && (beat_slot_q == SLOT_W'(s))) begin
            slot_done_q[s] <= 1'b1;
          end else if (report_any && (report_slot == SLOT_W'(s))) begin
            slot_done_q[s] <= 1'b0;
          end
          if (beat_valid_q && beat_row_q && (beat_slot_q == SLOT_W'(s))) begin
            slot_failed_q[s] <= slot_failed_q[s] | beat_err_q;
            if (beat_last_q) begin
              slot_reads_q[s] <= slot_reads_q[s] - 2'd1;
            end
          end
          if (pad_go && (pad_slot == SLOT_W'(s))) begin
            slot_pad_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      if (act_alloc && (slot_free == SLOT_W'(s))) begin
        slot_q[s].set          <= ent_set_q;
        slot_q[s].way          <= way_free_q;
        slot_q[s].position     <= ent_position_q;
        slot_q[s].first        <= fill_q[HOT_BEAT_W-1:0];
        slot_q[s].beats        <= geo_even_q;
        slot_q[s].quantized    <= fmt_quantized(ent_q.fmt);
        slot_q[s].trailer_beat <= geo_trailer_beat_q;
        slot_q[s].trailer_word <= geo_trailer_word_q;
      end
    end
  end

  // Report a row once its last read has returned and its pad beat is
  // written, so that no beat of a valid entry is written afterwards
  always_comb begin
    slot_report = slot_done_q & ~slot_pad_q;
    report_slot = '0;
    for (int s = ROW_SLOTS - 1; s >= 0; s--) begin
      if (slot_report[s]) begin
        report_slot = SLOT_W'(s);
      end
    end
  end

  assign report_any = |slot_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_en_q    <= 1'b0;
      side_wr_en_q <= 1'b0;
    end else begin
      done_en_q    <= report_any;
      side_wr_en_q <= beat_trailer;
    end
  end

  always_ff @(posedge clk) begin
    if (report_any) begin
      done_ok_q       <= ~slot_failed_q[report_slot];
      done_set_q      <= slot_q[report_slot].set;
      done_way_q      <= slot_q[report_slot].way;
      done_position_q <= slot_q[report_slot].position;
    end
    if (beat_trailer) begin
      side_wr_set_q  <= slot_q[beat_slot_q].set;
      side_wr_way_q  <= slot_q[beat_slot_q].way;
      side_wr_data_q <= data_wr_data_q[slot_q[beat_slot_q].trailer_word*HOT_SB_W+:HOT_SB_W];
    end
  end

  assign done_en = done_en_q;
  assign done_ok = done_ok_q;
  assign done_set = done_set_q;
  assign done_way = done_way_q;
  assign side_wr_en = side_wr_en_q;
  assign side_wr_set = side_wr_set_q;
  assign side_wr_way = side_wr_way_q;
  assign side_wr_data = side_wr_data_q;

  // Gather failed entries, keeping the lowest list position first
  assign fail_act = act_done & (act_code != '0);
  assign fail_done = done_en_q & ~done_ok_q;

  always_comb begin
    if (fail_act && (!fail_done || (ent_position_q < done_position_q))) begin
      fail_code     = act_code;
      fail_position = ent_position_q;
    end else begin
      fail_code     = CQ_ERR_W'(ERR_RD);
      fail_position = done_position_q;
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
        errs_q[act_bit] <= 1'b1;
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
  assign job_idle = active_q & ~end_q & ~clear_q & (position_q == count_q) &
      (ent_state_q == ENT_IDLE) & (list_left_q == '0) & ~row_valid_q & ~creq_valid_q &
      (tag_busy_q == '0) & (&slot_idle) & ~beat_valid_q & ~data_wr_en_q & ~done_en_q &
      ~side_wr_en_q & ~tag_wr_en_q;

  assign end_valid = end_q;
  assign free_failed = end_q & (kind_q == HOT_JOB_PIN);
  assign job_end.errs = errs_q;
  assign job_end.first_err = first_err_q;
  assign job_end.first_entry = first_entry_q;
  assign job_end.failed = failed_q;

endmodule
