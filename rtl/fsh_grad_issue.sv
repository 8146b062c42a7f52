// Gradient word issue

module fsh_grad_issue
  import fsh_pkg::*;
  import fsh_grad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [DIM_W-1:0] dim,

    // Looked-up rows
    input  logic         row_valid,
    output logic         row_ready,
    input  grad_row_op_t row,

    // dY buffer read and slot release
    output logic                    dy_word_rd_en,
    output logic [ GRAD_SLOT_W-1:0] dy_word_rd_slot,
    output logic [GRAD_INDEX_W-1:0] dy_word_rd_index,
    output logic                    slot_release,

    // Word ops, one cycle after issue
    output logic                 op_valid,
    output grad_word_op_t        op,
    output logic          [31:0] op_scalar,

    output logic cnt_stall
);

  logic [GRAD_ROW_WORDS_W-1:0] row_words;
  logic [GRAD_INDEX_W-1:0] index_q;
  logic index_last;
  logic [GRAD_WORD_W-1:0] word;
  logic [GRAD_HAZARD_STAGES-1:0] window_valid_q;
  logic [GRAD_HAZARD_STAGES-1:0] window_half_q;
  logic [GRAD_HAZARD_STAGES-1:0][GRAD_WORD_W-1:0] window_word_q;
  logic [GRAD_HAZARD_STAGES-1:0] window_match;
  logic hazard;
  logic issue;

  assign row_words  = grad_row_words(dim);
  assign index_last = index_q == GRAD_INDEX_W'(row_words - GRAD_ROW_WORDS_W'(1));
  assign word       = row.word + GRAD_WORD_W'(index_q);

  // Hold a read of a word whose sum is not yet written. Every word issued in
  // the last GRAD_HAZARD_STAGES cycles is still in the loop.
  always_comb begin
    for (int stage = 0; stage < GRAD_HAZARD_STAGES; stage++) begin
      window_match[stage] = window_valid_q[stage] && window_half_q[stage] == row.half &&
          window_word_q[stage] == word;
    end
  end

  assign hazard = row_valid && row.words && row.hit && (|window_match);
  assign issue = row_valid && row.words && !hazard;

  // Pop a row after its last word, or at once when it has none
  assign row_ready = !row.words || (!hazard && index_last);
  assign slot_release = row_valid && row_ready && row.release_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (issue) begin
      index_q <= index_last ? '0 : index_q + GRAD_INDEX_W'(1);
    end
  end

  // Track the words in the loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= '0;
    end else begin
      window_valid_q <= {window_valid_q[GRAD_HAZARD_STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    window_half_q <= {window_half_q[GRAD_HAZARD_STAGES-2:0], row.half};
    window_word_q <= {window_word_q[GRAD_HAZARD_STAGES-2:0], word};
  end

  // Read the dY words as they issue
  assign dy_word_rd_en    = issue;
  assign dy_word_rd_slot  = row.slot;
  assign dy_word_rd_index = index_q;

  // Word op register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid  <= 1'b0;
      cnt_stall <= 1'b0;
    end else begin
      op_valid  <= issue;
      cnt_stall <= hazard;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op.half     <= row.half;
      op.hit      <= row.hit;
      op.row_last <= index_last;
      op.index    <= index_q;
      op.word     <= word;
      op.entry    <= row.entry;
      op_scalar   <= row.scalar;
    end
  end

endmodule
