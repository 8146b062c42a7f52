// Hot-row cache fill row tracker

module fsh_hot_fill_rows
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
#(
    parameter  int HOT_SETS = DEFAULT_HOT_SETS,
    parameter  int HOT_WAYS = DEFAULT_HOT_WAYS,
    localparam int SET_W    = $clog2(HOT_SETS),
    localparam int WAY_W    = $clog2(HOT_WAYS)
) (
    input logic clk,
    input logic rst_n,

    output logic idle,

    // Control read responses
    input logic                        resp_take,
    input tag_entry_t                  resp_entry,
    input logic                        resp_err,
    input logic                        resp_last,
    input logic       [AXI_DATA_W-1:0] resp_data,

    // Row allocation
    input  logic                      alloc_valid,
    output logic                      alloc_ready,
    input  logic [         SET_W-1:0] alloc_set,
    input  logic [         WAY_W-1:0] alloc_way,
    input  logic [      SAMPLE_W-1:0] alloc_position,
    input  logic [    HOT_BEAT_W-1:0] alloc_first,
    input  logic [     ROW_CNT_W-1:0] alloc_beats,
    input  logic [     ROW_CNT_W-1:0] alloc_even_beats,
    input  logic [               1:0] alloc_reads,
    input  logic [        LINE_W-1:0] alloc_line,
    input  logic                      alloc_quantized,
    input  logic [     ROW_CNT_W-1:0] alloc_trailer_beat,
    input  logic [TRAILER_WORD_W-1:0] alloc_trailer_word,

    // Row reads
    output logic                  issue_valid,
    output logic [   BURST_W-1:0] issue_burst,
    output logic [    LINE_W-1:0] issue_line,
    output logic [    SLOT_W-1:0] issue_slot,
    output logic [HOT_BEAT_W-1:0] issue_beat,
    output logic [ ROW_CNT_W-1:0] issue_index,
    input  logic                  issue_go,

    // List beats
    output logic                   list_beat_valid,
    output logic [LIST_SLOT_W-1:0] list_beat_slot,
    output logic                   list_beat_err,

    // Data store writes
    output logic                  data_wr_en,
    output logic [HOT_BEAT_W-1:0] data_wr_beat,
    output logic [AXI_DATA_W-1:0] data_wr_data,
    output logic                  data_wr_from_read,

    // Side writes
    output logic                side_wr_en,
    output logic [   SET_W-1:0] side_wr_set,
    output logic [   WAY_W-1:0] side_wr_way,
    output logic [HOT_SB_W-1:0] side_wr_data,

    // Row completion
    output logic                done_en,
    output logic                done_ok,
    output logic [   SET_W-1:0] done_set,
    output logic [   WAY_W-1:0] done_way,
    output logic [SAMPLE_W-1:0] done_position
);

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

  // Row reads
  logic                         row_valid_q;
  logic  [     LINE_W-1:0]      row_line_q;
  logic  [  ROW_CNT_W-1:0]      row_left_q;
  logic  [     SLOT_W-1:0]      row_slot_q;
  logic  [ HOT_BEAT_W-1:0]      row_beat_q;
  logic  [  ROW_CNT_W-1:0]      row_index_q;
  logic  [    BURST_W-1:0]      row_burst;

  // Response capture
  logic                         beat_valid_q;
  logic                         beat_row_q;
  logic  [     SLOT_W-1:0]      beat_slot_q;
  logic  [LIST_SLOT_W-1:0]      beat_list_slot_q;
  logic  [  ROW_CNT_W-1:0]      beat_index_q;
  logic                         beat_err_q;
  logic                         beat_last_q;
  logic                         beat_row_last;
  logic                         beat_trailer;

  // Data store write register
  logic                         data_wr_en_q;
  logic  [ HOT_BEAT_W-1:0]      data_wr_beat_q;
  logic  [ AXI_DATA_W-1:0]      data_wr_data_q;
  logic                         data_wr_from_read_q;
  // The slot of a data write is for the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [     SLOT_W-1:0]      data_wr_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad beats
  logic                         pad_go;
  logic  [     SLOT_W-1:0]      pad_slot;

  // Row slots
  slot_t [  ROW_SLOTS-1:0]      slot_q;
  logic  [  ROW_SLOTS-1:0][1:0] slot_reads_q;
  logic  [  ROW_SLOTS-1:0]      slot_failed_q;
  logic  [  ROW_SLOTS-1:0]      slot_pad_q;
  logic  [  ROW_SLOTS-1:0]      slot_idle;
  logic  [  ROW_SLOTS-1:0]      slot_done_q;
  logic  [  ROW_SLOTS-1:0]      slot_report;
  logic                         report_any;
  logic  [     SLOT_W-1:0]      report_slot;
  logic  [     SLOT_W-1:0]      slot_free;
  logic                         slot_free_any;

  // Row completion and side write registers
  logic                         done_en_q;
  logic                         done_ok_q;
  logic  [      SET_W-1:0]      done_set_q;
  logic  [      WAY_W-1:0]      done_way_q;
  logic  [   SAMPLE_W-1:0]      done_position_q;
  logic                         side_wr_en_q;
  logic  [      SET_W-1:0]      side_wr_set_q;
  logic  [      WAY_W-1:0]      side_wr_way_q;
  logic  [   HOT_SB_W-1:0]      side_wr_data_q;

  // Take a row while a slot is free and the row issuer is idle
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
  assign alloc_ready = slot_free_any & ~row_valid_q;

  // Issue the row's reads
  assign row_burst = burst_beats(
      (row_left_q < ROW_CNT_W'(CTRL_MAX_BEATS)) ? BURST_W'(row_left_q) : BURST_W'(CTRL_MAX_BEATS),
      row_line_q[PAGE_LINE_W-1:0]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else if (alloc_valid) begin
      row_valid_q <= 1'b1;
    end else if (issue_go && (row_left_q == ROW_CNT_W'(row_burst))) begin
      row_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      row_line_q  <= alloc_line;
      row_left_q  <= alloc_beats;
      row_slot_q  <= slot_free;
      row_beat_q  <= alloc_first;
      row_index_q <= '0;
    end else if (issue_go) begin
      row_line_q  <= row_line_q + LINE_W'(row_burst);
      row_left_q  <= row_left_q - ROW_CNT_W'(row_burst);
      row_beat_q  <= row_beat_q + HOT_BEAT_W'(row_burst);
      row_index_q <= row_index_q + ROW_CNT_W'(row_burst);
    end
  end

  assign issue_valid = row_valid_q;
  assign issue_burst = row_burst;
  assign issue_line  = row_line_q;
  assign issue_slot  = row_slot_q;
  assign issue_beat  = row_beat_q;
  assign issue_index = row_index_q;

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
      beat_err_q       <= resp_err;
      beat_last_q      <= resp_last;
    end
    if (resp_take || pad_go) begin
      data_wr_beat_q      <= resp_take ? resp_entry.beat :
          slot_q[pad_slot].first + HOT_BEAT_W'(slot_q[pad_slot].beats) - HOT_BEAT_W'(1);
      data_wr_data_q <= resp_take ? resp_data : '0;
      data_wr_from_read_q <= resp_take;
      data_wr_slot_q <= resp_take ? resp_entry.slot : pad_slot;
    end
  end

  assign data_wr_en = data_wr_en_q;
  assign data_wr_beat = data_wr_beat_q;
  assign data_wr_data = data_wr_data_q;
  assign data_wr_from_read = data_wr_from_read_q;

  assign list_beat_valid = beat_valid_q & ~beat_row_q;
  assign list_beat_slot = beat_list_slot_q;
  assign list_beat_err = beat_err_q;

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
        if (alloc_valid && (slot_free == SLOT_W'(s))) begin
          slot_reads_q[s]  <= alloc_reads;
          slot_failed_q[s] <= 1'b0;
          slot_pad_q[s]    <= alloc_beats[0];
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
      if (alloc_valid && (slot_free == SLOT_W'(s))) begin
        slot_q[s].set          <= alloc_set;
        slot_q[s].way          <= alloc_way;
        slot_q[s].position     <= alloc_position;
        slot_q[s].first        <= alloc_first;
        slot_q[s].beats        <= alloc_even_beats;
        slot_q[s].quantized    <= alloc_quantized;
        slot_q[s].trailer_beat <= alloc_trailer_beat;
        slot_q[s].trailer_word <= alloc_trailer_word;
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
  assign done_position = done_position_q;
  assign side_wr_en = side_wr_en_q;
  assign side_wr_set = side_wr_set_q;
  assign side_wr_way = side_wr_way_q;
  assign side_wr_data = side_wr_data_q;

  // Idle once every row is read, padded and reported
  assign idle = ~row_valid_q & (&slot_idle) & ~beat_valid_q & ~data_wr_en_q & ~done_en_q &
      ~side_wr_en_q;

endmodule
