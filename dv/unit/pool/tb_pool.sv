// Dequantizer and pooling unit testbench

module tb_pool
  import fsh_pkg::*;
#(
    parameter int LANES = POOL_LANES
);

  localparam int WINDOW_MAX = 4;
  localparam int ROW_BITS = 8192;
  localparam int CHUNK_BITS = POOL_LANES * 16;
  localparam int DATA_BITS = POOL_LANES * 32;
  localparam int WINDOW_BYTES = REL_BEATS * BEAT_BYTES;
  localparam int GRAN_BYTES = 16;
  localparam int CHUNKS_MAX = 4;
  localparam int HALVES = 2;
  localparam int PATTERN_CYCLES = 600;
  localparam int STALL_LIMIT = 5000;
  localparam int DRAIN_CYCLES = 40;
  localparam int REPORT_CHUNKS = 1000;
  localparam int MEAN_SLOT = FP_MUL_STAGES + FP_ADD_STAGES + 1;
  localparam int FORMATS = 7;
  localparam int MODES = 3;

  typedef struct {
    int sample;
    int          serial;
    int          job;
    int          last_sample;
    int          last_feature;
    int          dim;
    int          out_bf16;
    int          dense_first;
    int          feature;
    int          fmt;
    int          mode;
    int          rows;
    int          poison;
    int          err;
    logic [31:0] recip;
    int          first_row;
    int          first_chunk;
    int          chunks;
    int          phase;
  } tb_bag_t;

  // Window entry of the release model
  class window_entry;
    int bag;
    int next;
    int pieces[$];
    int last_index[CHUNKS_MAX];
    int half_issued[CHUNKS_MAX];
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic rob_deq_valid;
  rel_t rob_deq_piece;
  logic pool_pipe_en;
  logic deq_pool_valid;
  dpiece_t deq_pool_piece;
  logic pool_spad_valid;
  logic spad_pool_ready;
  pvec_t pool_spad_vec;

  always #1 clk = ~clk;

  fsh_deq #(
      .LANES(LANES)
  ) u_deq (
      .clk           (clk),
      .rst_n         (rst_n),
      .pool_pipe_en  (pool_pipe_en),
      .rob_deq_valid (rob_deq_valid),
      .rob_deq_piece (rob_deq_piece),
      .deq_pool_valid(deq_pool_valid),
      .deq_pool_piece(deq_pool_piece)
  );

  fsh_pool #(
      .LANES(LANES)
  ) u_pool (
      .clk            (clk),
      .rst_n          (rst_n),
      .deq_pool_valid (deq_pool_valid),
      .deq_pool_piece (deq_pool_piece),
      .pool_pipe_en   (pool_pipe_en),
      .pool_spad_valid(pool_spad_valid),
      .spad_pool_ready(spad_pool_ready),
      .pool_spad_vec  (pool_spad_vec)
  );

  // Test data
  tb_bag_t bags[$];
  string phase_names[$];
  int row_poison[$];
  int row_err[$];
  logic [31:0] row_weight[$];
  logic [31:0] row_scale[$];
  logic [31:0] row_bias[$];
  int row_gran[$];
  int row_size[$];
  logic [ROW_BITS-1:0] row_image[$];
  logic [ROW_BITS-1:0] row_value[$];
  int chunk_last[$];
  int chunk_poison[$];
  int chunk_err[$];
  logic [CHUNK_BITS-1:0] chunk_data[$];
  int bag_of_key[int];

  // Release model state
  window_entry window[$];
  int pending_next;
  int rr_next;
  int acc_owner[NUM_ACC];
  longint last_stamp[NUM_ACC][HALVES];
  int last_bag[NUM_ACC][HALVES];
  bit last_handover[NUM_ACC][HALVES];
  longint mean_stamps[$];
  longint stamp;
  int acc_of[];
  int chunks_seen[];
  bit chunk_seen[];

  // Expected dequantizer output, in release order
  pctl_t deq_ctl_q[$];
  logic [DATA_BITS-1:0] deq_data_q[$];
  logic [POOL_LANES-1:0] deq_mask_q[$];

  // Run state and coverage
  int errors;
  longint cycle;
  longint last_progress;
  int bags_done;
  int chunks_done;
  int pieces_issued;
  int issue_percent;
  int ready_percent;
  int ready_hold;
  int recent_bags[4];
  int max_distinct[CHUNKS_MAX+1];
  int gran_seen[FORMATS][4];
  int chunks_by_format[FORMATS][MODES];
  int exact_spacing;
  int stall_cycles;
  int empty_by_mode[3];
  int poisoned_bags;
  int deq_checked;
  int handover_exact;
  int handover_runs;
  int handover_by_mode[3];
  int handover_early;
  int split_halves;
  int mean_neighbours;

  // A reduced build keeps the bottom LANES / 2 lanes of each half of the chunk
  function automatic logic [POOL_LANES-1:0] built_lanes();
    for (int lane = 0; lane < POOL_LANES; lane++) begin
      built_lanes[lane] = lane % (POOL_LANES / 2) < LANES / 2;
    end
  endfunction

  localparam logic [POOL_LANES-1:0] BUILT = built_lanes();

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR pool cycle %0d: %s", cycle, message);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL pool: stopped at the first error");
  endfunction

  function automatic string bag_name(int b);
    return $sformatf(
        "%s bag %0d (sample %0d feature %0d fmt %0d mode %0d D %0d rows %0d)",
        phase_names[bags[b].phase],
        b,
        bags[b].sample,
        bags[b].feature,
        bags[b].fmt,
        bags[b].mode,
        (bags[b].dim + 1) * DIM_STEP,
        bags[b].rows
    );
  endfunction

  // Read the vector file
  task automatic load(string path);
    int fd;
    int count;
    string keyword;
    string name;
    tb_bag_t bag;
    int poison;
    int err;
    int gran;
    int size;
    int chunk;
    int last;
    logic [31:0] weight;
    logic [31:0] scale;
    logic [31:0] bias;
    logic [ROW_BITS-1:0] image;
    logic [ROW_BITS-1:0] value;
    logic [CHUNK_BITS-1:0] data;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL pool: cannot open %s", path);
    forever begin
      count = $fscanf(fd, "%s", keyword);
      if (count != 1) $fatal(1, "FAIL pool: vector file ends without its end line");
      if (keyword == "end") break;
      if (keyword == "phase") begin
        count = $fscanf(fd, "%s", name);
        if (count != 1) $fatal(1, "FAIL pool: unparsed phase line");
        phase_names.push_back(name);
      end else if (keyword == "bag") begin
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %h",
            bag.sample,
            bag.serial,
            bag.job,
            bag.last_sample,
            bag.last_feature,
            bag.dim,
            bag.out_bf16,
            bag.dense_first,
            bag.feature,
            bag.fmt,
            bag.mode,
            bag.rows,
            bag.poison,
            bag.err,
            bag.recip
        );
        if (count != 15) $fatal(1, "FAIL pool: unparsed bag line after bag %0d", bags.size());
        bag.first_row = row_poison.size();
        bag.first_chunk = chunk_data.size();
        bag.chunks = bag.dim / 4 + 1;
        bag.phase = phase_names.size() - 1;
        if (bag_of_key.exists(bag.sample * 64 + bag.feature)) begin
          $fatal(1, "FAIL pool: bag %0d repeats sample %0d feature %0d", bags.size(), bag.sample,
                 bag.feature);
        end
        bag_of_key[bag.sample*64+bag.feature] = bags.size();
        bags.push_back(bag);
      end else if (keyword == "row") begin
        count = $fscanf(
            fd,
            "%d %d %h %h %h %d %d %h %h",
            poison,
            err,
            weight,
            scale,
            bias,
            gran,
            size,
            image,
            value
        );
        if (count != 9) $fatal(1, "FAIL pool: unparsed row line in bag %0d", bags.size() - 1);
        row_poison.push_back(poison);
        row_err.push_back(err);
        row_weight.push_back(weight);
        row_scale.push_back(scale);
        row_bias.push_back(bias);
        row_gran.push_back(gran);
        row_size.push_back(size);
        row_image.push_back(image);
        row_value.push_back(value);
      end else if (keyword == "chunk") begin
        count = $fscanf(fd, "%d %d %d %d %h", chunk, last, poison, err, data);
        if (count != 5) $fatal(1, "FAIL pool: unparsed chunk line in bag %0d", bags.size() - 1);
        if (chunk != chunk_data.size() - bags[$].first_chunk) begin
          $fatal(1, "FAIL pool: chunk %0d out of order in bag %0d", chunk, bags.size() - 1);
        end
        chunk_last.push_back(last);
        chunk_poison.push_back(poison);
        chunk_err.push_back(err);
        chunk_data.push_back(data);
      end else begin
        $fatal(1, "FAIL pool: unparsed line starting '%s'", keyword);
      end
    end
    $fclose(fd);

    // Check the counts of every bag
    for (int b = 0; b < bags.size(); b++) begin
      int next_row = (b + 1 < bags.size()) ? bags[b+1].first_row : row_poison.size();
      int next_chunk = (b + 1 < bags.size()) ? bags[b+1].first_chunk : chunk_data.size();
      if (next_row - bags[b].first_row != bags[b].rows ||
          next_chunk - bags[b].first_chunk != bags[b].chunks) begin
        $fatal(1, "FAIL pool: %s has the wrong number of rows or chunks", bag_name(b));
      end
    end
  endtask

  // Byte offset of a piece in its row
  function automatic int piece_offset(int fmt, int chunk, int half);
    case (fmt)
      FMT_FP32: return (chunk * POOL_LANES + half * POOL_LANES / 2) * 4;
      FMT_FP16, FMT_BF16: return chunk * POOL_LANES * 2;
      FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return chunk * POOL_LANES;
      default: return chunk * POOL_LANES / 2;
    endcase
  endfunction

  // List the pieces of a bag in release order
  function automatic window_entry make_entry(int b);
    window_entry entry = new();
    entry.bag  = b;
    entry.next = 0;
    if (bags[b].rows == 0) begin
      for (int c = 0; c < bags[b].chunks; c++) entry.pieces.push_back(-1 - c);
    end else begin
      for (int r = 0; r < bags[b].rows; r++) begin
        for (int c = 0; c < bags[b].chunks; c++) begin
          if (bags[b].fmt == FMT_FP32 && (bags[b].dim >= 4 * c + 2)) begin
            // release the halves of a chunk in either order
            if ($urandom_range(3) == 0) begin
              entry.pieces.push_back(r * 16 + c * 2 + 1);
              entry.pieces.push_back(r * 16 + c * 2);
            end else begin
              entry.pieces.push_back(r * 16 + c * 2);
              entry.pieces.push_back(r * 16 + c * 2 + 1);
            end
          end else begin
            entry.pieces.push_back(r * 16 + c * 2);
          end
        end
      end
    end

    // Find the last piece into each accumulator, which frees it
    foreach (entry.pieces[i]) begin
      if (entry.pieces[i] >= 0) entry.last_index[(entry.pieces[i]%16)/2] = i;
    end
    foreach (entry.half_issued[c]) entry.half_issued[c] = -1;
    return entry;
  endfunction

  // Row pieces are coded as row * 16 + chunk * 2 + half, empty pieces as -1 - chunk
  function automatic void decode(int code, int chunks, output int row, output int chunk,
                                 output int half);
    if (code < 0) begin
      row   = -1;
      chunk = -1 - code;
      half  = 0;
    end else begin
      row   = code / 16;
      chunk = (code % 16) / 2;
      half  = code % 2;
    end
  endfunction

  function automatic bit piece_ready(window_entry entry);
    int row;
    int chunk;
    int half;
    int acc;
    decode(entry.pieces[entry.next], bags[entry.bag].chunks, row, chunk, half);
    if (row < 0) return 1'b1;
    acc = acc_of[entry.bag*CHUNKS_MAX+chunk];
    for (int h = 0; h < HALVES; h++) begin
      if ((bags[entry.bag].fmt != FMT_FP32 || h == half) &&
          stamp - last_stamp[acc][h] < FP_ADD_STAGES) begin
        return 1'b0;
      end
    end

    // Keep weighted terms off the multiplier slot of a finished mean chunk
    if (bags[entry.bag].mode == MODE_WSUM) begin
      foreach (mean_stamps[i]) if (stamp - mean_stamps[i] == MEAN_SLOT) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Build the release register contents of one piece
  function automatic rel_t make_piece(window_entry entry, output logic [DATA_BITS-1:0] expect_data,
                                      output logic [POOL_LANES-1:0] expect_mask);
    rel_t piece;
    int   b = entry.bag;
    int   row;
    int   chunk;
    int   half;
    int   r;
    int   start;
    int   first_beat;
    int   acc;
    decode(entry.pieces[entry.next], bags[b].chunks, row, chunk, half);
    piece = random_piece();
    piece.ctl.meta.job = JOB_W'(bags[b].job);
    piece.ctl.meta.serial = SERIAL_W'(bags[b].serial);
    piece.ctl.meta.sample = SAMPLE_W'(bags[b].sample);
    piece.ctl.meta.last_sample = bags[b].last_sample[0];
    piece.ctl.meta.last_feature = FEAT_W'(bags[b].last_feature);
    piece.ctl.meta.dim = DIM_W'(bags[b].dim);
    piece.ctl.meta.out_bf16 = bags[b].out_bf16[0];
    piece.ctl.meta.dense_first = bags[b].dense_first[0];
    piece.ctl.feature = FEAT_W'(bags[b].feature);
    piece.ctl.fmt = fmt_e'(bags[b].fmt);
    piece.ctl.mode = mode_e'(bags[b].mode);
    piece.ctl.recip = bags[b].recip;
    piece.ctl.chunk = CHUNK_W'(chunk);
    piece.ctl.half = half[0];
    piece.last_piece = entry.next + 1 == entry.pieces.size() ||
        entry.pieces[entry.next+1] / 16 != entry.pieces[entry.next] / 16;
    expect_data = '0;
    expect_mask = '0;
    if (row < 0) begin
      piece.ctl.empty = 1'b1;
      piece.ctl.poison = bags[b].poison[0];
      piece.ctl.err = err_e'(bags[b].err);
      piece.ctl.first_row = 1'b1;
      piece.ctl.last_row = 1'b1;
      piece.ctl.half = 1'b0;
      return piece;
    end
    r = bags[b].first_row + row;
    acc = acc_of[b*CHUNKS_MAX+chunk];
    piece.ctl.empty = 1'b0;
    piece.ctl.poison = row_poison[r][0];
    piece.ctl.err = err_e'(row_err[r]);
    piece.ctl.first_row = row == 0;
    piece.ctl.last_row = row == bags[b].rows - 1;
    piece.ctl.acc = ACC_W'(acc);
    piece.ctl.weight = row_weight[r];
    piece.scale = row_scale[r];
    piece.bias = row_bias[r];

    // Place the row in memory at its granule and cut the three-beat window
    start = row_gran[r] * GRAN_BYTES + piece_offset(bags[b].fmt, chunk, half);
    first_beat = start / BEAT_BYTES;
    piece.gran = REL_GRAN_W'((start % BEAT_BYTES) / GRAN_BYTES);
    for (int j = 0; j < WINDOW_BYTES; j++) begin
      int offset = first_beat * BEAT_BYTES + j - row_gran[r] * GRAN_BYTES;
      if (!row_poison[r] && offset >= 0 && offset < row_size[r]) begin
        piece.data[8*j+:8] = row_image[r][8*offset+:8];
      end
    end
    if (!row_poison[r]) begin
      gran_seen[bags[b].fmt][piece.gran]++;
      expect_mask = pool_lane_mask(piece.ctl.meta.dim, piece.ctl.chunk, piece.ctl.fmt == FMT_FP32,
                                   piece.ctl.half);
      for (int lane = 0; lane < POOL_LANES; lane++) begin
        if (expect_mask[lane]) begin
          expect_data[32*lane+:32] = row_value[r][32*(chunk*POOL_LANES+lane)+:32];
        end
      end
    end
    return piece;
  endfunction

  function automatic rel_t random_piece();
    logic [(($bits(rel_t) + 31) / 32)*32-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits[i+:32] = $urandom;
    return rel_t'(bits[$bits(rel_t)-1:0]);
  endfunction

  // Admit the head bag when accumulators and the shared multiplier allow
  function automatic void admit();
    int b;
    int free_accs[$];
    int busy_bags[$];
    if (pending_next >= bags.size() || window.size() >= WINDOW_MAX) return;
    b = pending_next;
    if (bags[b].rows > 0) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (acc_owner[a] < 0) begin
          free_accs.push_back(a);
        end else begin
          if (bags[b].mode == MODE_MEAN && bags[acc_owner[a]].mode == MODE_WSUM) return;
          if (bags[b].mode == MODE_WSUM && bags[acc_owner[a]].mode == MODE_MEAN) return;
        end
      end
      if (free_accs.size() < bags[b].chunks) return;
      free_accs.shuffle();
      for (int c = 0; c < bags[b].chunks; c++) begin
        acc_of[b*CHUNKS_MAX+c]  = free_accs[c];
        acc_owner[free_accs[c]] = b;
      end
    end
    window.push_back(make_entry(b));
    pending_next++;
  endfunction

  // Record a released piece and free its accumulator after the bag's last piece into it
  function automatic void note_release(window_entry entry, int row, int chunk, int half);
    int b = entry.bag;
    int acc = acc_of[b*CHUNKS_MAX+chunk];
    bit last = entry.next == entry.last_index[chunk];
    bit early = 1'b0;
    bit two_halves = bags[b].fmt == FMT_FP32 && bags[b].dim >= 4 * chunk + 2;

    // Count handovers of each accumulator half to the next bag
    for (int h = 0; h < HALVES; h++) begin
      int previous = last_bag[acc][h];
      bit handover = row == 0 && previous >= 0 && previous != b;
      if (bags[b].fmt != FMT_FP32 || h == half) begin
        bit exact = stamp - last_stamp[acc][h] == FP_ADD_STAGES;
        if (exact) exact_spacing++;
        if (handover && exact) begin
          handover_exact++;
          handover_by_mode[bags[previous].mode]++;
          if (last_handover[acc][h]) handover_runs++;
        end
        last_handover[acc][h] = handover && exact;
        last_stamp[acc][h] = stamp;
        last_bag[acc][h] = b;
      end else if (handover && stamp - last_stamp[acc][h] < FP_ADD_STAGES) begin
        early = 1'b1;
      end
    end
    if (early) handover_early++;

    // Note the last-row halves of an FP32 chunk that other pieces split apart
    if (two_halves && row == bags[b].rows - 1) begin
      if (entry.half_issued[chunk] < 0) entry.half_issued[chunk] = pieces_issued;
      else if (pieces_issued - entry.half_issued[chunk] > 1) split_halves++;
    end

    // Track the multiplier slots of finished mean chunks
    while (mean_stamps.size() != 0 && stamp - mean_stamps[0] > MEAN_SLOT + 1) begin
      void'(mean_stamps.pop_front());
    end
    if (bags[b].mode == MODE_WSUM) begin
      foreach (mean_stamps[i]) begin
        if (stamp - mean_stamps[i] == MEAN_SLOT - 1 || stamp - mean_stamps[i] == MEAN_SLOT + 1) begin
          mean_neighbours++;
          break;
        end
      end
    end
    if (last && bags[b].mode == MODE_MEAN) mean_stamps.push_back(stamp);

    if (last) acc_owner[acc] = -1;
  endfunction

  // Pick the next piece round robin, or leave a bubble
  task automatic release_piece();
    rel_t piece;
    logic [DATA_BITS-1:0] expect_data;
    logic [POOL_LANES-1:0] expect_mask;
    int pick = -1;
    int distinct;
    if (window.size() != 0 && $urandom_range(99) < issue_percent) begin
      for (int k = 0; k < window.size(); k++) begin
        int i = (rr_next + k) % window.size();
        // a row that has not arrived yet
        if ($urandom_range(9) == 0) continue;
        if (piece_ready(window[i])) begin
          pick = i;
          break;
        end
      end
    end
    for (int i = 3; i > 0; i--) recent_bags[i] = recent_bags[i-1];
    recent_bags[0] = -1;
    if (pick < 0) begin
      rob_deq_valid <= 1'b0;
      rob_deq_piece <= random_piece();
      return;
    end

    begin
      window_entry entry = window[pick];
      int row;
      int chunk;
      int half;
      piece = make_piece(entry, expect_data, expect_mask);
      decode(entry.pieces[entry.next], bags[entry.bag].chunks, row, chunk, half);
      if (row >= 0) note_release(entry, row, chunk, half);
      recent_bags[0] = (row >= 0) ? entry.bag : -1;
      distinct = 0;
      for (int i = 0; i < 4; i++) begin
        bit repeat_bag = recent_bags[i] < 0;
        for (int j = 0; j < i; j++) if (recent_bags[j] == recent_bags[i]) repeat_bag = 1'b1;
        if (!repeat_bag) distinct++;
      end
      if (row >= 0 && distinct > max_distinct[bags[entry.bag].chunks]) begin
        max_distinct[bags[entry.bag].chunks] = distinct;
      end
      rob_deq_valid <= 1'b1;
      rob_deq_piece <= piece;
      deq_ctl_q.push_back(piece.ctl);
      deq_data_q.push_back(expect_data);
      deq_mask_q.push_back(expect_mask);
      pieces_issued++;
      last_progress = cycle;
      entry.next++;
      if (entry.next == entry.pieces.size()) begin
        window.delete(pick);
        rr_next = (window.size() == 0) ? 0 : pick % window.size();
      end else begin
        rr_next = (pick + 1) % window.size();
      end
    end
  endtask

  // Compare the dequantizer output with the converted rows
  function automatic void check_deq();
    pctl_t ctl;
    logic [DATA_BITS-1:0] data;
    logic [POOL_LANES-1:0] mask;
    if (deq_ctl_q.size() == 0) begin
      error("dequantizer output with no piece released");
      return;
    end
    ctl  = deq_ctl_q.pop_front();
    data = deq_data_q.pop_front();
    mask = deq_mask_q.pop_front();
    if (deq_pool_piece.ctl != ctl) begin
      error($sformatf("dequantizer control %h, expected %h", deq_pool_piece.ctl, ctl));
    end
    // Lanes a reduced build leaves out must be zero
    for (int lane = 0; lane < POOL_LANES; lane++) begin
      logic [31:0] expected = BUILT[lane] ? data[32*lane+:32] : '0;
      if ((mask[lane] || !BUILT[lane]) && deq_pool_piece.data[32*lane+:32] !== expected) begin
        error($sformatf(
              "dequantizer sample %0d feature %0d fmt %0d chunk %0d lane %0d: %h, expected %h",
              ctl.meta.sample,
              ctl.feature,
              ctl.fmt,
              ctl.chunk,
              lane,
              deq_pool_piece.data[32*lane+:32],
              expected
              ));
        break;
      end
    end
    if ((mask & BUILT) != '0) deq_checked++;
  endfunction

  // Compare an accepted chunk with the reference
  function automatic void check_chunk();
    int key = int'(pool_spad_vec.meta.sample) * 64 + int'(pool_spad_vec.feature);
    int b;
    int index;
    int c = int'(pool_spad_vec.chunk);
    logic [CHUNK_BITS-1:0] expected;
    if (!bag_of_key.exists(key)) begin
      error($sformatf(
            "chunk of unknown sample %0d feature %0d",
            pool_spad_vec.meta.sample,
            pool_spad_vec.feature
            ));
      return;
    end
    b = bag_of_key[key];
    if (c >= bags[b].chunks) begin
      error($sformatf("%s: chunk %0d beyond D", bag_name(b), c));
      return;
    end
    index = bags[b].first_chunk + c;
    if (chunk_seen[index]) error($sformatf("%s: chunk %0d written twice", bag_name(b), c));
    chunk_seen[index] = 1'b1;
    if (pool_spad_vec.meta.job != JOB_W'(bags[b].job) ||
        pool_spad_vec.meta.serial != SERIAL_W'(bags[b].serial) ||
        pool_spad_vec.meta.last_sample != bags[b].last_sample[0] ||
        pool_spad_vec.meta.last_feature != FEAT_W'(bags[b].last_feature) ||
        pool_spad_vec.meta.dim != DIM_W'(bags[b].dim) ||
        pool_spad_vec.meta.out_bf16 != bags[b].out_bf16[0] ||
        pool_spad_vec.meta.dense_first != bags[b].dense_first[0]) begin
      error($sformatf("%s: chunk %0d sample description differs", bag_name(b), c));
    end
    if (pool_spad_vec.last_chunk != chunk_last[index][0]) begin
      error($sformatf("%s: chunk %0d last_chunk %0d", bag_name(b), c, pool_spad_vec.last_chunk));
    end
    if (pool_spad_vec.poison != chunk_poison[index][0] ||
        pool_spad_vec.err != err_e'(chunk_err[index])) begin
      error($sformatf(
            "%s: chunk %0d poison %0d err %0d, expected %0d and %0d",
            bag_name(
                b
            ),
            c,
            pool_spad_vec.poison,
            pool_spad_vec.err,
            chunk_poison[index],
            chunk_err[index]
            ));
    end

    // Keep the built lanes of the reference chunk and zero the rest
    for (int lane = 0; lane < POOL_LANES; lane++) begin
      expected[16*lane+:16] = BUILT[lane] ? chunk_data[index][16*lane+:16] : '0;
    end
    if (pool_spad_vec.data !== expected) begin
      int shown = 0;
      error($sformatf("%s: chunk %0d data differs", bag_name(b), c));
      for (int lane = 0; lane < POOL_LANES && shown < 4; lane++) begin
        if (pool_spad_vec.data[16*lane+:16] !== expected[16*lane+:16]) begin
          $display("  lane %0d: %h, expected %h", lane, pool_spad_vec.data[16*lane+:16],
                   expected[16*lane+:16]);
          shown++;
        end
      end
    end

    chunks_done++;
    chunks_seen[b]++;
    if (bags[b].rows > 0 && !chunk_poison[index]) chunks_by_format[bags[b].fmt][bags[b].mode]++;
    if (chunks_done % REPORT_CHUNKS == 0) begin
      $display("pool: %0d of %0d chunks checked, cycle %0d", chunks_done, chunk_data.size(), cycle);
    end
    last_progress = cycle;
    if (c == bags[b].chunks - 1) begin
      if (chunks_seen[b] != bags[b].chunks)
        error($sformatf("%s: last chunk came early", bag_name(b)));
      if (bags[b].rows == 0) empty_by_mode[bags[b].mode]++;
      if (bags[b].poison || chunk_poison[index]) poisoned_bags++;
    end
    if (chunks_seen[b] == bags[b].chunks) bags_done++;
  endfunction

  // Pick the stall mix of the next stretch
  function automatic void pick_pattern(int index);
    case (index % 5)
      0: begin
        issue_percent = 100;
        ready_percent = 100;
      end
      1: begin
        issue_percent = 100;
        ready_percent = 70;
      end
      2: begin
        issue_percent = 60;
        ready_percent = 95;
      end
      3: begin
        issue_percent = 90;
        ready_percent = 30;
      end
      default: begin
        issue_percent = 50 + $urandom_range(50);
        ready_percent = 101;
      end
    endcase
  endfunction

  // One clock edge of the release model and the monitors
  task automatic step();
    logic en = pool_pipe_en;

    if (pool_spad_valid && spad_pool_ready) check_chunk();
    if (deq_pool_valid && en) check_deq();
    if (!en) stall_cycles++;

    if (en) begin
      release_piece();
      stamp++;
    end
    admit();

    if (cycle % PATTERN_CYCLES == 0) pick_pattern(int'(cycle / PATTERN_CYCLES) + $urandom_range(4));
    if (ready_percent > 100) begin
      // long stalls and long runs
      if (ready_hold == 0) begin
        spad_pool_ready <= !spad_pool_ready;
        ready_hold = spad_pool_ready ? $urandom_range(1, 25) : $urandom_range(1, 40);
      end else begin
        ready_hold--;
      end
    end else begin
      spad_pool_ready <= $urandom_range(99) < ready_percent;
    end
  endtask

  function automatic bit finished();
    if (pending_next < bags.size() || window.size() != 0 || bags_done < bags.size()) return 1'b0;
    for (int a = 0; a < NUM_ACC; a++) if (acc_owner[a] >= 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void require(bit condition, string message);
    if (!condition) error($sformatf("coverage: %s", message));
  endfunction

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL pool: no +vectors= file given");
    $display("pool: %0d lanes built, reading %s", LANES, path);
    load(path);
    $display("pool: %0d bags, %0d rows, %0d chunks in %0d phases", bags.size(), row_poison.size(),
             chunk_data.size(), phase_names.size());
    acc_of = new[bags.size() * CHUNKS_MAX];
    chunks_seen = new[bags.size()];
    chunk_seen = new[chunk_data.size()];
    foreach (acc_owner[a]) acc_owner[a] = -1;
    foreach (last_stamp[a, h]) last_stamp[a][h] = -100;
    foreach (last_bag[a, h]) last_bag[a][h] = -1;
    foreach (recent_bags[i]) recent_bags[i] = -1;

    rst_n = 1'b0;
    rob_deq_valid = 1'b0;
    spad_pool_ready = 1'b0;
    pick_pattern(0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("pool: running");
    forever begin
      @(posedge clk);
      cycle++;
      step();
      if (finished()) break;
      if (cycle - last_progress > STALL_LIMIT) begin
        error($sformatf(
              "no progress for %0d cycles, %0d of %0d bags done, %0d admitted",
              STALL_LIMIT,
              bags_done,
              bags.size(),
              pending_next
              ));
        break;
      end
    end

    // Nothing more may come out
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      cycle++;
      step();
    end
    if (deq_ctl_q.size() != 0)
      error($sformatf("%0d pieces never left the dequantizer", deq_ctl_q.size()));

    $display(
        "pool: %0d pieces, %0d checked at the dequantizer, %0d chunks, %0d cycles, %0d stalled",
        pieces_issued, deq_checked, chunks_done, cycle, stall_cycles);
    $display("pool: most bags in four releases: %0d at C=1, %0d at C=2, %0d at C=3, %0d at C=4",
             max_distinct[1], max_distinct[2], max_distinct[3], max_distinct[4]);
    $display("pool: %0d pieces at the minimum spacing, %0d poisoned bags, empty bags %0d/%0d/%0d",
             exact_spacing, poisoned_bags, empty_by_mode[MODE_SUM], empty_by_mode[MODE_MEAN],
             empty_by_mode[MODE_WSUM]);
    $display(
        "pool: %0d handovers at the minimum spacing (%0d/%0d/%0d from sum/mean/weighted), %0d in runs",
        handover_exact, handover_by_mode[MODE_SUM], handover_by_mode[MODE_MEAN],
        handover_by_mode[MODE_WSUM], handover_runs);
    $display("pool: %0d FP32 first rows beside the other half's last piece, %0d split last rows",
             handover_early, split_halves);
    $display("pool: %0d weighted pieces one cycle off a mean chunk's multiplier slot",
             mean_neighbours);
    require(max_distinct[1] == 4, "four bags interleaved at D up to 64");
    require(max_distinct[2] >= 2, "two bags interleaved at D up to 128");
    require(exact_spacing > 0, "pieces at the minimum spacing");
    require(stall_cycles > 0, "stalls of the common enable");
    require(poisoned_bags > 0, "poisoned bags");
    for (int m = 0; m < 3; m++)
    require(handover_by_mode[m] > 0, $sformatf("handover at the minimum spacing from mode %0d", m));
    require(handover_runs > 0, "consecutive handovers of one accumulator at the minimum spacing");
    require(handover_early > 0, "FP32 first row beside the other half's last piece");
    require(split_halves > 0, "FP32 last-row halves split by other pieces");
    require(mean_neighbours > 0, "weighted piece next to a mean multiplier slot");
    for (int m = 0; m < 3; m++)
    require(empty_by_mode[m] > 0, $sformatf("empty bag in mode %0d", m));
    for (int f = 0; f < FORMATS; f++) begin
      $display("pool: format %0d, %0d/%0d/%0d unpoisoned chunks with rows in sum/mean/weighted", f,
               chunks_by_format[f][MODE_SUM], chunks_by_format[f][MODE_MEAN],
               chunks_by_format[f][MODE_WSUM]);
      for (int m = 0; m < MODES; m++)
      require(chunks_by_format[f][m] > 0, $sformatf("format %0d in mode %0d", f, m));
      for (int g = 0; g < 4; g++)
      require(gran_seen[f][g] > 0, $sformatf("format %0d granule %0d", f, g));
    end

    if (errors == 0) $display("PASS pool");
    else $display("FAIL pool: %0d errors", errors);
    $finish;
  end

endmodule
