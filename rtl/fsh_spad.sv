// Pooled-vector scratchpad

module fsh_spad
  import fsh_pkg::*;
  import fsh_secded_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX = DEFAULT_D_MAX,
    parameter int F_MAX = DEFAULT_F_MAX,
    parameter int LANES = POOL_LANES,
    localparam int CHUNK_IDX_W = ((D_MAX * ARRAY_N + 63) / 64 > 1) ? $clog2(
        (D_MAX * ARRAY_N + 63) / 64
    ) : 1
) (
    input logic clk,
    input logic rst_n,

    // Pooled vectors
    input  logic  pool_spad_valid,
    output logic  spad_pool_ready,
    input  pvec_t pool_spad_vec,

    // Slot counts
    output logic [SERIAL_W-1:0] spad_rob_granted,
    output logic [SERIAL_W-1:0] spad_rob_written,

    // Sample start
    output logic    spad_ia_start_valid,
    output sample_t spad_ia_start,
    input  logic    ia_spad_start_ready,
    input  logic    flat_spad_slot_free,

    // Operand reads
    input  logic                     ia_spad_rd_valid,
    input  logic                     ia_spad_rd_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // The group's first feature is a multiple of ARRAY_N
    input  logic [       FEAT_W-1:0] ia_spad_rd_feature,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  CHUNK_IDX_W-1:0] ia_spad_rd_chunk,
    input  logic [      ARRAY_N-1:0] ia_spad_rd_mask,
    output logic                     spad_ia_rd_valid,
    output logic [POOL_LANES*16-1:0] spad_ia_rd_data,
    output logic [      ARRAY_N-1:0] spad_ia_rd_ue,

    // Slot release, in start order
    input logic ia_spad_release,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic ia_spad_release_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // ECC injection and counters
    input  logic        cmd_spad_inject_arm,
    input  logic        cmd_spad_inject_two,
    input  logic [ 6:0] cmd_spad_inject_bit0,
    input  logic [ 6:0] cmd_spad_inject_bit1,
    output logic        spad_cmd_inject_done,
    output logic [31:0] spad_cmd_ecc_corrected,
    output logic [31:0] spad_cmd_ecc_uncorrected,
    input  logic [ 1:0] cmd_spad_ecc_clear
);

  localparam int SLOTS = 2;
  localparam int WORD_STRIDE = POOL_LANES / ARRAY_N * 16;
  localparam int WORD_ELEMS = LANES / ARRAY_N;
  localparam int WORD_DATA_W = WORD_ELEMS * 16;
  localparam int CODEWORDS = WORD_DATA_W / SECDED_DATA_W;
  localparam int CODEWORD_W = SECDED_DATA_W + SECDED_CHECK_W;
  localparam int WORD_W = CODEWORDS * CODEWORD_W;
  localparam int READ_CODEWORDS = ARRAY_N * CODEWORDS;
  localparam int COUNT_W = $clog2(READ_CODEWORDS + 1);
  localparam int FEAT_CHUNKS = (D_MAX + POOL_LANES - 1) / POOL_LANES;
  localparam int DEPTH = F_MAX * FEAT_CHUNKS;
  localparam int RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LANE_W = $clog2(ARRAY_N);
  localparam int FEAT_IDX_W = $clog2(F_MAX);
  localparam int ECC_W = 32;

  if (!(ARRAY_N inside {2, 8, 16})) begin : g_array_check
    $error("fsh_spad: ARRAY_N %0d is not supported", ARRAY_N);
  end

  // A reduced build keeps the first LANES / ARRAY_N elements of every word
  if (LANES > POOL_LANES || LANES % (ARRAY_N * 4) != 0) begin : g_lanes_check
    $error(
        "fsh_spad: LANES %0d must be a multiple of %0d up to %0d", LANES, ARRAY_N * 4, POOL_LANES
    );
  end

  typedef logic [WORD_DATA_W-1:0] word_data_t;
  typedef logic [WORD_W-1:0] word_t;

  // Write stage, one cycle ahead of the RAM write
  typedef struct packed {
    logic                  slot;
    logic [ARRAY_N-1:0]    flip_bank;
    logic [CODEWORD_W-1:0] flip;
  } wr_ctl_t;

  // Read request in the RAM cycle
  typedef struct packed {
    logic               slot;
    logic [LANE_W-1:0]  word;
    logic [ARRAY_N-1:0] mask;
  } rd_ctl_t;

  // Fold one vector chunk into a sample summary
  function automatic sstat_t stat_merge(sstat_t stat, logic [FEAT_W-1:0] feature, err_e err,
                                        logic poisoned);
    sstat_t merged;
    merged = sstat_add_err(stat, feature, err);
    if (poisoned) begin
      merged.poisoned = stat.poisoned + FEAT_CNT_W'(1);
    end
    return merged;
  endfunction

  // Start gate

  logic spad_live_q;
  logic [SLOTS-1:0][FEAT_CNT_W-1:0] slot_done_q;
  logic [SLOTS-1:0] slot_final_q;
  sstat_t slot_stat_q[SLOTS];
  logic [SLOTS-1:0][F_MAX-1:0] slot_poison_q;
  logic wr_slot;
  logic [FEAT_IDX_W-1:0] wr_feature;
  logic wr_completing;
  logic wr_accept;
  logic wr_poisoned;
  logic gate_open;
  logic start_fire;
  sstat_t wr_stat;

  assign wr_slot = pool_spad_vec.meta.serial[0];
  assign wr_feature = pool_spad_vec.feature[FEAT_IDX_W-1:0];
  assign wr_completing = pool_spad_vec.last_chunk && slot_final_q[wr_slot];
  assign gate_open = ia_spad_start_ready && flat_spad_slot_free;

  // The completion test reads one flop per slot to keep the ready a few gates
  // deep, because the pooling unit fans it out as its pipeline enable.
  assign spad_pool_ready = spad_live_q && (!wr_completing || gate_open);
  assign wr_accept = pool_spad_valid && spad_pool_ready;
  assign start_fire = wr_accept && wr_completing;

  // Count a vector as poisoned when any of its chunks was. A cache double
  // error poisons only the chunk that read it, after earlier chunks may have
  // been written.
  assign wr_poisoned = pool_spad_vec.poison || slot_poison_q[wr_slot][wr_feature];
  assign wr_stat = stat_merge(
      slot_stat_q[wr_slot],
      pool_spad_vec.feature,
      pool_spad_vec.err,
      wr_poisoned && pool_spad_vec.last_chunk
  );

  assign spad_ia_start_valid = start_fire;
  assign spad_ia_start.meta = pool_spad_vec.meta;
  assign spad_ia_start.stat = wr_stat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_live_q <= 1'b0;
    end else begin
      spad_live_q <= 1'b1;
    end
  end

  // Track the vectors of each slot's sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q  <= '0;
      slot_final_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_stat_q[slot] <= '0;
      end
    end else if (wr_accept) begin
      if (start_fire) begin
        slot_done_q[wr_slot]  <= '0;
        slot_final_q[wr_slot] <= 1'b0;
        slot_stat_q[wr_slot]  <= '0;
      end else begin
        slot_stat_q[wr_slot] <= wr_stat;
        if (pool_spad_vec.last_chunk) begin
          slot_done_q[wr_slot] <= slot_done_q[wr_slot] + FEAT_CNT_W'(1);
          slot_final_q[wr_slot] <=
              slot_done_q[wr_slot] + FEAT_CNT_W'(1) == FEAT_CNT_W'(pool_spad_vec.meta.last_feature);
        end
      end
    end
  end

  // Hold the poison of vectors whose last chunk is still to come
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_poison_q <= '0;
    end else if (wr_accept) begin
      slot_poison_q[wr_slot][wr_feature] <= wr_poisoned && !pool_spad_vec.last_chunk;
    end
  end

  // Count granted and written samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_rob_granted <= SERIAL_W'(SLOTS);
      spad_rob_written <= '0;
    end else begin
      if (ia_spad_release) begin
        spad_rob_granted <= spad_rob_granted + SERIAL_W'(1);
      end
      if (start_fire) begin
        spad_rob_written <= spad_rob_written + SERIAL_W'(1);
      end
    end
  end

  // Write path

  logic [ARRAY_N-1:0][LANE_W-1:0] wr_word_index;
  word_data_t wr_bank_data[ARRAY_N];
  logic [RAM_ADDR_W-1:0] wr_addr;
  logic [CODEWORD_W-1:0] wr_flip;
  logic wr_inject;
  // The RAM banks use their own copies of the write valid and slot. These
  // two are kept for the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic wr_valid_s1;
  wr_ctl_t wr_ctl_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  word_data_t wr_data_s1[ARRAY_N];
  word_t wr_word[ARRAY_N];

  // Rotate the chunk words onto their banks
  always_comb begin
    for (int bank = 0; bank < ARRAY_N; bank++) begin
      wr_word_index[bank] = LANE_W'(bank) - pool_spad_vec.feature[LANE_W-1:0];
      wr_bank_data[bank]  = pool_spad_vec.data[wr_word_index[bank]*WORD_STRIDE+:WORD_DATA_W];
    end
  end

  assign wr_addr = RAM_ADDR_W'(int'(pool_spad_vec.feature) * FEAT_CHUNKS +
                               int'(pool_spad_vec.chunk));

  // Take the armed flip with the next accepted chunk
  assign wr_inject = wr_accept && cmd_spad_inject_arm;
  assign spad_cmd_inject_done = wr_inject;

  // Positions 72 and above shift out and flip nothing
  always_comb begin
    wr_flip = CODEWORD_W'(1) << cmd_spad_inject_bit0;
    if (cmd_spad_inject_two) begin
      wr_flip |= CODEWORD_W'(1) << cmd_spad_inject_bit1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
    end else begin
      wr_valid_s1 <= wr_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (pool_spad_valid) begin
      wr_ctl_s1.slot <= wr_slot;
      wr_ctl_s1.flip_bank <= wr_inject ? ARRAY_N'(1) << pool_spad_vec.feature[LANE_W-1:0] : '0;
      wr_ctl_s1.flip <= wr_flip;
      for (int bank = 0; bank < ARRAY_N; bank++) begin
        wr_data_s1[bank] <= wr_bank_data[bank];
      end
    end
  end

  // Encode and apply the flip to codeword 0 of word 0
  for (genvar bank = 0; bank < ARRAY_N; bank++) begin : g_enc
    for (genvar cw = 0; cw < CODEWORDS; cw++) begin : g_cw
      logic [SECDED_CHECK_W-1:0] check;

      fsh_secded_enc u_enc (
          .data (wr_data_s1[bank][cw*SECDED_DATA_W+:SECDED_DATA_W]),
          .check(check)
      );

      if (cw == 0) begin : g_flip
        assign wr_word[bank][0+:CODEWORD_W] =
            {check, wr_data_s1[bank][0+:SECDED_DATA_W]} ^
            (wr_ctl_s1.flip & {CODEWORD_W{wr_ctl_s1.flip_bank[bank]}});
      end else begin : g_plain
        assign wr_word[bank][cw*CODEWORD_W+:CODEWORD_W] = {
          check, wr_data_s1[bank][cw*SECDED_DATA_W+:SECDED_DATA_W]
        };
      end
    end
  end

  // Read request

  logic [CHUNK_IDX_W+LANE_W-1:0] rd_chunk_wide;
  logic [LANE_W-1:0] rd_word;
  logic [CHUNK_IDX_W-1:0] rd_chunk;
  logic [ARRAY_N-1:0][LANE_W-1:0] rd_lane;
  logic [ARRAY_N-1:0][RAM_ADDR_W-1:0] rd_addr;
  logic [ARRAY_N-1:0] rd_bank_en;

  assign rd_chunk_wide = (CHUNK_IDX_W + LANE_W)'(ia_spad_rd_chunk);
  assign rd_word = rd_chunk_wide[LANE_W-1:0];
  assign rd_chunk = CHUNK_IDX_W'(rd_chunk_wide >> LANE_W);

  // Map every bank to the lane it serves
  always_comb begin
    for (int bank = 0; bank < ARRAY_N; bank++) begin
      rd_lane[bank] = LANE_W'(bank) - rd_word;
      rd_addr[bank] = RAM_ADDR_W'(int'({ia_spad_rd_feature[FEAT_W-1:LANE_W], rd_lane[bank]}) *
                              FEAT_CHUNKS + int'(rd_chunk));
      rd_bank_en[bank] = ia_spad_rd_valid && ia_spad_rd_mask[rd_lane[bank]];
    end
  end

  // RAM banks

  word_t ram_rdata[SLOTS][ARRAY_N];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic rd_here;

    assign rd_here = ia_spad_rd_slot == 1'(slot);

    for (genvar bank = 0; bank < ARRAY_N; bank++) begin : g_bank
      logic wr_here_s1;
      logic [RAM_ADDR_W-1:0] wr_addr_s1;

      // Register the write select and address in every bank of the slot, so
      // each flop drives the pins of one bank's macros only. The keep stops
      // Yosys from merging the identical copies back into one flop.
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_here_s1 <= 1'b0;
        end else begin
          wr_here_s1 <= wr_accept && wr_slot == 1'(slot);
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        if (pool_spad_valid) begin
          wr_addr_s1 <= wr_addr;
        end
      end

      // A write and a read never meet in one slot, and the write wins if
      // they do. The checker flags it.
      fsh_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_here_s1 || (rd_here && rd_bank_en[bank])),
          .we   (wr_here_s1),
          .addr (wr_here_s1 ? wr_addr_s1 : rd_addr[bank]),
          .wdata(wr_word[bank]),
          .rdata(ram_rdata[slot][bank])
      );
    end
  end

  // Read pipeline

  logic rd_valid_s1;
  rd_ctl_t rd_ctl_s1;
  logic rd_valid_s2;
  logic [ARRAY_N-1:0] rd_mask_s2;
  word_t rd_word_s2[ARRAY_N];
  logic rd_valid_s3;
  logic [ARRAY_N-1:0] rd_mask_s3;
  word_data_t rd_data_s3[ARRAY_N];
  logic [ARRAY_N-1:0][CODEWORDS-1:0] rd_single_s3;
  logic [ARRAY_N-1:0][CODEWORDS-1:0] rd_double_s3;
  word_data_t dec_data[ARRAY_N];
  logic [ARRAY_N-1:0][CODEWORDS-1:0] dec_single;
  logic [ARRAY_N-1:0][CODEWORDS-1:0] dec_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      rd_valid_s3 <= 1'b0;
    end else begin
      rd_valid_s1 <= ia_spad_rd_valid;
      rd_valid_s2 <= rd_valid_s1;
      rd_valid_s3 <= rd_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (ia_spad_rd_valid) begin
      rd_ctl_s1.slot <= ia_spad_rd_slot;
      rd_ctl_s1.word <= rd_word;
      rd_ctl_s1.mask <= ia_spad_rd_mask;
    end
  end

  // Select the slot and rotate banks into lanes
  always_ff @(posedge clk) begin
    if (rd_valid_s1) begin
      rd_mask_s2 <= rd_ctl_s1.mask;
      for (int lane = 0; lane < ARRAY_N; lane++) begin
        rd_word_s2[lane] <= ram_rdata[rd_ctl_s1.slot][LANE_W'(lane)+rd_ctl_s1.word];
      end
    end
  end

  // Correct and classify every codeword
  for (genvar lane = 0; lane < ARRAY_N; lane++) begin : g_dec
    for (genvar cw = 0; cw < CODEWORDS; cw++) begin : g_cw
      fsh_secded_dec u_dec (
          .data_in   (rd_word_s2[lane][cw*CODEWORD_W+:SECDED_DATA_W]),
          .check_in  (rd_word_s2[lane][cw*CODEWORD_W+SECDED_DATA_W+:SECDED_CHECK_W]),
          .data_out  (dec_data[lane][cw*SECDED_DATA_W+:SECDED_DATA_W]),
          .err_single(dec_single[lane][cw]),
          .err_double(dec_double[lane][cw])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s2) begin
      rd_mask_s3   <= rd_mask_s2;
      rd_single_s3 <= dec_single;
      rd_double_s3 <= dec_double;
      for (int lane = 0; lane < ARRAY_N; lane++) begin
        rd_data_s3[lane] <= dec_data[lane];
      end
    end
  end

  // Substitute NaN for uncorrectable lanes and zero for unread ones
  logic [ARRAY_N-1:0] out_ue;
  logic [POOL_LANES*16-1:0] out_data;

  always_comb begin
    out_data = '0;
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      out_ue[lane] = rd_mask_s3[lane] && (|rd_double_s3[lane]);
      if (out_ue[lane]) begin
        out_data[lane*WORD_STRIDE+:WORD_DATA_W] = {WORD_ELEMS{BF16_QNAN}};
      end else if (rd_mask_s3[lane]) begin
        out_data[lane*WORD_STRIDE+:WORD_DATA_W] = rd_data_s3[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_ia_rd_valid <= 1'b0;
    end else begin
      spad_ia_rd_valid <= rd_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s3) begin
      spad_ia_rd_data <= out_data;
      spad_ia_rd_ue   <= out_ue;
    end
  end

  // ECC counters

  logic [READ_CODEWORDS-1:0] cnt_single;
  logic [READ_CODEWORDS-1:0] cnt_double;
  logic [COUNT_W-1:0] cnt_single_d;
  logic [COUNT_W-1:0] cnt_double_d;
  logic [COUNT_W-1:0] cnt_single_q;
  logic [COUNT_W-1:0] cnt_double_q;

  // Count the codewords of read lanes only
  always_comb begin
    cnt_single_d = '0;
    cnt_double_d = '0;
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      for (int cw = 0; cw < CODEWORDS; cw++) begin
        cnt_single[lane*CODEWORDS+cw] = rd_valid_s3 && rd_mask_s3[lane] && rd_single_s3[lane][cw];
        cnt_double[lane*CODEWORDS+cw] = rd_valid_s3 && rd_mask_s3[lane] && rd_double_s3[lane][cw];
      end
    end
    for (int cw = 0; cw < READ_CODEWORDS; cw++) begin
      cnt_single_d += COUNT_W'(cnt_single[cw]);
      cnt_double_d += COUNT_W'(cnt_double[cw]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_single_q <= '0;
      cnt_double_q <= '0;
    end else begin
      cnt_single_q <= cnt_single_d;
      cnt_double_q <= cnt_double_d;
    end
  end

  // Add with saturation, a clear wins over a count in the same cycle
  logic [ECC_W:0] ecc_corrected_sum;
  logic [ECC_W:0] ecc_uncorrected_sum;

  assign ecc_corrected_sum   = {1'b0, spad_cmd_ecc_corrected} + (ECC_W + 1)'(cnt_single_q);
  assign ecc_uncorrected_sum = {1'b0, spad_cmd_ecc_uncorrected} + (ECC_W + 1)'(cnt_double_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_cmd_ecc_corrected   <= '0;
      spad_cmd_ecc_uncorrected <= '0;
    end else begin
      if (cmd_spad_ecc_clear[0]) begin
        spad_cmd_ecc_corrected <= '0;
      end else if (cnt_single_q != '0) begin
        spad_cmd_ecc_corrected <= ecc_corrected_sum[ECC_W] ? '1 : ecc_corrected_sum[ECC_W-1:0];
      end
      if (cmd_spad_ecc_clear[1]) begin
        spad_cmd_ecc_uncorrected <= '0;
      end else if (cnt_double_q != '0) begin
        spad_cmd_ecc_uncorrected <= ecc_uncorrected_sum[ECC_W] ? '1 : ecc_uncorrected_sum[ECC_W-1:0];
      end
    end
  end

endmodule
