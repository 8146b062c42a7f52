// Iterative bag reciprocal

module fsh_idx_recip (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start_valid,
    output logic        start_ready,
    input  logic [31:0] start_len,
    output logic        done_valid,
    input  logic        done_ready,
    output logic [31:0] done_recip
);

  localparam int LEN_W = 32;
  localparam int SHIFT_W = 5;
  localparam int QUOTIENT_W = 27;
  localparam int COUNT_W = 5;
  localparam int REM_W = LEN_W + 1;
  localparam int EXP_W = 8;
  localparam int MANT_W = 23;

  // Exponent of 1/L is 126 - msb(L) = 95 + leading zeros, one more for powers of two
  localparam logic [EXP_W-1:0] EXP_BASE = 8'd95;

  typedef enum logic [2:0] {
    RECIP_IDLE  = 3'd0,
    RECIP_COUNT = 3'd1,
    RECIP_SHIFT = 3'd2,
    RECIP_ITER  = 3'd3,
    RECIP_ROUND = 3'd4,
    RECIP_DONE  = 3'd5
  } recip_state_e;

  recip_state_e                  recip_state_q;
  logic         [   COUNT_W-1:0] recip_count_q;
  logic         [     LEN_W-1:0] recip_len_q;
  logic         [   SHIFT_W-1:0] recip_zeros_q;
  logic         [     LEN_W-1:0] recip_divisor_q;
  logic         [     REM_W-1:0] recip_rem_q;
  logic         [QUOTIENT_W-1:0] recip_quot_q;
  logic         [          31:0] recip_value_q;

  logic         [   SHIFT_W-1:0] len_zeros;
  logic         [       REM_W:0] rem_diff;
  logic                          rem_take;
  logic         [     REM_W-1:0] rem_kept;
  logic         [    MANT_W-1:0] round_mant;
  logic                          round_bit;
  logic                          round_sticky;
  logic                          round_up;
  logic         [          31:0] round_value;

  // Count leading zeros
  always_comb begin
    len_zeros = '0;
    for (int i = 0; i < LEN_W; i++) begin
      if (recip_len_q[i]) begin
        len_zeros = SHIFT_W'(LEN_W - 1 - i);
      end
    end
  end

  // One restoring step
  assign rem_diff = {1'b0, recip_rem_q} - {2'b00, recip_divisor_q};
  assign rem_take = ~rem_diff[REM_W];
  assign rem_kept = rem_take ? rem_diff[REM_W-1:0] : recip_rem_q;

  // Round to nearest even
  assign round_mant = recip_quot_q[QUOTIENT_W-3:2];
  assign round_bit = recip_quot_q[1];
  assign round_sticky = recip_quot_q[0] | (recip_rem_q != '0);
  assign round_up = round_bit & (round_sticky | round_mant[0]);

  always_comb begin
    if (recip_quot_q[QUOTIENT_W-1]) begin
      round_value = {1'b0, EXP_BASE + EXP_W'(recip_zeros_q) + EXP_W'(1), {MANT_W{1'b0}}};
    end else begin
      round_value = {1'b0, EXP_BASE + EXP_W'(recip_zeros_q), round_mant} + 32'(round_up);
    end
  end

  // Sequence the division
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_state_q <= RECIP_IDLE;
      recip_count_q <= '0;
    end else begin
      case (recip_state_q)
        RECIP_IDLE: begin
          if (start_valid) begin
            recip_state_q <= RECIP_COUNT;
          end
        end
        RECIP_COUNT: begin
          recip_state_q <= RECIP_SHIFT;
        end
        RECIP_SHIFT: begin
          recip_state_q <= RECIP_ITER;
          recip_count_q <= COUNT_W'(QUOTIENT_W - 1);
        end
        RECIP_ITER: begin
          recip_count_q <= recip_count_q - COUNT_W'(1);
          if (recip_count_q == '0) begin
            recip_state_q <= RECIP_ROUND;
          end
        end
        RECIP_ROUND: begin
          recip_state_q <= RECIP_DONE;
        end
        RECIP_DONE: begin
          if (done_ready) begin
            recip_state_q <= RECIP_IDLE;
          end
        end
        default: begin
          recip_state_q <= RECIP_IDLE;
        end
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if ((recip_state_q == RECIP_IDLE) && start_valid) begin
      recip_len_q <= start_len;
    end
    if (recip_state_q == RECIP_COUNT) begin
      recip_zeros_q <= len_zeros;
    end

    // Start from 2^31 against the divisor normalized to [2^31, 2^32)
    if (recip_state_q == RECIP_SHIFT) begin
      recip_divisor_q <= recip_len_q << recip_zeros_q;
      recip_rem_q     <= REM_W'(1) << (LEN_W - 1);
      recip_quot_q    <= '0;
    end
    if (recip_state_q == RECIP_ITER) begin
      recip_quot_q <= {recip_quot_q[QUOTIENT_W-2:0], rem_take};
      recip_rem_q  <= (recip_count_q == '0) ? rem_kept : {rem_kept[REM_W-2:0], 1'b0};
    end
    if (recip_state_q == RECIP_ROUND) begin
      recip_value_q <= round_value;
    end
  end

  assign start_ready = (recip_state_q == RECIP_IDLE);
  assign done_valid  = (recip_state_q == RECIP_DONE);
  assign done_recip  = recip_value_q;

endmodule
