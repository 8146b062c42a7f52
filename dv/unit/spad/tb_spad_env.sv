// Scratchpad testbench for one build

module tb_spad_env
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = 16,
    parameter int D_MAX = 256,
    parameter int F_MAX = 64,
    parameter int LANES = POOL_LANES,
    parameter int SAMPLES = 60,
    parameter string NAME = "n16"
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   errors
);

  localparam int WORD_ELEMS = POOL_LANES / ARRAY_N;
  localparam int KEPT_ELEMS = LANES / ARRAY_N;
  localparam int CODEWORD_W = 72;
  localparam int CHUNK_BITS = POOL_LANES * 16;
  localparam int FEAT_CHUNKS = (D_MAX + POOL_LANES - 1) / POOL_LANES;
  localparam int CHUNK_IDX_W = ((D_MAX * ARRAY_N + 63) / 64 > 1) ? $clog2(
      (D_MAX * ARRAY_N + 63) / 64
  ) : 1;
  localparam int MAX_OPEN = 3;
  localparam int START_TO_READ = 2;
  localparam int QUIET_CYCLES = 8;
  localparam longint WATCHDOG = 400000;
  localparam logic [31:0] ECC_MAX = 32'hFFFF_FFFF;
  localparam logic [31:0] ECC_PRESET = 32'hFFFF_FFFC;

  // Sample under test, with everything the reference model needs
  class sample_c;
    int index;
    int features;
    int dim;
    int chunks;
    smeta_t meta;
    logic poison[F_MAX];
    logic chunk_poison[F_MAX][FEAT_CHUNKS];
    err_e err[F_MAX];
    logic [CHUNK_BITS-1:0] data[F_MAX][FEAT_CHUNKS];
    logic [CODEWORD_W-1:0] flip[F_MAX][FEAT_CHUNKS];
    sstat_t stat;
    int remaining[$];
    int vectors_done;
    longint start_cycle;
  endclass

  typedef struct {
    int sample;
    int feature;
    int chunk;
  } open_t;

  typedef struct {
    int group;
    int chunk;
    logic [ARRAY_N-1:0] mask;
  } read_op_t;

  typedef struct {
    longint due;
    logic [CHUNK_BITS-1:0] data;
    logic [CHUNK_BITS-1:0] care;
    logic [ARRAY_N-1:0] ue;
  } read_resp_t;

  // DUT ports
  logic pool_spad_valid;
  logic spad_pool_ready;
  pvec_t pool_spad_vec;
  logic [SERIAL_W-1:0] spad_rob_granted;
  logic [SERIAL_W-1:0] spad_rob_written;
  logic spad_ia_start_valid;
  sample_t spad_ia_start;
  logic ia_spad_start_ready;
  logic flat_spad_slot_free;
  logic ia_spad_rd_valid;
  logic ia_spad_rd_slot;
  logic [FEAT_W-1:0] ia_spad_rd_feature;
  logic [CHUNK_IDX_W-1:0] ia_spad_rd_chunk;
  logic [ARRAY_N-1:0] ia_spad_rd_mask;
  logic spad_ia_rd_valid;
  logic [CHUNK_BITS-1:0] spad_ia_rd_data;
  logic [ARRAY_N-1:0] spad_ia_rd_ue;
  logic ia_spad_release;
  logic ia_spad_release_slot;
  logic cmd_spad_inject_arm;
  logic cmd_spad_inject_two;
  logic [6:0] cmd_spad_inject_bit0;
  logic [6:0] cmd_spad_inject_bit1;
  logic spad_cmd_inject_done;
  logic [31:0] spad_cmd_ecc_corrected;
  logic [31:0] spad_cmd_ecc_uncorrected;
  logic [1:0] cmd_spad_ecc_clear;

  fsh_spad #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX),
      .LANES  (LANES)
  ) u_spad (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pool_spad_valid         (pool_spad_valid),
      .spad_pool_ready         (spad_pool_ready),
      .pool_spad_vec           (pool_spad_vec),
      .spad_rob_granted        (spad_rob_granted),
      .spad_rob_written        (spad_rob_written),
      .spad_ia_start_valid     (spad_ia_start_valid),
      .spad_ia_start           (spad_ia_start),
      .ia_spad_start_ready     (ia_spad_start_ready),
      .flat_spad_slot_free     (flat_spad_slot_free),
      .ia_spad_rd_valid        (ia_spad_rd_valid),
      .ia_spad_rd_slot         (ia_spad_rd_slot),
      .ia_spad_rd_feature      (ia_spad_rd_feature),
      .ia_spad_rd_chunk        (ia_spad_rd_chunk),
      .ia_spad_rd_mask         (ia_spad_rd_mask),
      .spad_ia_rd_valid        (spad_ia_rd_valid),
      .spad_ia_rd_data         (spad_ia_rd_data),
      .spad_ia_rd_ue           (spad_ia_rd_ue),
      .ia_spad_release         (ia_spad_release),
      .ia_spad_release_slot    (ia_spad_release_slot),
      .cmd_spad_inject_arm     (cmd_spad_inject_arm),
      .cmd_spad_inject_two     (cmd_spad_inject_two),
      .cmd_spad_inject_bit0    (cmd_spad_inject_bit0),
      .cmd_spad_inject_bit1    (cmd_spad_inject_bit1),
      .spad_cmd_inject_done    (spad_cmd_inject_done),
      .spad_cmd_ecc_corrected  (spad_cmd_ecc_corrected),
      .spad_cmd_ecc_uncorrected(spad_cmd_ecc_uncorrected),
      .cmd_spad_ecc_clear      (cmd_spad_ecc_clear)
  );

  // Reference state
  sample_c samples[SAMPLES];
  open_t open_vecs[$];
  sample_c started[$];
  read_op_t read_ops[$];
  read_resp_t pending[$];
  longint cycle;
  int granted_total;
  int written_total;
  int released_total;
  logic presenting;
  int present_index;
  int gate_mode;
  int gate_mode_left;
  int inject_clear_pending;
  longint ecc_corrected;
  longint ecc_uncorrected;
  longint last_read_cycle;
  logic reader_active;
  longint reader_next;
  int release_delay;
  logic reads_issued;
  logic initial_check_done;
  logic preset_release;
  logic [1:0] saturated;

  // Coverage counters
  int completing_held;
  int injections_single;
  int injections_double;
  int injections_none;
  int reads_total;
  int ue_lanes;
  int corrected_reads;
  int clears;
  int start_to_read_min;
  int clean_last_poisoned;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR spad %s cycle %0d: %s", NAME, cycle, message);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL spad: stopped at the first error");
  endfunction

  function automatic int pick(int bound);
    return (bound <= 1) ? 0 : int'($urandom % bound);
  endfunction

  // Build a sample: F, D, meta, per-feature errors and data
  function automatic sample_c make_sample(int index, int features);
    sample_c s;
    s = new();
    s.index = index;
    s.features = features;
    s.dim = DIM_STEP * (1 + pick(D_MAX / DIM_STEP));
    if (pick(4) == 0) s.dim = D_MAX;
    s.chunks = (s.dim + POOL_LANES - 1) / POOL_LANES;
    s.meta.job = JOB_W'($urandom);
    s.meta.serial = SERIAL_W'(index);
    s.meta.sample = SAMPLE_W'($urandom);
    s.meta.last_sample = 1'($urandom);
    s.meta.last_feature = FEAT_W'(features - 1);
    s.meta.dim = DIM_W'(s.dim / DIM_STEP - 1);
    s.meta.out_bf16 = 1'($urandom);
    s.meta.dense_first = 1'($urandom);
    s.stat = '0;
    for (int f = 0; f < F_MAX; f++) begin
      s.err[f] = ERR_NONE;
      s.poison[f] = 1'b0;
      if (f < features) begin
        if (pick(6) == 0) s.err[f] = err_e'(1 + pick(7));
        s.poison[f] = (s.err[f] != ERR_NONE) ? (pick(8) != 0) : (pick(20) == 0);
        s.remaining.push_back(f);
      end
      for (int c = 0; c < FEAT_CHUNKS; c++) begin
        for (int w = 0; w < CHUNK_BITS / 32; w++) s.data[f][c][w*32+:32] = $urandom;
        s.flip[f][c] = '0;
        s.chunk_poison[f][c] = s.poison[f];
      end

      // Poison one chunk or a random set of chunks, as a cache double error does
      if (s.poison[f] && s.chunks > 1 && pick(2) == 0) begin
        logic any;
        any = 1'b0;
        for (int c = 0; c < s.chunks; c++) begin
          s.chunk_poison[f][c] = pick(3) == 0;
          any |= s.chunk_poison[f][c];
        end
        if (!any) s.chunk_poison[f][pick(s.chunks)] = 1'b1;
        if (!s.chunk_poison[f][s.chunks-1]) clean_last_poisoned++;
      end
    end

    // Expected summary from the written vectors
    for (int f = 0; f < features; f++) begin
      if (s.err[f] != ERR_NONE) begin
        s.stat.errs |= err_bit(s.err[f]);
        if (s.stat.first_err == ERR_NONE) begin
          s.stat.first_err = s.err[f];
          s.stat.first_feature = FEAT_W'(f);
        end
      end
      if (s.poison[f]) s.stat.poisoned += FEAT_CNT_W'(1);
    end
    s.vectors_done = 0;
    return s;
  endfunction

  // Expected response of one read and its ECC counts
  function automatic read_resp_t expect_read(sample_c s, read_op_t op, output int singles,
                                             output int doubles);
    read_resp_t resp;
    int word;
    int chunk;
    int flips;
    resp.data = '0;
    resp.care = '0;
    resp.ue = '0;
    singles = 0;
    doubles = 0;
    word = op.chunk % ARRAY_N;
    chunk = op.chunk / ARRAY_N;
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      int f;
      f = op.group + lane;
      resp.care[lane*WORD_ELEMS*16+:WORD_ELEMS*16] = '1;
      if (!op.mask[lane]) continue;
      flips = (word == 0) ? $countones(s.flip[f][chunk]) : 0;
      if (flips == 1) singles++;
      if (flips == 2) doubles++;
      if (flips == 2) begin
        resp.ue[lane] = 1'b1;
        for (int e = 0; e < KEPT_ELEMS; e++) begin
          resp.data[(lane*WORD_ELEMS+e)*16+:16] = BF16_QNAN;
        end
        continue;
      end
      // A reduced build reads zero in the elements it does not keep
      for (int e = 0; e < KEPT_ELEMS; e++) begin
        int element;
        element = chunk * POOL_LANES + word * WORD_ELEMS + e;
        resp.data[(lane*WORD_ELEMS+e)*16+:16] = s.data[f][chunk][(word*WORD_ELEMS+e)*16+:16];
        if (element >= s.dim) resp.care[(lane*WORD_ELEMS+e)*16+:16] = '0;
      end
    end
    return resp;
  endfunction

  // List the reads of a sample: every group chunk once, some again
  function automatic void plan_reads(sample_c s);
    int group_chunks;
    read_op_t op;
    read_ops.delete();
    group_chunks = (s.dim + WORD_ELEMS - 1) / WORD_ELEMS;
    for (int g = 0; g < s.features; g += ARRAY_N) begin
      for (int k = 0; k < group_chunks; k++) begin
        op.group = g;
        op.chunk = k;
        op.mask  = '0;
        for (int lane = 0; lane < ARRAY_N; lane++) op.mask[lane] = (g + lane) < s.features;
        if (pick(5) == 0) op.mask &= ARRAY_N'($urandom);
        read_ops.push_back(op);
        if (pick(8) == 0) read_ops.push_back(op);
      end
    end
  endfunction

  // Map a vector chunk onto the port
  function automatic pvec_t vec_of(open_t o);
    pvec_t   v;
    sample_c s;
    s = samples[o.sample];
    v.meta = s.meta;
    v.feature = FEAT_W'(o.feature);
    v.chunk = CHUNK_W'(o.chunk);
    v.last_chunk = o.chunk == s.chunks - 1;
    v.poison = s.chunk_poison[o.feature][o.chunk];
    v.err = (s.poison[o.feature] && !v.poison) ? ERR_NONE : s.err[o.feature];
    v.data = s.data[o.feature][o.chunk];
    return v;
  endfunction

  // Open a vector of an owned sample, keeping the last bag behind earlier samples
  function automatic void open_vector();
    for (int k = written_total; k < granted_total && k < SAMPLES; k++) begin
      sample_c s;
      int choices[$];
      s = samples[k];
      foreach (s.remaining[i]) begin
        if (s.remaining[i] != s.features - 1 || written_total >= k) choices.push_back(i);
      end
      if (choices.size() == 0) continue;
      if (k > written_total && pick(2) == 0) continue;
      begin
        int slot;
        open_t o;
        slot = choices[pick(choices.size())];
        o.sample = k;
        o.feature = s.remaining[slot];
        o.chunk = 0;
        s.remaining.delete(slot);
        open_vecs.push_back(o);
        return;
      end
    end
  endfunction

  // Drive the start gate levels in phases
  task automatic drive_gate();
    if (gate_mode_left == 0) begin
      gate_mode = pick(5);
      gate_mode_left = 20 + pick(60);
    end
    gate_mode_left--;
    case (gate_mode)
      0: begin
        ia_spad_start_ready = 1'b1;
        flat_spad_slot_free = 1'b1;
      end
      1: begin
        ia_spad_start_ready = 1'($urandom);
        flat_spad_slot_free = 1'($urandom);
      end
      2: begin
        ia_spad_start_ready = 1'b0;
        flat_spad_slot_free = 1'b1;
      end
      3: begin
        ia_spad_start_ready = 1'b1;
        flat_spad_slot_free = 1'b0;
      end
      default: begin
        ia_spad_start_ready = pick(4) != 0;
        flat_spad_slot_free = pick(4) != 0;
      end
    endcase
  endtask

  // Arm an injection now and then, as the register would
  task automatic drive_inject();
    if (inject_clear_pending != 0) begin
      cmd_spad_inject_arm  = 1'b0;
      inject_clear_pending = 0;
    end
    if (!cmd_spad_inject_arm && initial_check_done && pick(40) == 0) begin
      cmd_spad_inject_arm = 1'b1;
      cmd_spad_inject_two = 1'($urandom);
      cmd_spad_inject_bit0 = (pick(16) == 0) ?
          7'(72 + pick(56)) : (pick(4) == 0) ? 7'(64 + pick(8)) : 7'(pick(64));
      cmd_spad_inject_bit1 = (pick(16) == 0) ?
          7'(72 + pick(56)) : (pick(4) == 0) ? 7'(64 + pick(8)) : 7'(pick(64));
    end
  endtask

  // Flip mask of the armed register, positions past 71 flip nothing
  function automatic logic [CODEWORD_W-1:0] armed_flip();
    logic [CODEWORD_W-1:0] mask;
    mask = '0;
    if (cmd_spad_inject_bit0 < CODEWORD_W) mask[cmd_spad_inject_bit0] = 1'b1;
    if (cmd_spad_inject_two && cmd_spad_inject_bit1 < CODEWORD_W) mask[cmd_spad_inject_bit1] = 1'b1;
    return mask;
  endfunction

  // Present a chunk, holding a refused one
  task automatic drive_pool();
    if (!presenting) begin
      if (open_vecs.size() < MAX_OPEN && pick(3) != 0) open_vector();
      if (open_vecs.size() != 0 && pick(5) != 0) begin
        presenting = 1'b1;
        present_index = pick(open_vecs.size());
      end
    end
    pool_spad_valid = presenting;
    if (presenting) begin
      pool_spad_vec = vec_of(open_vecs[present_index]);
    end else if (pick(2) == 0) begin
      pool_spad_vec = pvec_t'({$urandom, $urandom, $urandom, $urandom});
    end
  endtask

  // Issue array-style reads of the oldest started sample
  task automatic drive_reader();
    ia_spad_rd_valid = 1'b0;
    ia_spad_release  = 1'b0;
    if (!reader_active && started.size() != 0) begin
      reader_active = 1'b1;
      plan_reads(started[0]);
      reader_next   = started[0].start_cycle + START_TO_READ + ((pick(3) == 0) ? 0 : pick(4));
      release_delay = 1 + pick(SPAD_RD_LAT + 3);
    end
    if (!reader_active || cycle < reader_next) return;
    if (read_ops.size() != 0) begin
      read_op_t op;
      read_resp_t resp;
      int singles;
      int doubles;
      if (pick(4) == 0) return;
      op = read_ops.pop_front();
      if (cycle - started[0].start_cycle < start_to_read_min) begin
        start_to_read_min = int'(cycle - started[0].start_cycle);
      end
      ia_spad_rd_valid = 1'b1;
      ia_spad_rd_slot = started[0].meta.serial[0];
      ia_spad_rd_feature = FEAT_W'(op.group);
      ia_spad_rd_chunk = CHUNK_IDX_W'(op.chunk);
      ia_spad_rd_mask = op.mask;
      resp = expect_read(started[0], op, singles, doubles);
      resp.due = cycle + SPAD_RD_LAT;
      pending.push_back(resp);
      ecc_corrected = (ecc_corrected + singles > ECC_MAX) ? ECC_MAX : ecc_corrected + singles;
      ecc_uncorrected = (ecc_uncorrected + doubles > ECC_MAX) ? ECC_MAX : ecc_uncorrected + doubles;
      if (singles != 0) corrected_reads++;
      ue_lanes += $countones(resp.ue);
      reads_total++;
      last_read_cycle = cycle;
      reader_next = cycle + 1;
      return;
    end
    if (release_delay > 1) begin
      release_delay--;
      return;
    end
    ia_spad_release = 1'b1;
    ia_spad_release_slot = started[0].meta.serial[0];
    started.delete(0);
    reader_active = 1'b0;
    released_total++;
  endtask

  // Compare read responses with the model
  task automatic check_reads();
    if (pending.size() != 0 && pending[0].due < cycle) begin
      error("read response missing");
      void'(pending.pop_front());
    end
    if (spad_ia_rd_valid) begin
      read_resp_t resp;
      if (pending.size() == 0 || pending[0].due != cycle) begin
        error("read response without a request due now");
        return;
      end
      resp = pending.pop_front();
      if (spad_ia_rd_ue !== resp.ue) begin
        error($sformatf("ue %b, expected %b", spad_ia_rd_ue, resp.ue));
      end
      if ((spad_ia_rd_data & resp.care) !== (resp.data & resp.care)) begin
        for (int e = 0; e < POOL_LANES; e++) begin
          if ((spad_ia_rd_data[e*16+:16] & resp.care[e*16+:16]) !==
              (resp.data[e*16+:16] & resp.care[e*16+:16])) begin
            error($sformatf(
                  "read element %0d (lane %0d) is %h, expected %h",
                  e,
                  e / WORD_ELEMS,
                  spad_ia_rd_data[e*16+:16],
                  resp.data[e*16+:16]
                  ));
            break;
          end
        end
      end
    end
  endtask

  // Check the counters once no read is in flight
  task automatic check_counters();
    if (pending.size() != 0 || cycle - last_read_cycle <= QUIET_CYCLES) return;
    if (spad_cmd_ecc_corrected !== 32'(ecc_corrected)) begin
      error($sformatf("corrected count %0d, expected %0d", spad_cmd_ecc_corrected, ecc_corrected));
      ecc_corrected = spad_cmd_ecc_corrected;
    end
    if (spad_cmd_ecc_uncorrected !== 32'(ecc_uncorrected)) begin
      error($sformatf(
            "uncorrected count %0d, expected %0d", spad_cmd_ecc_uncorrected, ecc_uncorrected));
      ecc_uncorrected = spad_cmd_ecc_uncorrected;
    end
    if (spad_cmd_ecc_corrected === ECC_MAX && ecc_corrected == ECC_MAX) saturated[0] = 1'b1;
    if (spad_cmd_ecc_uncorrected === ECC_MAX && ecc_uncorrected == ECC_MAX) saturated[1] = 1'b1;
  endtask

  // Clear the counters at quiet moments
  task automatic drive_clear();
    cmd_spad_ecc_clear = '0;
    if (pending.size() != 0 || cycle - last_read_cycle <= QUIET_CYCLES) return;
    if (!initial_check_done || preset_release) return;
    if (ecc_corrected == ECC_MAX || ecc_uncorrected == ECC_MAX) begin
      cmd_spad_ecc_clear = {ecc_uncorrected == ECC_MAX, ecc_corrected == ECC_MAX};
    end else if (pick(300) == 0) begin
      cmd_spad_ecc_clear = 2'(1 + pick(3)) & saturated;
    end
    if (cmd_spad_ecc_clear == '0) return;
    if (cmd_spad_ecc_clear[0]) ecc_corrected = 0;
    if (cmd_spad_ecc_clear[1]) ecc_uncorrected = 0;
    clears++;
  endtask

  // Judge the handshakes of the coming edge
  task automatic settle_edge();
    logic fire;
    logic completing;
    logic expect_ready;
    open_t o;
    sample_c s;

    fire = pool_spad_valid && spad_pool_ready;
    completing = 1'b0;
    if (presenting) begin
      o = open_vecs[present_index];
      s = samples[o.sample];
      completing = o.chunk == s.chunks - 1 && s.vectors_done == s.features - 1;
      expect_ready = !completing || (ia_spad_start_ready && flat_spad_slot_free);
      if (spad_pool_ready !== expect_ready) begin
        error($sformatf(
              "ready %b, expected %b (completing %b)", spad_pool_ready, expect_ready, completing));
      end
      if (!fire && completing) completing_held++;
    end

    if (spad_cmd_inject_done !== (fire && cmd_spad_inject_arm)) begin
      error(
          $sformatf(
          "inject done %b with write %b and arm %b", spad_cmd_inject_done, fire, cmd_spad_inject_arm
          ));
    end
    if (spad_ia_start_valid !== (fire && completing)) begin
      error($sformatf("start valid %b, expected %b", spad_ia_start_valid, fire && completing));
    end

    if (fire) begin
      if (cmd_spad_inject_arm) begin
        logic [CODEWORD_W-1:0] mask;
        mask = armed_flip();
        s.flip[o.feature][o.chunk] = mask;
        case ($countones(
            mask
        ))
          0: injections_none++;
          1: injections_single++;
          default: injections_double++;
        endcase
        inject_clear_pending = 1;
      end
      if (completing) begin
        if (spad_ia_start.meta !== s.meta) begin
          error($sformatf("start meta %h, expected %h", spad_ia_start.meta, s.meta));
        end
        if (spad_ia_start.stat !== s.stat) begin
          error($sformatf("start stat %h, expected %h", spad_ia_start.stat, s.stat));
        end
        s.start_cycle = cycle;
        started.push_back(s);
        written_total++;
        if (written_total % 10 == 0) begin
          $display("spad %s: %0d of %0d samples started, %0d reads", NAME, written_total, SAMPLES,
                   reads_total);
        end
      end
      if (o.chunk == s.chunks - 1) begin
        s.vectors_done++;
        open_vecs.delete(present_index);
      end else begin
        open_vecs[present_index].chunk++;
      end
      presenting = 1'b0;
    end
    if (ia_spad_release) granted_total++;
  endtask

  // Main loop
  initial begin
    finished = 1'b0;
    errors = 0;
    cycle = 0;
    pool_spad_valid = 1'b0;
    pool_spad_vec = '0;
    ia_spad_start_ready = 1'b0;
    flat_spad_slot_free = 1'b0;
    ia_spad_rd_valid = 1'b0;
    ia_spad_rd_slot = 1'b0;
    ia_spad_rd_feature = '0;
    ia_spad_rd_chunk = '0;
    ia_spad_rd_mask = '0;
    ia_spad_release = 1'b0;
    ia_spad_release_slot = 1'b0;
    cmd_spad_inject_arm = 1'b0;
    cmd_spad_inject_two = 1'b0;
    cmd_spad_inject_bit0 = '0;
    cmd_spad_inject_bit1 = '0;
    cmd_spad_ecc_clear = '0;
    granted_total = 2;
    written_total = 0;
    released_total = 0;
    presenting = 1'b0;
    gate_mode_left = 0;
    inject_clear_pending = 0;
    ecc_corrected = 0;
    ecc_uncorrected = 0;
    last_read_cycle = 0;
    reader_active = 1'b0;
    initial_check_done = 1'b0;
    start_to_read_min = 1000;
    clean_last_poisoned = 0;
    preset_release = 1'b0;
    saturated = '0;

    // Start from random contents with F = 2 and F = 17
    for (int k = 0; k < SAMPLES; k++) begin
      int features;
      features = 2 + pick(F_MAX - 1);
      case (pick(
          4
      ))
        0: features = F_MAX;
        1: features = 2 + pick(ARRAY_N);
        default: ;
      endcase
      if (features > F_MAX) features = F_MAX;
      if (k == 0) features = 2;
      if (k == 1) features = (F_MAX >= 17) ? 17 : F_MAX;
      samples[k] = make_sample(k, features);
    end
    $display("spad %s: N %0d, D_MAX %0d, F_MAX %0d, %0d samples", NAME, ARRAY_N, D_MAX, F_MAX,
             SAMPLES);

    wait (rst_n === 1'b0);
    @(negedge clk);
    if (spad_pool_ready !== 1'b0) error("ready high in reset");
    wait (rst_n === 1'b1);

    while (released_total < SAMPLES || pending.size() != 0 ||
           cycle - last_read_cycle <= QUIET_CYCLES) begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        error($sformatf(
              "time-out with %0d samples started and %0d released", written_total, released_total));
        break;
      end

      // Observe the last edge
      if (spad_rob_granted !== SERIAL_W'(granted_total)) begin
        error($sformatf("granted %0d, expected %0d", spad_rob_granted, granted_total % 8));
      end
      if (spad_rob_written !== SERIAL_W'(written_total)) begin
        error($sformatf("written %0d, expected %0d", spad_rob_written, written_total % 8));
      end
      check_reads();
      check_counters();
      if (!initial_check_done && released_total >= 2 && pending.size() == 0 &&
          cycle - last_read_cycle > QUIET_CYCLES) begin
        if (spad_cmd_ecc_corrected != 0 || spad_cmd_ecc_uncorrected != 0) begin
          error("ECC counts raised by random contents at F = 2 and F = 17");
        end else begin
          $display("spad %s: F = 2 and F = 17 from random contents left the counters at zero",
                   NAME);
        end
        initial_check_done = 1'b1;

        // Preset the counters close to the top so that they saturate
        force u_spad.spad_cmd_ecc_corrected = ECC_PRESET;
        force u_spad.spad_cmd_ecc_uncorrected = ECC_PRESET;
        ecc_corrected   = ECC_PRESET;
        ecc_uncorrected = ECC_PRESET;
        preset_release  = 1'b1;
      end else if (preset_release) begin
        release u_spad.spad_cmd_ecc_corrected;
        release u_spad.spad_cmd_ecc_uncorrected;
        preset_release = 1'b0;
      end

      // Drive the next edge
      drive_gate();
      drive_inject();
      drive_pool();
      drive_reader();
      drive_clear();
      #1;
      settle_edge();
    end

    $display("spad %s: %0d reads, %0d single and %0d double flips, %0d flips out of range", NAME,
             reads_total, injections_single, injections_double, injections_none);
    $display("spad %s: %0d reads corrected, %0d lanes uncorrectable, %0d counter clears", NAME,
             corrected_reads, ue_lanes, clears);
    $display("spad %s: completing write held %0d cycles, first read %0d cycles after its start",
             NAME, completing_held, start_to_read_min);
    $display("spad %s: counters saturated %b, %0d poisoned vectors with a clean last chunk", NAME,
             saturated, clean_last_poisoned);
    if (injections_single == 0 || injections_double == 0 || completing_held == 0 ||
        corrected_reads == 0 || ue_lanes == 0 || clears == 0 || saturated != 2'b11 ||
        clean_last_poisoned == 0) begin
      error("coverage goal missed");
    end
    finished = 1'b1;
  end

endmodule
