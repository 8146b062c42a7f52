// Interaction array testbench

module tb_ia;
  import fsh_pkg::*;
  import fsh_spec_pkg::*;

  parameter int ARRAY_N = 16;
  parameter int D_MAX = 256;
  parameter int F_MAX = 64;

  localparam int CHUNK_ELEMS = 64 / ARRAY_N;
  localparam int CHUNK_IDX_W = ((D_MAX * ARRAY_N + 63) / 64 > 1) ? $clog2(
      (D_MAX * ARRAY_N + 63) / 64
  ) : 1;
  localparam int CHUNK_BITS = 64 * 16;
  localparam int SLOT_ELEMS = (D_MAX + CHUNK_ELEMS - 1) / CHUNK_ELEMS * CHUNK_ELEMS;
  localparam int LATENCY_K = spec_latency_k(ARRAY_N);
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 400;
  localparam int MAX_ERRORS = 20;

  fsh_spec_k_check #(
      .ARRAY_N(ARRAY_N),
      .NAME   ("tb_ia")
  ) u_spec_k_check ();

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Design under test
  logic spad_ia_start_valid;
  sample_t spad_ia_start;
  logic ia_spad_start_ready;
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
  logic ia_flat_start_valid;
  sample_t ia_flat_start;
  logic ia_flat_row_valid;
  logic [FEAT_W-1:0] ia_flat_row_feature;
  logic [FEAT_W-1:0] ia_flat_row_col;
  logic [ARRAY_N-1:0] ia_flat_row_mask;
  logic [ARRAY_N*32-1:0] ia_flat_row_data;
  logic ia_flat_dense_valid;
  logic [7:0] ia_flat_dense_index;
  logic [15:0] ia_flat_dense_data;
  logic ia_flat_done_valid;
  sstat_t ia_flat_done;

  fsh_ia #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_ia_start_valid (spad_ia_start_valid),
      .spad_ia_start       (spad_ia_start),
      .ia_spad_start_ready (ia_spad_start_ready),
      .ia_spad_rd_valid    (ia_spad_rd_valid),
      .ia_spad_rd_slot     (ia_spad_rd_slot),
      .ia_spad_rd_feature  (ia_spad_rd_feature),
      .ia_spad_rd_chunk    (ia_spad_rd_chunk),
      .ia_spad_rd_mask     (ia_spad_rd_mask),
      .spad_ia_rd_valid    (spad_ia_rd_valid),
      .spad_ia_rd_data     (spad_ia_rd_data),
      .spad_ia_rd_ue       (spad_ia_rd_ue),
      .ia_spad_release     (ia_spad_release),
      .ia_spad_release_slot(ia_spad_release_slot),
      .ia_flat_start_valid (ia_flat_start_valid),
      .ia_flat_start       (ia_flat_start),
      .ia_flat_row_valid   (ia_flat_row_valid),
      .ia_flat_row_feature (ia_flat_row_feature),
      .ia_flat_row_col     (ia_flat_row_col),
      .ia_flat_row_mask    (ia_flat_row_mask),
      .ia_flat_row_data    (ia_flat_row_data),
      .ia_flat_dense_valid (ia_flat_dense_valid),
      .ia_flat_dense_index (ia_flat_dense_index),
      .ia_flat_dense_data  (ia_flat_dense_data),
      .ia_flat_done_valid  (ia_flat_done_valid),
      .ia_flat_done        (ia_flat_done)
  );

  // One sample of the vector file
  class sample_c;
    int f;
    int d;
    int tiles;
    int reads;
    bit early;
    int gap;
    sample_t token;
    sstat_t expect_stat;
    logic [15:0] x[];
    int ue_feature[$];
    int ue_chunk[$];
    logic [15:0] dense[];
    logic [31:0] pairs[];
    bit seen[];
    int pairs_seen;
    int start_cycle;
    int reads_seen;
    bit released;
    int dense_seen;
  endclass

  sample_c samples[$];
  int errors;
  int cycle;
  bit checking;

  function automatic void error(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR ia cycle %0d: %s", cycle, message);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL ia: stopped at the first error");
  endfunction

  function automatic int pair_index(int f, int i, int j);
    return i * f - i * (i + 1) / 2 + (j - i - 1);
  endfunction

  // Read the vectors
  function automatic void expect_word(int fd, string word);
    string got;
    if ($fscanf(fd, " %s", got) != 1 || got != word) begin
      $display("ERROR ia: vector file expected '%s', found '%s'", word, got);
      $fatal(1, "FAIL ia: unreadable vector file");
    end
  endfunction

  function automatic int read_int(int fd, bit hex);
    int value;
    int count;
    if (hex) count = $fscanf(fd, " %h", value);
    else count = $fscanf(fd, " %d", value);
    if (count != 1) $fatal(1, "FAIL ia: vector file ends early");
    return value;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    int count;
    int ue_count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL ia: cannot open %s", path);
    expect_word(fd, "samples");
    count = read_int(fd, 0);
    for (int s = 0; s < count; s++) begin
      sample_c rec = new();
      expect_word(fd, "sample");
      rec.f = read_int(fd, 0);
      rec.d = read_int(fd, 0);
      rec.tiles = read_int(fd, 0);
      rec.reads = read_int(fd, 0);
      rec.early = read_int(fd, 0) != 0;
      rec.gap = read_int(fd, 0);
      if (rec.f < 2 || rec.f > F_MAX || rec.d < DIM_STEP || rec.d > D_MAX) begin
        $fatal(1, "FAIL ia: sample %0d has F %0d D %0d outside this build", s, rec.f, rec.d);
      end
      expect_word(fd, "meta");
      rec.token = '0;
      rec.token.meta.job = JOB_W'(read_int(fd, 0));
      rec.token.meta.serial = SERIAL_W'(read_int(fd, 0));
      rec.token.meta.sample = SAMPLE_W'(read_int(fd, 0));
      rec.token.meta.last_sample = 1'(read_int(fd, 0));
      rec.token.meta.last_feature = FEAT_W'(rec.f - 1);
      rec.token.meta.dim = DIM_W'(read_int(fd, 0));
      rec.token.meta.out_bf16 = 1'(read_int(fd, 0));
      rec.token.meta.dense_first = 1'(read_int(fd, 0));
      expect_word(fd, "stat");
      rec.token.stat.errs = ERR_KINDS'(read_int(fd, 0));
      rec.token.stat.first_err = err_e'(read_int(fd, 0));
      rec.token.stat.first_feature = FEAT_W'(read_int(fd, 0));
      rec.token.stat.poisoned = FEAT_CNT_W'(read_int(fd, 0));
      expect_word(fd, "expect");
      rec.expect_stat.errs = ERR_KINDS'(read_int(fd, 0));
      rec.expect_stat.first_err = err_e'(read_int(fd, 0));
      rec.expect_stat.first_feature = FEAT_W'(read_int(fd, 0));
      rec.expect_stat.poisoned = FEAT_CNT_W'(read_int(fd, 0));
      expect_word(fd, "x");
      rec.x = new[rec.f * rec.d];
      foreach (rec.x[k]) rec.x[k] = 16'(read_int(fd, 1));
      expect_word(fd, "ue");
      ue_count = read_int(fd, 0);
      for (int w = 0; w < ue_count; w++) begin
        rec.ue_feature.push_back(read_int(fd, 0));
        rec.ue_chunk.push_back(read_int(fd, 0));
      end
      expect_word(fd, "dense");
      rec.dense = new[rec.d];
      foreach (rec.dense[k]) rec.dense[k] = 16'(read_int(fd, 1));
      expect_word(fd, "r");
      rec.pairs = new[rec.f * (rec.f - 1) / 2];
      foreach (rec.pairs[k]) rec.pairs[k] = read_int(fd, 1);
      rec.seen = new[rec.pairs.size()];
      rec.start_cycle = -1;
      samples.push_back(rec);
    end
    $fclose(fd);
  endtask

  // Behavioural scratchpad: two slots, garbage outside each sample
  logic [15:0] slot_data[2][F_MAX][SLOT_ELEMS];
  bit slot_ue[2][F_MAX][SLOT_ELEMS/CHUNK_ELEMS];
  int slot_owner[2];

  function automatic logic [15:0] garbage();
    logic [15:0] value;
    value = 16'($urandom);
    if ($urandom_range(15) == 0) value = 16'h7f81;
    return value;
  endfunction

  task automatic fill_slot(int s);
    sample_c rec = samples[s];
    int slot = s % 2;
    for (int feature = 0; feature < F_MAX; feature++) begin
      for (int elem = 0; elem < SLOT_ELEMS; elem++) begin
        if (feature < rec.f && elem < rec.d)
          slot_data[slot][feature][elem] = rec.x[feature*rec.d+elem];
        else slot_data[slot][feature][elem] = garbage();
      end
      for (int chunk = 0; chunk < SLOT_ELEMS / CHUNK_ELEMS; chunk++)
      slot_ue[slot][feature][chunk] = 0;
    end
    foreach (rec.ue_feature[w]) slot_ue[slot][rec.ue_feature[w]][rec.ue_chunk[w]] = 1;
    slot_owner[slot] = s;
  endtask

  // Responses due in later cycles
  typedef struct {
    int due;
    logic [CHUNK_BITS-1:0] data;
    logic [ARRAY_N-1:0] ue;
  } response_t;

  response_t responses[$];

  function automatic void serve_read();
    response_t resp;
    int slot = int'(ia_spad_rd_slot);
    int owner = slot_owner[slot];
    sample_c rec;
    int feature = int'(ia_spad_rd_feature);
    int chunk = int'(ia_spad_rd_chunk);
    if (owner < 0) begin
      error($sformatf("read of empty slot %0d", slot));
      return;
    end
    rec = samples[owner];
    if (rec.released) error($sformatf("sample %0d read after its release", owner));
    if (rec.start_cycle < 0 || cycle <= rec.start_cycle) begin
      error($sformatf("sample %0d read before its start", owner));
    end
    if (feature % ARRAY_N != 0 || feature >= rec.f)
      error($sformatf("read of feature %0d", feature));
    if (chunk * CHUNK_ELEMS >= rec.d) error($sformatf("read of chunk %0d at D %0d", chunk, rec.d));
    rec.reads_seen++;
    resp.due  = cycle + SPAD_RD_LAT;
    resp.data = '0;
    resp.ue   = '0;
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      bit inside_f = feature + lane < rec.f;
      if (ia_spad_rd_mask[lane] != inside_f) begin
        error($sformatf("read mask %b at feature %0d, F %0d", ia_spad_rd_mask, feature, rec.f));
      end
      if (ia_spad_rd_mask[lane] && feature + lane < F_MAX) begin
        resp.ue[lane] = slot_ue[slot][feature+lane][chunk];
        for (int elem = 0; elem < CHUNK_ELEMS; elem++) begin
          resp.data[(lane*CHUNK_ELEMS+elem)*16+:16] =
              resp.ue[lane] ? BF16_QNAN : slot_data[slot][feature+lane][chunk*CHUNK_ELEMS+elem];
        end
      end
    end
    responses.push_back(resp);
  endfunction

  // Drive responses in their due cycle
  always @(negedge clk) begin
    spad_ia_rd_valid <= 1'b0;
    spad_ia_rd_data  <= '0;
    spad_ia_rd_ue    <= '0;
    if (responses.size() > 0 && responses[0].due == cycle) begin
      spad_ia_rd_valid <= 1'b1;
      spad_ia_rd_data  <= responses[0].data;
      spad_ia_rd_ue    <= responses[0].ue;
      void'(responses.pop_front());
    end
  end

  // Start gate model: free once the previous sample's tiles have run
  int free_cycle;
  int next_flat;
  int next_dense;
  int next_done;
  int last_start;

  // Cases the run must have met
  int seen_back_to_back;
  int seen_late;
  int seen_ue_first;
  int seen_ue_behind;
  int seen_negative_zero;
  int seen_nan;
  int seen_infinity;
  int seen_subnormal;
  bit seen_f[F_MAX+1];

  function automatic void check_outputs();
    sample_c rec;

    // Gate
    if (ia_spad_start_ready !== (cycle >= free_cycle)) begin
      error($sformatf(
            "start ready %b, expected %b (free from cycle %0d)",
            ia_spad_start_ready,
            cycle >= free_cycle,
            free_cycle
            ));
    end

    // Sample starts
    if (spad_ia_start_valid) begin
      int s = last_start + 1;
      rec = samples[s];
      if (!ia_spad_start_ready) error("start presented without ready");
      if (s > 0 && rec.early && cycle != samples[s-1].start_cycle +
          samples[s-1].tiles * samples[s-1].d) begin
        error($sformatf("early sample %0d started at %0d, gap after sample %0d", s, cycle, s - 1));
      end
      if (s > 0 && cycle == free_cycle) seen_back_to_back++;
      if (!rec.early) seen_late++;
      rec.start_cycle = cycle;
      free_cycle = cycle + rec.tiles * rec.d;
      last_start = s;
    end

    if (ia_spad_rd_valid) serve_read();

    if (ia_spad_release) begin
      int owner = slot_owner[int'(ia_spad_release_slot)];
      if (owner < 0 || samples[owner].released) begin
        error($sformatf("release of slot %0d without a reading sample", ia_spad_release_slot));
      end else begin
        rec = samples[owner];
        rec.released = 1;
        if (rec.reads_seen != rec.reads) begin
          error(
              $sformatf(
              "sample %0d released after %0d reads, expected %0d", owner, rec.reads_seen, rec.reads
              ));
        end
      end
    end

    // Sample start and dense copy to the flatten unit
    if (ia_flat_start_valid) begin
      if (next_flat > last_start) begin
        error("flatten start without a sample");
      end else begin
        rec = samples[next_flat];
        if (ia_flat_start !== rec.token)
          error($sformatf("sample %0d flatten token differs", next_flat));
        if (next_flat > 0 && samples[next_flat-1].dense_seen != samples[next_flat-1].d) begin
          error($sformatf(
                "sample %0d had %0d dense elements", next_flat - 1, samples[next_flat-1].dense_seen
                ));
        end
        next_dense = next_flat;
        next_flat++;
      end
    end
    if (ia_flat_dense_valid) begin
      rec = samples[next_dense];
      if (int'(ia_flat_dense_index) != rec.dense_seen || rec.dense_seen >= rec.d) begin
        error($sformatf(
              "sample %0d dense index %0d, expected %0d",
              next_dense,
              ia_flat_dense_index,
              rec.dense_seen
              ));
      end else if (ia_flat_dense_data !== rec.dense[rec.dense_seen]) begin
        error($sformatf(
              "sample %0d dense element %0d is %h, expected %h",
              next_dense,
              ia_flat_dense_index,
              ia_flat_dense_data,
              rec.dense[rec.dense_seen]
              ));
      end
      rec.dense_seen++;
    end

    // Tile rows of the oldest unfinished sample
    if (ia_flat_row_valid) begin
      if (next_done >= next_flat) begin
        error("tile row without a started sample");
      end else begin
        int i = int'(ia_flat_row_feature);
        int col = int'(ia_flat_row_col);
        rec = samples[next_done];
        if (col % ARRAY_N != 0) error($sformatf("tile row column %0d", col));
        for (int lane = 0; lane < ARRAY_N; lane++) begin
          int j = col + lane;
          bit valid_pair = i < j && j < rec.f;
          if (ia_flat_row_mask[lane] != valid_pair) begin
            error($sformatf(
                  "sample %0d row %0d col %0d mask %b", next_done, i, col, ia_flat_row_mask));
            break;
          end
          if (valid_pair) begin
            int index = pair_index(rec.f, i, j);
            logic [31:0] got = ia_flat_row_data[lane*32+:32];
            if (rec.seen[index])
              error($sformatf("sample %0d pair (%0d, %0d) twice", next_done, i, j));
            rec.seen[index] = 1;
            rec.pairs_seen++;
            if (got == 32'h8000_0000) seen_negative_zero++;
            if (got == FP32_QNAN) seen_nan++;
            if (got[30:0] == 31'h7f80_0000) seen_infinity++;
            if (got[30:23] == '0 && got[22:0] != '0) seen_subnormal++;
            if (got !== rec.pairs[index]) begin
              error($sformatf(
                    "sample %0d pair (%0d, %0d) is %h, expected %h",
                    next_done,
                    i,
                    j,
                    got,
                    rec.pairs[index]
                    ));
            end
          end
        end
      end
    end

    // Sample done with its last row
    if (ia_flat_done_valid) begin
      if (next_done >= next_flat) begin
        error("done without a started sample");
      end else begin
        int latency;
        int expected;
        rec = samples[next_done];
        // Add the flatten unit's write delay, because the output buffer is not in this testbench
        latency = cycle - rec.start_cycle + FLAT_WR_DELAY;
        expected = rec.tiles * rec.d + (rec.f - 2) % ARRAY_N + LATENCY_K;
        if (!ia_flat_row_valid) error($sformatf("sample %0d done without its last row", next_done));
        if (rec.pairs_seen != rec.pairs.size()) begin
          error(
              $sformatf(
              "sample %0d done after %0d of %0d pairs", next_done, rec.pairs_seen, rec.pairs.size()
              ));
        end
        if (ia_flat_done !== rec.expect_stat) begin
          error($sformatf(
                "sample %0d status %p, expected %p", next_done, ia_flat_done, rec.expect_stat));
        end
        if (latency != expected) begin
          error($sformatf(
                "sample %0d F %0d D %0d latency %0d, expected %0d",
                next_done,
                rec.f,
                rec.d,
                latency,
                expected
                ));
        end
        seen_f[rec.f] = 1;
        if (rec.ue_feature.size() > 0 && rec.expect_stat.first_err == ERR_ECC_UE) seen_ue_first++;
        if (rec.ue_feature.size() > 0 && rec.expect_stat.first_err != ERR_ECC_UE) seen_ue_behind++;
        if (next_done % 10 == 0 || next_done == samples.size() - 1) begin
          $display("ia: sample %0d done, F %0d D %0d, %0d tiles, latency %0d", next_done, rec.f,
                   rec.d, rec.tiles, latency);
        end
        next_done++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (checking) check_outputs();
    cycle <= cycle + 1;
  end

  // Fill slots and present starts
  initial begin
    string path;
    int total_cycles;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL ia: no +vectors file");
    load_vectors(path);
    total_cycles = 0;
    foreach (samples[s]) total_cycles += samples[s].tiles * samples[s].d + samples[s].gap + 40;
    $display("ia: N=%0d D_MAX=%0d F_MAX=%0d, %0d samples, specification K=%0d", ARRAY_N, D_MAX,
             F_MAX, samples.size(), LATENCY_K);

    errors = 0;
    cycle = 0;
    checking = 0;
    free_cycle = 0;
    next_flat = 0;
    next_dense = 0;
    next_done = 0;
    last_start = -1;
    seen_back_to_back = 0;
    seen_late = 0;
    seen_ue_first = 0;
    seen_ue_behind = 0;
    seen_negative_zero = 0;
    seen_nan = 0;
    seen_infinity = 0;
    seen_subnormal = 0;
    foreach (seen_f[f]) seen_f[f] = 0;
    slot_owner[0] = -1;
    slot_owner[1] = -1;
    rst_n = 1'b0;
    spad_ia_start_valid = 1'b0;
    spad_ia_start = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);
    checking = 1;

    foreach (samples[s]) begin
      sample_c rec;
      int waited;
      rec = samples[s];
      waited = 0;

      // Take the slot once the sample two back has released it
      while (s >= 2 && !samples[s-2].released) begin
        @(negedge clk);
        if (++waited > 4 * total_cycles) $fatal(1, "FAIL ia: slot never released");
      end
      fill_slot(s);

      // A late start waits past the gate's opening
      if (!rec.early) begin
        while (!ia_spad_start_ready) @(negedge clk);
        repeat (rec.gap) @(negedge clk);
      end
      while (!ia_spad_start_ready) @(negedge clk);
      spad_ia_start_valid = 1'b1;
      spad_ia_start = rec.token;
      @(negedge clk);
      spad_ia_start_valid = 1'b0;
      spad_ia_start = '0;
    end
  end

  // Finish after the last sample or on a hang
  initial begin
    int limit;
    wait (samples.size() > 0);
    limit = 1000;
    foreach (samples[s]) limit += samples[s].tiles * samples[s].d + samples[s].gap + 200;
    while (cycle < limit && !(checking && next_done == samples.size())) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (next_done != samples.size()) begin
      error($sformatf("timed out with %0d of %0d samples done", next_done, samples.size()));
    end
    if (responses.size() != 0) error("responses left over");
    foreach (samples[s]) begin
      if (!samples[s].released) error($sformatf("sample %0d never released", s));
    end
    $display(
        "ia: seen %0d back-to-back and %0d late starts, %0d and %0d samples with ECC_UE first and behind a pooling error",
        seen_back_to_back, seen_late, seen_ue_first, seen_ue_behind);
    $display("ia: seen %0d -0, %0d NaN, %0d infinite and %0d subnormal results",
             seen_negative_zero, seen_nan, seen_infinity, seen_subnormal);
    if (seen_back_to_back == 0 || seen_late == 0) error("gate cases not covered");
    if (seen_ue_first == 0 || seen_ue_behind == 0) error("ECC_UE merge cases not covered");
    if (seen_negative_zero == 0 || seen_nan == 0 || seen_infinity == 0 || seen_subnormal == 0) begin
      error("special results not covered");
    end
    for (int f = 2; f <= F_MAX; f++) begin
      if (!seen_f[f]) error($sformatf("no sample with F %0d", f));
    end
    if (errors == 0) begin
      $display("ia: %0d samples, %0d cycles, latency formula held with K=%0d", samples.size(),
               cycle, LATENCY_K);
      $display("PASS ia N=%0d", ARRAY_N);
    end else begin
      $display("FAIL ia N=%0d: %0d errors", ARRAY_N, errors);
    end
    $finish;
  end

endmodule
