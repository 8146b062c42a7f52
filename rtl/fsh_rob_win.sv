// Reorder buffer release window

module fsh_rob_win
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Bag tokens
    input  logic bag_valid,
    output logic bag_ready,
    input  bag_t bag,

    // Row-table allocations, all fields but the burst count
    input logic       alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input rob_alloc_t alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Arrival lookup and row completions
    output logic [ ROB_ENTRY_W-1:0]                  look_entry,
    input  logic                                     look_done,
    input  logic                                     look_err,
    input  logic [NUM_RD_PORTS-1:0]                  done_valid,
    input  logic [NUM_RD_PORTS-1:0][ROB_ENTRY_W-1:0] done_entry,
    input  logic [NUM_RD_PORTS-1:0]                  done_err,

    // Pooling unit and scratchpad
    input logic                pool_pipe_en,
    input logic [SERIAL_W-1:0] granted,
    input logic [SERIAL_W-1:0] written,

    // Selected piece
    output logic       sel_valid,
    output rob_piece_t sel_piece,
    output rob_rd_t    sel_rd,

    // Released rows
    output logic                   rel_valid,
    output logic [ROB_ENTRY_W-1:0] rel_entry
);

  localparam int ROWS_QUEUED = 2;
  localparam int CHUNKS_W = $clog2(NUM_ACC + 1);
  localparam int PIECES_W = ROB_PIECE_W + 1;
  localparam int GRAN_OFF_W = REL_GRAN_W + ROW_BEATS_W;
  localparam int CODEWORD_W = ROW_SIZE_W - 3;
  localparam int SPACE_W = $clog2(FP_ADD_STAGES);
  localparam logic [SPACE_W-1:0] SPACE_SET = SPACE_W'(FP_ADD_STAGES - 1);
  localparam int DRAIN_W = $clog2(ROB_MULT_DRAIN + 1);
  localparam logic [DRAIN_W-1:0] DRAIN_SET = DRAIN_W'(ROB_MULT_DRAIN);
  localparam logic [SERIAL_W-1:0] SERIAL_AHEAD = SERIAL_W'(4);
  localparam int SERIALS = 1 << SERIAL_W;

  // Row fields written at allocation
  typedef struct packed {
    logic [RD_PORT_W-1:0]        port;
    logic                        hot;
    logic [ROB_FIRST_BEAT_W-1:0] beat;
    logic [ROW_BEATS_W-1:0]      beats;
    logic [REL_GRAN_W-1:0]       gran;
    logic                        poison;
    err_e                        err;
    logic [31:0]                 weight;
  } row_info_t;

  // Row queued for release
  typedef struct packed {
    row_info_t              info;
    logic [ROB_ENTRY_W-1:0] entry;
    logic                   first;
    logic                   last;
    logic                   rd_err;
  } row_head_t;

  // Bag held in a slot
  typedef struct packed {
    smeta_t            meta;
    logic [FEAT_W-1:0] feature;
    fmt_e              fmt;
    mode_e             mode;
    logic [31:0]       recip;
    logic              poison;
    err_e              err;
  } slot_bag_t;

  // Bag queue
  logic bagq_valid;
  logic bagq_pop;
  bag_t bagq_bag;

  fsh_rob_bagq u_bag_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(bag_valid),
      .push_ready(bag_ready),
      .push_bag  (bag),
      .pop_valid (bagq_valid),
      .pop_ready (bagq_pop),
      .pop_bag   (bagq_bag)
  );

  // Row table
  row_info_t alloc_info;
  row_info_t fetch_info;
  logic fetch_go;
  logic [ROB_ENTRY_W-1:0] fetch_entry;

  assign alloc_info = '{
          port: alloc.port,
          hot: alloc.hot,
          beat: alloc.beat,
          beats: alloc.beats,
          gran: alloc.gran,
          poison: alloc.poison,
          err: alloc.err,
          weight: alloc.weight
      };

  fsh_ram_1r1w #(
      .WIDTH($bits(row_info_t)),
      .DEPTH(ROB_ENTRIES)
  ) u_row_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (alloc_valid),
      .wr_addr(alloc.entry),
      .wr_data(alloc_info),
      .rd_en  (fetch_go),
      .rd_addr(fetch_entry),
      .rd_data(fetch_info)
  );

  // Rows allocated so far
  logic [ROW_SEQ_W-1:0] alloc_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_row_q <= '0;
    end else if (alloc_valid) begin
      alloc_row_q <= alloc_row_q + ROW_SEQ_W'(1);
    end
  end

  // Slot state
  logic [ROB_SLOTS-1:0] slot_valid_q;
  logic [ROB_SLOTS-1:0] slot_admitted_q;
  logic [ROB_SLOTS-1:0] slot_empty_q;
  logic [ROB_SLOTS-1:0] slot_alloc_ok_q;
  logic [ROB_SLOTS-1:0] slot_fetch_first_q;
  slot_bag_t slot_bag_q[ROB_SLOTS];
  logic [CHUNKS_W-1:0] slot_chunks_q[ROB_SLOTS];
  logic [PIECES_W-1:0] slot_pieces_q[ROB_SLOTS];
  logic [NUM_ACC-1:0][ACC_W-1:0] slot_acc_q[ROB_SLOTS];
  logic [ROW_SEQ_W-1:0] slot_fetch_row_q[ROB_SLOTS];
  logic [BAG_LEN_W-1:0] slot_fetch_left_q[ROB_SLOTS];
  logic [ROB_PIECE_W-1:0] slot_piece_q[ROB_SLOTS];
  row_head_t slot_row_q[ROB_SLOTS][ROWS_QUEUED];
  logic [ROWS_QUEUED-1:0] slot_row_valid_q[ROB_SLOTS];
  logic [ROWS_QUEUED-1:0] slot_row_arrived_q[ROB_SLOTS];
  logic [ROB_SLOTS-1:0] slot_row_rd_q;
  logic [ROB_SLOTS-1:0] slot_row_wr_q;
  logic [ROB_SLOT_W-1:0] ins_ptr_q;
  logic [ROB_SLOT_W-1:0] adm_ptr_q;
  logic [ROW_SEQ_W-1:0] row_sum_q;
  logic [SERIAL_W-1:0] next_serial_q;
  logic [SERIALS-1:0] serial_closed_q;

  // Accumulator state
  logic [NUM_ACC-1:0] acc_busy_q;
  logic [NUM_ACC-1:0] acc_done_q;
  logic [NUM_ACC-1:0] acc_mean_q;
  logic [NUM_ACC-1:0] acc_wsum_q;
  logic [NUM_ACC-1:0][1:0][SPACE_W-1:0] space_q;
  logic [DRAIN_W-1:0] mean_drain_q;

  // Fetch pipeline
  logic fp_valid_q;
  logic [ROB_SLOT_W-1:0] fp_slot_q;
  logic [ROB_ENTRY_W-1:0] fp_entry_q;
  logic fp_first_q;
  logic fp_last_q;
  logic fp_arrived_q;
  logic fp_err_q;

  // Completion snoop
  function automatic logic [1:0] snoop(
      logic [ROB_ENTRY_W-1:0] entry, logic [NUM_RD_PORTS-1:0] valid,
      logic [NUM_RD_PORTS-1:0][ROB_ENTRY_W-1:0] entries, logic [NUM_RD_PORTS-1:0] errs);
    snoop = 2'b00;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (valid[p] && (entries[p] == entry)) begin
        snoop = {1'b1, errs[p]};
      end
    end
  endfunction

  // Insertion in bag order
  logic slot_insert;
  logic bagq_feature0;
  logic bagq_last;
  logic [SERIAL_W-1:0] bagq_serial;
  logic bagq_fp32;
  logic [CHUNKS_W-1:0] bagq_chunks;
  logic [PIECES_W-1:0] bagq_pieces;
  slot_bag_t bagq_slot_bag;

  assign slot_insert = bagq_valid && !slot_valid_q[ins_ptr_q];
  assign bagq_pop = slot_insert;
  assign bagq_feature0 = (bagq_bag.feature == '0);
  assign bagq_last = (bagq_bag.feature == bagq_bag.meta.last_feature);
  assign bagq_serial = bagq_feature0 ? next_serial_q : next_serial_q - SERIAL_W'(1);
  assign bagq_fp32 = (bagq_bag.fmt == FMT_FP32);
  assign bagq_chunks = CHUNKS_W'(pool_chunks(bagq_bag.meta.dim));
  assign bagq_pieces = bagq_fp32 ? PIECES_W'((int'(bagq_bag.meta.dim) >> 1) + 1)
                                 : PIECES_W'(bagq_chunks);

  always_comb begin
    bagq_slot_bag = '{
        meta: bagq_bag.meta,
        feature: bagq_bag.feature,
        fmt: bagq_bag.fmt,
        mode: bagq_bag.mode,
        recip: bagq_bag.recip,
        poison: bagq_bag.poison,
        err: bagq_bag.err
    };
    bagq_slot_bag.meta.serial = bagq_serial;
  end

  // Admission in bag order
  logic [SERIAL_W-1:0] adm_serial;
  mode_e adm_mode;
  logic adm_cand;
  logic adm_empty;
  logic [CHUNKS_W-1:0] adm_chunks;
  logic [SERIAL_W-1:0] adm_granted_ahead;
  logic adm_owns_slot;
  logic [NUM_ACC-1:0] acc_held;
  logic [NUM_ACC-1:0] acc_idle;
  logic [CHUNKS_W-1:0] acc_idle_count;
  logic [NUM_ACC-1:0][ACC_W-1:0] acc_pick;
  logic [NUM_ACC-1:0] acc_pick_mask;
  logic adm_acc_ok;
  logic adm_mult_ok;
  logic adm_go;

  assign adm_serial = slot_bag_q[adm_ptr_q].meta.serial;
  assign adm_mode = slot_bag_q[adm_ptr_q].mode;
  assign adm_cand = slot_valid_q[adm_ptr_q] && !slot_admitted_q[adm_ptr_q];
  assign adm_empty = slot_empty_q[adm_ptr_q];
  assign adm_chunks = slot_chunks_q[adm_ptr_q];

  // Serials compare modulo, a few samples apart
  assign adm_granted_ahead = granted - adm_serial;
  assign adm_owns_slot = (adm_granted_ahead != '0) && (adm_granted_ahead <= SERIAL_AHEAD);

  // Lowest idle accumulators, one per chunk, counting those freed this cycle
  assign acc_held = acc_busy_q & ~acc_done_q;
  assign acc_idle = ~acc_held;

  always_comb begin
    acc_idle_count = '0;
    acc_pick       = '0;
    acc_pick_mask  = '0;
    for (int i = 0; i < NUM_ACC; i++) begin
      if (acc_idle[i]) begin
        acc_pick[acc_idle_count[ACC_W-1:0]] = ACC_W'(i);
        if (acc_idle_count < adm_chunks) begin
          acc_pick_mask[i] = 1'b1;
        end
        acc_idle_count = acc_idle_count + CHUNKS_W'(1);
      end
    end
  end

  assign adm_acc_ok = adm_empty || (acc_idle_count >= adm_chunks);

  // A weighted bag also waits until the mean multiply of the chunks released
  // before it has left the pooling unit, because both use the weight multiplier.
  assign adm_mult_ok = !((adm_mode == MODE_MEAN) && |(acc_held & acc_wsum_q)) &&
                       !((adm_mode == MODE_WSUM) && (|(acc_held & acc_mean_q) ||
                                                     (mean_drain_q != '0)));
  assign adm_go = adm_cand && adm_owns_slot && adm_acc_ok && adm_mult_ok;

  // Head piece of every slot
  row_head_t [ROB_SLOTS-1:0] head_row;
  logic [ROB_SLOTS-1:0] head_valid;
  logic [ROB_SLOTS-1:0] head_arrived;
  logic [ROB_SLOTS-1:0][CHUNK_W-1:0] head_chunk;
  logic [ROB_SLOTS-1:0] head_half;
  logic [ROB_SLOTS-1:0][ACC_W-1:0] head_acc;
  logic [ROB_SLOTS-1:0] head_last_piece;
  logic [ROB_SLOTS-1:0][GRAN_OFF_W-1:0] head_gran_off;
  logic [ROB_SLOTS-1:0][ROW_BEATS_W-1:0] head_beats_left;
  logic [ROB_SLOTS-1:0][ROB_CHECK_W-1:0] head_check_end;
  logic [ROB_SLOTS-1:0] head_spaced;
  logic [ROB_SLOTS-1:0] head_bad;
  logic [ROB_SLOTS-1:0] head_final;
  logic [ROB_SLOTS-1:0] head_held;
  logic [ROB_SLOTS-1:0] rel_req;

  always_comb begin
    for (int s = 0; s < ROB_SLOTS; s++) begin
      logic fp32;
      logic [ROB_PIECE_W-1:0] piece;
      logic [ROB_PIECE_W-1:0] piece_last;
      logic [SERIAL_W-1:0] serial;
      logic [SERIAL_W-1:0] written_ahead;
      logic alone;
      logic [CODEWORD_W-1:0] piece_words;
      logic [CODEWORD_W-1:0] words_left;

      fp32 = (slot_bag_q[s].fmt == FMT_FP32);
      piece = slot_piece_q[s];
      head_row[s] = slot_row_q[s][slot_row_rd_q[s]];
      head_valid[s] = slot_row_valid_q[s][slot_row_rd_q[s]];
      head_arrived[s] = slot_row_arrived_q[s][slot_row_rd_q[s]];
      head_chunk[s] = (fp32 && !slot_empty_q[s]) ? CHUNK_W'(piece >> 1) : CHUNK_W'(piece);
      head_half[s] = fp32 && !slot_empty_q[s] && piece[0];
      head_acc[s] = slot_acc_q[s][head_chunk[s]];
      piece_last = slot_empty_q[s] ? ROB_PIECE_W'(slot_chunks_q[s] - CHUNKS_W'(1))
                                   : ROB_PIECE_W'(slot_pieces_q[s] - PIECES_W'(1));
      head_last_piece[s] = (piece == piece_last);

      // Granule of the first byte
      head_gran_off[s] = GRAN_OFF_W'(head_row[s].info.gran) +
          (GRAN_OFF_W'(piece) << piece_gran_shift(slot_bag_q[s].fmt));
      head_beats_left[s] = head_row[s].info.beats - ROW_BEATS_W'(head_gran_off[s] >> REL_GRAN_W);
      head_bad[s] = head_row[s].info.poison || head_row[s].rd_err;

      // Codewords of row elements in the piece, for the cache's ECC check
      piece_words = CODEWORD_W'(2) << piece_gran_shift(slot_bag_q[s].fmt);
      words_left = CODEWORD_W'(row_payload_bytes(slot_bag_q[s].fmt, slot_bag_q[s].meta.dim) >> 3) -
          CODEWORD_W'(CODEWORD_W'(piece) << (piece_gran_shift(slot_bag_q[s].fmt) + 3'd1));
      head_check_end[s] = ROB_CHECK_W'({head_gran_off[s][REL_GRAN_W-1:0], 1'b0}) +
          ROB_CHECK_W'((words_left < piece_words) ? words_left : piece_words);

      if (fp32) begin
        head_spaced[s] = (space_q[head_acc[s]][head_half[s]] == '0);
      end else begin
        head_spaced[s] = (space_q[head_acc[s]][0] == '0) && (space_q[head_acc[s]][1] == '0);
      end

      // Hold the piece that completes a sample until every earlier sample is
      // written, so that its write cannot wait at the scratchpad start gate in
      // front of vectors that an earlier sample still needs.
      serial = slot_bag_q[s].meta.serial;
      written_ahead = written - serial;
      alone = 1'b1;
      for (int t = 0; t < ROB_SLOTS; t++) begin
        if ((t != s) && slot_valid_q[t] && (slot_bag_q[t].meta.serial == serial)) begin
          alone = 1'b0;
        end
      end
      head_final[s] = head_last_piece[s] && (slot_empty_q[s] || head_row[s].last) &&
                      serial_closed_q[serial] && alone;
      head_held[s] = head_final[s] && (written_ahead >= SERIAL_AHEAD);

      rel_req[s] = pool_pipe_en && slot_valid_q[s] && slot_admitted_q[s] && !head_held[s] &&
                   (slot_empty_q[s] ||
                    (head_valid[s] && head_arrived[s] && head_spaced[s]));
    end
  end

  // Round robin among ready bags
  logic [ROB_SLOTS-1:0] rel_grant;
  logic [ROB_SLOT_W-1:0] rel_slot;
  logic rel_go;

  fsh_rr_arb #(
      .N(ROB_SLOTS)
  ) u_rel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rel_req),
      .advance    (rel_go),
      .grant      (rel_grant),
      .grant_index(rel_slot)
  );

  assign rel_go = |rel_req;

  // Selected piece
  logic rel_empty;
  logic rel_row_done;
  logic rel_bag_done;
  row_head_t rel_row;
  slot_bag_t rel_bag;

  assign rel_bag = slot_bag_q[rel_slot];
  assign rel_row = head_row[rel_slot];
  assign rel_empty = slot_empty_q[rel_slot];
  assign rel_row_done = rel_go && head_last_piece[rel_slot] && !rel_empty;
  assign rel_bag_done = rel_go && head_last_piece[rel_slot] && (rel_empty || rel_row.last);

  // Free an accumulator after the last piece of the bag into it. The next bag
  // loads it with its first row, and the spacing counters still apply.
  logic [NUM_ACC-1:0] acc_done;

  always_comb begin
    acc_done = '0;
    if (rel_go && !rel_empty && rel_row.last &&
        ((rel_bag.fmt != FMT_FP32) || head_half[rel_slot] || head_last_piece[rel_slot])) begin
      acc_done[head_acc[rel_slot]] = 1'b1;
    end
  end

  always_comb begin
    logic [ROW_BEATS_W-1:0] beats_left;
    logic bad;

    beats_left = head_beats_left[rel_slot];
    bad = rel_empty || head_bad[rel_slot] || rel_bag.poison;

    sel_piece = '{
        ctl: '{
            meta: rel_bag.meta,
            feature: rel_bag.feature,
            fmt: rel_bag.fmt,
            mode: rel_bag.mode,
            recip: rel_bag.recip,
            empty: rel_empty,
            poison: rel_bag.poison,
            err: rel_bag.err,
            first_row: 1'b1,
            last_row: 1'b1,
            chunk: head_chunk[rel_slot],
            half: head_half[rel_slot],
            acc: '0,
            weight: '0
        },
        last_piece: head_last_piece[rel_slot],
        gran: '0
    };
    if (!rel_empty) begin
      sel_piece.ctl.poison = rel_bag.poison || head_bad[rel_slot];
      sel_piece.ctl.err =
          err_first(err_first(rel_bag.err, rel_row.info.err), rel_row.rd_err ? ERR_RD : ERR_NONE);
      sel_piece.ctl.first_row = rel_row.first;
      sel_piece.ctl.last_row = rel_row.last;
      sel_piece.ctl.acc = head_acc[rel_slot];
      sel_piece.ctl.weight = rel_row.info.weight;
      sel_piece.gran = head_gran_off[rel_slot][REL_GRAN_W-1:0];
    end

    sel_rd = '{
        hot: rel_row.info.hot,
        port: rel_row.info.port,
        entry: rel_row.entry,
        beat: rel_row.info.beat + ROB_FIRST_BEAT_W'(head_gran_off[rel_slot] >> REL_GRAN_W),
        reads: bad ? 2'd0 : ((beats_left >= ROW_BEATS_W'(3)) ? 2'd3 : beats_left[1:0]),
        check_end: head_check_end[rel_slot],
        sb: !bad && fmt_quantized(rel_bag.fmt)
    };
  end

  assign sel_valid = rel_go;
  assign rel_valid = rel_row_done;
  assign rel_entry = rel_row.entry;

  // Fetch row heads, two per slot ahead of release
  logic [ROB_SLOTS-1:0] fetch_req;
  logic [ROB_SLOTS-1:0] fetch_grant;
  logic [ROB_SLOT_W-1:0] fetch_slot;
  logic [1:0] fetch_snoop;
  logic [1:0] fp_snoop;
  logic [ROB_SLOTS-1:0] slot_alloc_ok0;
  logic [ROB_SLOTS-1:0] slot_alloc_ok1;

  always_comb begin
    for (int s = 0; s < ROB_SLOTS; s++) begin
      logic [ROW_SEQ_W-1:0] alloc_ahead;
      logic [1:0] queued;

      alloc_ahead = alloc_row_q - slot_fetch_row_q[s];
      slot_alloc_ok0[s] = !alloc_ahead[ROW_SEQ_W-1] && (alloc_ahead != '0);
      slot_alloc_ok1[s] = !alloc_ahead[ROW_SEQ_W-1] && (alloc_ahead > ROW_SEQ_W'(1));
      queued = 2'(slot_row_valid_q[s][0]) + 2'(slot_row_valid_q[s][1]) +
               2'(fp_valid_q && (fp_slot_q == ROB_SLOT_W'(s)));
      fetch_req[s] = slot_valid_q[s] && !slot_empty_q[s] && slot_alloc_ok_q[s] &&
                     (slot_fetch_left_q[s] != '0) && (queued < 2'(ROWS_QUEUED));
    end
  end

  fsh_rr_arb #(
      .N(ROB_SLOTS)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fetch_req),
      .advance    (fetch_go),
      .grant      (fetch_grant),
      .grant_index(fetch_slot)
  );

  assign fetch_go = |fetch_req;
  assign fetch_entry = slot_fetch_row_q[fetch_slot][ROB_ENTRY_W-1:0];
  assign look_entry = fetch_entry;
  assign fetch_snoop = snoop(fetch_entry, done_valid, done_entry, done_err);
  assign fp_snoop = snoop(fp_entry_q, done_valid, done_entry, done_err);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_valid_q <= 1'b0;
    end else begin
      fp_valid_q <= fetch_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_go) begin
      fp_slot_q    <= fetch_slot;
      fp_entry_q   <= fetch_entry;
      fp_first_q   <= slot_fetch_first_q[fetch_slot];
      fp_last_q    <= (slot_fetch_left_q[fetch_slot] == BAG_LEN_W'(1));
      fp_arrived_q <= look_done || fetch_snoop[1];
      fp_err_q     <= look_err || fetch_snoop[0];
    end
  end

  // Slot updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q       <= '0;
      slot_admitted_q    <= '0;
      slot_alloc_ok_q    <= '0;
      slot_fetch_first_q <= '0;
      slot_row_rd_q      <= '0;
      slot_row_wr_q      <= '0;
      ins_ptr_q          <= '0;
      adm_ptr_q          <= '0;
      row_sum_q          <= '0;
      next_serial_q      <= '0;
      serial_closed_q    <= '0;
      acc_busy_q         <= '0;
      acc_done_q         <= '0;
      acc_mean_q         <= '0;
      acc_wsum_q         <= '0;
      space_q            <= '0;
      mean_drain_q       <= '0;
      for (int s = 0; s < ROB_SLOTS; s++) begin
        slot_row_valid_q[s]  <= '0;
        slot_piece_q[s]      <= '0;
        slot_fetch_left_q[s] <= '0;
      end
    end else begin
      // Insert
      if (slot_insert) begin
        slot_valid_q[ins_ptr_q]       <= 1'b1;
        slot_admitted_q[ins_ptr_q]    <= 1'b0;
        slot_fetch_first_q[ins_ptr_q] <= 1'b1;
        slot_row_rd_q[ins_ptr_q]      <= 1'b0;
        slot_row_wr_q[ins_ptr_q]      <= 1'b0;
        slot_row_valid_q[ins_ptr_q]   <= '0;
        slot_piece_q[ins_ptr_q]       <= '0;
        slot_fetch_left_q[ins_ptr_q]  <= bagq_bag.rows;
        ins_ptr_q                     <= ins_ptr_q + ROB_SLOT_W'(1);
        row_sum_q                     <= row_sum_q + ROW_SEQ_W'(bagq_bag.rows);
        if (bagq_feature0) begin
          next_serial_q <= next_serial_q + SERIAL_W'(1);
        end
        serial_closed_q[bagq_serial] <= bagq_last;
      end

      // Admit
      acc_busy_q <= acc_busy_q & ~acc_done_q;
      if (adm_go) begin
        slot_admitted_q[adm_ptr_q] <= 1'b1;
        adm_ptr_q <= adm_ptr_q + ROB_SLOT_W'(1);
        if (!adm_empty) begin
          acc_busy_q <= (acc_busy_q & ~acc_done_q) | acc_pick_mask;
          for (int i = 0; i < NUM_ACC; i++) begin
            if (acc_pick_mask[i]) begin
              acc_mean_q[i] <= (adm_mode == MODE_MEAN);
              acc_wsum_q[i] <= (adm_mode == MODE_WSUM);
            end
          end
        end
      end

      // Fetch
      for (int s = 0; s < ROB_SLOTS; s++) begin
        if (slot_insert && (ins_ptr_q == ROB_SLOT_W'(s))) begin
          slot_alloc_ok_q[s] <= 1'b0;
        end else if (fetch_grant[s]) begin
          slot_alloc_ok_q[s] <= slot_alloc_ok1[s];
        end else begin
          slot_alloc_ok_q[s] <= slot_alloc_ok0[s];
        end
        if (fetch_grant[s]) begin
          slot_fetch_first_q[s] <= 1'b0;
          slot_fetch_left_q[s]  <= slot_fetch_left_q[s] - BAG_LEN_W'(1);
        end
      end
      if (fp_valid_q) begin
        slot_row_valid_q[fp_slot_q][slot_row_wr_q[fp_slot_q]] <= 1'b1;
        slot_row_wr_q[fp_slot_q] <= ~slot_row_wr_q[fp_slot_q];
      end

      // Release
      for (int s = 0; s < ROB_SLOTS; s++) begin
        if (rel_grant[s]) begin
          if (head_last_piece[s]) begin
            slot_piece_q[s] <= '0;
          end else begin
            slot_piece_q[s] <= slot_piece_q[s] + ROB_PIECE_W'(1);
          end
          if (rel_row_done) begin
            slot_row_valid_q[s][slot_row_rd_q[s]] <= 1'b0;
            slot_row_rd_q[s] <= ~slot_row_rd_q[s];
          end
          if (rel_bag_done) begin
            slot_valid_q[s]    <= 1'b0;
            slot_admitted_q[s] <= 1'b0;
          end
        end
      end
      acc_done_q <= acc_done;

      // Hold weighted bags back while mean chunks may still use the multiplier
      if (rel_go && !rel_empty && (rel_bag.mode == MODE_MEAN)) begin
        mean_drain_q <= DRAIN_SET;
      end else if (pool_pipe_en && (mean_drain_q != '0)) begin
        mean_drain_q <= mean_drain_q - DRAIN_W'(1);
      end

      // Space pieces into the same lanes
      for (int a = 0; a < NUM_ACC; a++) begin
        for (int h = 0; h < 2; h++) begin
          if (rel_go && !rel_empty && (head_acc[rel_slot] == ACC_W'(a)) &&
              ((rel_bag.fmt != FMT_FP32) || (head_half[rel_slot] == 1'(h)))) begin
            space_q[a][h] <= SPACE_SET;
          end else if (pool_pipe_en && (space_q[a][h] != '0)) begin
            space_q[a][h] <= space_q[a][h] - SPACE_W'(1);
          end
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    if (slot_insert) begin
      slot_bag_q[ins_ptr_q]       <= bagq_slot_bag;
      slot_empty_q[ins_ptr_q]     <= (bagq_bag.rows == '0);
      slot_chunks_q[ins_ptr_q]    <= bagq_chunks;
      slot_pieces_q[ins_ptr_q]    <= bagq_pieces;
      slot_fetch_row_q[ins_ptr_q] <= row_sum_q;
    end
    if (adm_go && !adm_empty) begin
      slot_acc_q[adm_ptr_q] <= acc_pick;
    end
    for (int s = 0; s < ROB_SLOTS; s++) begin
      if (fetch_grant[s]) begin
        slot_fetch_row_q[s] <= slot_fetch_row_q[s] + ROW_SEQ_W'(1);
      end
    end

    // Queue the fetched row and track arrivals
    for (int s = 0; s < ROB_SLOTS; s++) begin
      for (int k = 0; k < ROWS_QUEUED; k++) begin
        logic [1:0] hit;
        hit = snoop(slot_row_q[s][k].entry, done_valid, done_entry, done_err);
        if (fp_valid_q && (fp_slot_q == ROB_SLOT_W'(s)) && (slot_row_wr_q[s] == 1'(k))) begin
          slot_row_q[s][k] <= '{
              info: fetch_info,
              entry: fp_entry_q,
              first: fp_first_q,
              last: fp_last_q,
              rd_err: fp_err_q || fp_snoop[0]
          };
          slot_row_arrived_q[s][k] <= fp_arrived_q || fp_snoop[1];
        end else if (hit[1]) begin
          slot_row_arrived_q[s][k] <= 1'b1;
          slot_row_q[s][k].rd_err  <= slot_row_q[s][k].rd_err || hit[0];
        end
      end
    end
  end

endmodule
