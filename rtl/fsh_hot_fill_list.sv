// Hot-row cache fill list reader

module fsh_hot_fill_list
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
#(
    parameter int D_MAX = DEFAULT_D_MAX
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic                   job_take,
    input hotjob_t                job,
    input logic                   active,
    input logic    [SAMPLE_W-1:0] count,

    // List reads
    output logic                   issue_valid,
    output logic [    BURST_W-1:0] issue_burst,
    output logic [     LINE_W-1:0] issue_line,
    output logic [LIST_SLOT_W-1:0] issue_slot,
    input  logic                   issue_go,
    output logic                   issue_done,

    // List beats
    input logic                   beat_valid,
    input logic [LIST_SLOT_W-1:0] beat_slot,
    input logic                   beat_err,
    input logic [ AXI_DATA_W-1:0] beat_data,

    // Entries in list order
    output logic                       entry_valid,
    input  logic                       entry_ready,
    output list_entry_t                entry,
    output logic        [SAMPLE_W-1:0] entry_position
);

  localparam int LIST_CREDIT_W = LIST_SLOT_W + 1;
  localparam int LIST_LEFT_W = SAMPLE_W - LIST_INDEX_W + 1;
  localparam int DIM_SHIFT = $clog2(DIM_STEP);

  // List entry as it arrives, byte 0 in the low bits
  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [15:0] dim;
    logic [7:0]  reserved;
    logic [7:0]  format;
    logic [63:0] addr;
  } list_raw_t;

  typedef list_entry_t [LIST_ENTRIES-1:0] list_beat_t;

  // Check one list entry. A failed list beat reports RD_ERR whatever its
  // entries hold.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic list_entry_t list_check(list_raw_t raw, logic failed);
    logic bad;
    bad = (raw.addr[3:0] != '0) || (raw.addr[63:ADDR_W] != '0) ||
        (raw.format > 8'(FMT_FP8_E5M2)) || (raw.dim[DIM_SHIFT-1:0] != '0) ||
        (raw.dim < 16'(DIM_STEP)) || (raw.dim > 16'(D_MAX));
    list_check.addr = raw.addr[ADDR_W-1:4];
    list_check.fmt = fmt_e'(raw.format[2:0]);
    list_check.dim = DIM_W'(raw.dim[DIM_SHIFT+:DIM_W+1] - (DIM_W + 1)'(1));
    if (failed) begin
      list_check.err = ERR_RD;
    end else if (bad) begin
      list_check.err = ERR_DESC_INVALID;
    end else begin
      list_check.err = ERR_NONE;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // List reads
  logic       [       LINE_W-1:0] list_line_q;
  logic       [  LIST_LEFT_W-1:0] list_left_q;
  logic       [  LIST_SLOT_W-1:0] list_tail_q;
  logic       [LIST_CREDIT_W-1:0] list_credit_q;
  logic       [      BURST_W-1:0] list_burst;

  // List buffer
  logic                           list_wr_en;
  list_beat_t                     list_wr_data;
  logic                           list_rd_en;
  list_beat_t                     list_rd_data;
  logic       [   LIST_BEATS-1:0] list_filled_q;
  logic       [  LIST_SLOT_W-1:0] list_head_q;
  logic                           list_held_q;
  logic       [ LIST_INDEX_W-1:0] list_index_q;
  logic       [     SAMPLE_W-1:0] position_q;
  logic                           entry_take;
  logic                           entry_last_of_beat;

  // Issue list reads while the list buffer has room for every beat
  assign list_burst = burst_beats(
      (list_left_q < LIST_LEFT_W'(CTRL_MAX_BEATS)) ? BURST_W'(list_left_q) : BURST_W'(CTRL_MAX_BEATS),
      list_line_q[PAGE_LINE_W-1:0]
  );

  assign issue_valid = (list_left_q != '0) & (list_credit_q >= LIST_CREDIT_W'(list_burst));
  assign issue_burst = list_burst;
  assign issue_line = list_line_q;
  assign issue_slot = list_tail_q;
  assign issue_done = (list_left_q == '0);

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
      end else if (issue_go) begin
        list_left_q <= list_left_q - LIST_LEFT_W'(list_burst);
        list_tail_q <= list_tail_q + LIST_SLOT_W'(list_burst);
      end
      if (job_take) begin
        list_credit_q <= LIST_CREDIT_W'(LIST_BEATS);
      end else begin
        list_credit_q <= list_credit_q - (issue_go ? LIST_CREDIT_W'(list_burst) : '0) +
            LIST_CREDIT_W'(list_rd_en);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      list_line_q <= job.list_addr[ADDR_W-1:BEAT_OFFSET_W];
    end else if (issue_go) begin
      list_line_q <= list_line_q + LINE_W'(list_burst);
    end
  end

  // Check list beats on their way into the list buffer
  always_comb begin
    for (int e = 0; e < LIST_ENTRIES; e++) begin
      list_wr_data[e] = list_check(list_raw_t'(beat_data[e*128+:128]), beat_err);
    end
  end

  assign list_wr_en = beat_valid;

  fsh_ram_1r1w #(
      .WIDTH($bits(list_beat_t)),
      .DEPTH(LIST_BEATS)
  ) u_list_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (list_wr_en),
      .wr_addr(beat_slot),
      .wr_data(list_wr_data),
      .rd_en  (list_rd_en),
      .rd_addr(list_head_q),
      .rd_data(list_rd_data)
  );

  // Hand list entries over in order. The list RAM holds its read data until
  // the next read, so it serves as the beat register.
  assign entry_valid = list_held_q & (position_q != count) & active;
  assign entry_take = entry_valid & entry_ready;
  assign entry_last_of_beat = (list_index_q == LIST_INDEX_W'(LIST_ENTRIES - 1)) |
      (position_q + SAMPLE_W'(1) == count);
  assign entry = list_rd_data[list_index_q];
  assign entry_position = position_q;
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
        if (list_wr_en && (beat_slot == LIST_SLOT_W'(b))) begin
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

endmodule
