// Output writer row bursts of a backward job

module fsh_ow_grad
  import fsh_pkg::*;
#(
    localparam int LEN_W = $clog2(WR_BURST_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Row beats of the gradient unit
    input  logic    grad_ow_beat_valid,
    output logic    ow_grad_beat_ready,
    // The first and last flags follow from the beat count
    /* verilator lint_off UNUSEDSIGNAL */
    input  gwbeat_t grad_ow_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Room in the writer
    input logic active,
    input logic w_room,
    input logic burst_room,

    // Burst starting with the accepted beat
    output logic                burst_valid,
    output logic [  ADDR_W-1:0] burst_addr,
    output logic [   LEN_W-1:0] burst_len,
    output logic                burst_row_last,
    output logic [SAMPLE_W-1:0] burst_sample,
    output logic [  FEAT_W-1:0] burst_feature,

    // Accepted beat for the W buffer
    output logic                  w_valid,
    output logic                  w_last,
    output logic [AXI_DATA_W-1:0] w_data,

    // No row partly taken
    output logic row_idle
);

  localparam int PAGE_W = PAGE_BEAT_W + 1;
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;

  // Row and burst position
  logic [ROW_BEATS_W-1:0] row_left_q;
  logic [ROW_BEATS_W-1:0] burst_left_q;
  logic [BEAT_ADDR_W-1:0] next_addr_q;
  logic [SAMPLE_W-1:0] sample_q;
  logic [FEAT_W-1:0] feature_q;

  logic row_start;
  logic burst_start;
  logic beat_fire;
  logic [PAGE_W-1:0] page_left;
  logic [ROW_BEATS_W-1:0] first_beats;
  logic [ROW_BEATS_W-1:0] span;
  logic [ROW_BEATS_W-1:0] row_beats;

  assign row_start   = row_left_q == '0;
  assign burst_start = burst_left_q == '0;
  assign row_idle    = row_start;

  // A burst starts only with room for its address and response record
  assign ow_grad_beat_ready = active && w_room && (!burst_start || burst_room);
  assign beat_fire = grad_ow_beat_valid && ow_grad_beat_ready;

  // Cut the first burst at the 4 KB page. A row is at most 16 beats, so the
  // rest fits in one burst from the page start.
  assign page_left = PAGE_W'(PAGE_BEATS) - PAGE_W'(grad_ow_beat.addr[11:BEAT_OFFSET_W]);
  assign first_beats = (PAGE_W'(grad_ow_beat.beats) > page_left) ? ROW_BEATS_W'(page_left)
                                                                  : grad_ow_beat.beats;
  assign row_beats = row_start ? grad_ow_beat.beats : row_left_q;
  assign span = row_start ? first_beats : row_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_left_q   <= '0;
      burst_left_q <= '0;
    end else if (beat_fire) begin
      row_left_q   <= row_beats - ROW_BEATS_W'(1);
      burst_left_q <= (burst_start ? span : burst_left_q) - ROW_BEATS_W'(1);
    end
  end

  // Keep the second burst's address and the row's sample and feature
  always_ff @(posedge clk) begin
    if (beat_fire && row_start) begin
      next_addr_q <= grad_ow_beat.addr[ADDR_W-1:BEAT_OFFSET_W] + BEAT_ADDR_W'(first_beats);
      sample_q    <= grad_ow_beat.sample;
      feature_q   <= grad_ow_beat.feature;
    end
  end

  assign burst_valid = beat_fire && burst_start;
  assign burst_addr = row_start ? {grad_ow_beat.addr[ADDR_W-1:BEAT_OFFSET_W], BEAT_OFFSET_W'(0)}
                                : {next_addr_q, BEAT_OFFSET_W'(0)};
  assign burst_len = LEN_W'(span - ROW_BEATS_W'(1));
  assign burst_row_last = span == row_beats;
  assign burst_sample = row_start ? grad_ow_beat.sample : sample_q;
  assign burst_feature = row_start ? grad_ow_beat.feature : feature_q;

  assign w_valid = beat_fire;
  assign w_last  = burst_start ? (span == ROW_BEATS_W'(1)) : (burst_left_q == ROW_BEATS_W'(1));
  assign w_data  = grad_ow_beat.data;

endmodule
