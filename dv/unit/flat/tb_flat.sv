// Flatten unit testbench

module tb_flat_env
  import fsh_pkg::*;
  import fsh_spec_pkg::*;
#(
    parameter int ARRAY_N = 16,
    parameter int D_MAX = 256,
    parameter int F_MAX = 64,
    parameter string NAME = "n16"
) (
    input  logic clk,
    input  logic rst_n,
    output bit   finished,
    output int   errors
);

  localparam int SLOTS = 2;
  localparam int LANES = OUT_LANES;
  localparam int SPEC_K = spec_latency_k(ARRAY_N);
  // Place the tile rows so that the writes land at the specification's K
  localparam int ROW_PIPE = SPEC_K - FLAT_WR_DELAY;
  localparam int MAX_ERRORS = 20;
  localparam int DRAIN_CYCLES = 50;
  localparam longint TIMEOUT_CYCLES = 3_000_000;

  fsh_spec_k_check #(
      .ARRAY_N(ARRAY_N),
      .NAME   ("tb_flat")
  ) u_spec_k_check ();

  // Design under test
  logic spad_ia_start_valid;
  sample_t spad_ia_start;
  logic flat_spad_slot_free;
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
  logic flat_ow_sample_valid;
  logic ow_flat_sample_ready;
  osample_t flat_ow_sample;
  logic ow_flat_rd_valid;
  logic ow_flat_rd_slot;
  logic [OUT_BEAT_W-1:0] ow_flat_rd_beat;
  logic flat_ow_rd_valid;
  logic [AXI_DATA_W-1:0] flat_ow_rd_data;
  logic ow_flat_free_valid;
  logic ow_flat_free_slot;

  fsh_flat #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_ia_start_valid (spad_ia_start_valid),
      .spad_ia_start       (spad_ia_start),
      .flat_spad_slot_free (flat_spad_slot_free),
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
      .ia_flat_done        (ia_flat_done),
      .flat_ow_sample_valid(flat_ow_sample_valid),
      .ow_flat_sample_ready(ow_flat_sample_ready),
      .flat_ow_sample      (flat_ow_sample),
      .ow_flat_rd_valid    (ow_flat_rd_valid),
      .ow_flat_rd_slot     (ow_flat_rd_slot),
      .ow_flat_rd_beat     (ow_flat_rd_beat),
      .flat_ow_rd_valid    (flat_ow_rd_valid),
      .flat_ow_rd_data     (flat_ow_rd_data),
      .ow_flat_free_valid  (ow_flat_free_valid),
      .ow_flat_free_slot   (ow_flat_free_slot)
  );

  // Buffer RAM ports, for the write timing
  logic [SLOTS-1:0][LANES-1:0] probe_we;
  logic [7:0] probe_addr[SLOTS][LANES];
  logic [31:0] probe_wdata[SLOTS][LANES];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_probe_slot
    for (genvar lane = 0; lane < LANES; lane++) begin : g_probe_lane
      assign probe_we[slot][lane] = u_dut.g_slot[slot].g_lane[lane].u_ram.en &&
          u_dut.g_slot[slot].g_lane[lane].u_ram.we;
      assign probe_addr[slot][lane] = u_dut.g_slot[slot].g_lane[lane].u_ram.addr;
      assign probe_wdata[slot][lane] = u_dut.g_slot[slot].g_lane[lane].u_ram.wdata;
    end
  end

  // Samples and expected rows
  class sample_c;
    int features;
    int dim;
    int elems;
    int beats;
    bit dense_first;
    bit bf16;
    smeta_t meta;
    sstat_t stat;
    logic [15:0] dense[];
    logic [31:0] pairs[];
    logic [AXI_DATA_W-1:0] row[];
    int slot;
    int tiles;
    longint begin_at;
    longint first_row_at;
    longint last_row_at;
    longint done_at;
    bit done_seen;
  endclass

  typedef struct packed {
    logic [FEAT_W-1:0]     feature;
    logic [FEAT_W-1:0]     col;
    logic [ARRAY_N-1:0]    mask;
    logic [ARRAY_N*32-1:0] data;
  } row_t;

  typedef struct {
    int sample;
    int         beat;
    longint     due;
  } read_t;

  typedef struct {
    int sample;
    int         next;
    int         order[$];
    longint     last_due;
  } reader_t;

  sample_c samples[$];

  // Loop bounds held in variables keep Verilator from unrolling the
  // testbench loops, which made the build several times slower.
  int array_n;
  int lanes;
  int slots;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR flat %s: %s", NAME, msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL flat: stopped at the first error");
  endfunction

  function automatic string next_word(int fd);
    string word;
    if ($fscanf(fd, "%s", word) != 1) return "";
    return word;
  endfunction

  function automatic int next_int(int fd);
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "ERROR flat: vector file ends early");
    return value;
  endfunction

  task automatic read_vectors(string path);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "ERROR flat: cannot open %s", path);
    if (next_word(fd) != "samples") $fatal(1, "ERROR flat: %s has no sample count", path);
    count = next_int(fd);
    for (int k = 0; k < count; k++) begin
      sample_c s;
      s = new();
      if (next_word(fd) != "sample") $fatal(1, "ERROR flat: sample %0d header missing", k);
      s.features = next_int(fd);
      s.dim = next_int(fd);
      s.dense_first = 1'(next_int(fd));
      s.bf16 = 1'(next_int(fd));
      s.elems = next_int(fd);
      s.beats = next_int(fd);
      if (next_word(fd) != "meta") $fatal(1, "ERROR flat: sample %0d meta missing", k);
      s.meta.job = JOB_W'(next_int(fd));
      s.meta.serial = SERIAL_W'(next_int(fd));
      s.meta.sample = SAMPLE_W'(next_int(fd));
      s.meta.last_sample = 1'(next_int(fd));
      s.meta.last_feature = FEAT_W'(s.features - 1);
      s.meta.dim = DIM_W'(s.dim / DIM_STEP - 1);
      s.meta.out_bf16 = s.bf16;
      s.meta.dense_first = s.dense_first;
      if (next_word(fd) != "stat") $fatal(1, "ERROR flat: sample %0d status missing", k);
      s.stat.errs = ERR_KINDS'(next_int(fd));
      s.stat.first_err = err_e'(next_int(fd));
      s.stat.first_feature = FEAT_W'(next_int(fd));
      s.stat.poisoned = FEAT_CNT_W'(next_int(fd));
      if (next_word(fd) != "dense") $fatal(1, "ERROR flat: sample %0d dense vector missing", k);
      // Read each value into a plain variable first: Verilator's $fscanf
      // does not store into an element of a class member array.
      s.dense = new[s.dim];
      foreach (s.dense[e]) begin
        logic [15:0] value;
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "ERROR flat: sample %0d dense vector", k);
        s.dense[e] = value;
      end
      if (next_word(fd) != "pairs") $fatal(1, "ERROR flat: sample %0d pairs missing", k);
      s.pairs = new[s.features * s.features];
      foreach (s.pairs[e]) begin
        logic [31:0] value;
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "ERROR flat: sample %0d pairs", k);
        s.pairs[e] = value;
      end
      s.row = new[s.beats];
      foreach (s.row[b]) begin
        logic [AXI_DATA_W-1:0] value;
        if (next_word(fd) != "beat") $fatal(1, "ERROR flat: sample %0d beat %0d missing", k, b);
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "ERROR flat: sample %0d beat %0d", k, b);
        s.row[b] = value;
      end
      samples.push_back(s);
    end
    $fclose(fd);
  endtask

  // Stimulus and checks, one pass per cycle at the falling edge
  longint cycle;
  longint seq_free_at;
  int next_start;
  int next_handoff;
  int start_gap;
  int freed;
  int drain;
  bit [SLOTS-1:0] model_busy;
  bit model_res;
  bit model_free;
  bit rd_block;
  int ready_pct;
  int read_pct;

  row_t row_ev[longint];
  int row_owner[longint];
  int start_ev[longint];
  int dense_owner[longint];
  longint slot_row_write_at[SLOTS];
  int latency_checked;
  logic [7:0] dense_index_ev[longint];
  int last_row_owner[longint];
  int done_ev[longint];
  read_t reads[$];
  reader_t active[$];
  reader_t finishing[$];
  longint free_at[$];

  // Coverage
  int cov_overlap;
  int cov_two_readers;
  int cov_gate_closed;
  int cov_handoff_stall;
  int cov_done_late;
  int cov_bf16;
  int cov_dense;
  int cov_last_tile_skipped;

  function automatic int position(sample_c s, int i, int j);
    int first_pair;
    first_pair = s.dense_first ? s.dim : 0;
    return first_pair + i * s.features - i * (i + 1) / 2 + (j - i - 1);
  endfunction

  function automatic logic [31:0] widen(logic [15:0] value);
    if (value[14:7] == 8'hff && value[6:0] != 0) return FP32_QNAN;
    return {value, 16'h0000};
  endfunction

  // Place a sample's stream in the sequencer timeline
  function automatic void schedule(int k, longint start_cycle);
    sample_c s;
    longint begin_at;
    int blocks;
    int tile;
    s = samples[k];
    begin_at = start_cycle + 1 + longint'($urandom_range(3));
    if (begin_at < seq_free_at) begin_at = seq_free_at;
    start_ev[begin_at] = k;
    for (int e = 0; e < s.dim; e++) begin
      if (dense_owner.exists(begin_at + e)) fail("two dense streams overlap");
      dense_owner[begin_at+e] = k;
      dense_index_ev[begin_at+e] = 8'(e);
    end
    blocks = (s.features + ARRAY_N - 1) / ARRAY_N;
    tile = 0;
    s.first_row_at = -1;
    for (int bi = 0; bi < blocks; bi++) begin
      for (int bj = bi; bj < blocks; bj++) begin
        if (s.features % ARRAY_N == 1 && bi == blocks - 1 && bj == blocks - 1) begin
          cov_last_tile_skipped++;
          continue;
        end
        for (int r = 0; r < array_n; r++) begin
          row_t row;
          longint at;
          int i;
          i = bi * ARRAY_N + r;
          row.feature = FEAT_W'(i);
          row.col = FEAT_W'(bj * ARRAY_N);
          for (int l = 0; l < array_n; l++) begin
            int j;
            j = bj * ARRAY_N + l;
            row.mask[l] = j < s.features && (bi != bj || l > r);
            row.data[32*l+:32] = row.mask[l] ? s.pairs[i*s.features+j] : $urandom;
          end
          if (row.mask == '0) continue;
          at = begin_at + longint'(tile * s.dim + s.dim - 1 + ROW_PIPE + r);
          if (row_ev.exists(at)) fail("two tile rows in one cycle");
          row_ev[at] = row;
          row_owner[at] = k;
          if (s.first_row_at < 0) s.first_row_at = at;
          s.last_row_at = at;
        end
        tile++;
      end
    end
    seq_free_at = begin_at + longint'(tile * s.dim);
    s.begin_at = begin_at;
    s.tiles = tile;
    last_row_owner[s.last_row_at] = k;
  endfunction

  // Expected RAM writes of this cycle against the ports
  task automatic check_writes();
    bit [SLOTS-1:0][LANES-1:0] expect_we;
    logic [7:0] expect_addr[SLOTS][LANES];
    logic [31:0] expect_data[SLOTS][LANES];
    longint at;
    expect_we = '0;
    at = cycle - FLAT_WR_DELAY;
    if (row_ev.exists(at)) begin
      sample_c s;
      row_t row;
      s   = samples[row_owner[at]];
      row = row_ev[at];
      for (int l = 0; l < array_n; l++) begin
        if (row.mask[l]) begin
          int pos;
          pos = position(s, int'(row.feature), int'(row.col) + l);
          expect_we[s.slot][pos%LANES] = 1'b1;
          expect_addr[s.slot][pos%LANES] = 8'(pos / LANES);
          expect_data[s.slot][pos%LANES] = row.data[32*l+:32];
        end
      end
    end
    if (dense_owner.exists(at) && samples[dense_owner[at]].dense_first) begin
      sample_c s;
      int pos;
      s   = samples[dense_owner[at]];
      pos = int'(dense_index_ev[at]);
      if (expect_we[s.slot][pos%LANES])
        fail($sformatf("cycle %0d: dense and row write meet", cycle));
      if (expect_we != '0) cov_overlap++;
      expect_we[s.slot][pos%LANES]   = 1'b1;
      expect_addr[s.slot][pos%LANES] = 8'(pos / LANES);
      expect_data[s.slot][pos%LANES] = widen(s.dense[pos]);
    end
    for (int slot = 0; slot < slots; slot++) begin
      for (int lane = 0; lane < lanes; lane++) begin
        if (probe_we[slot][lane] != expect_we[slot][lane]) begin
          fail($sformatf(
               "cycle %0d: slot %0d lane %0d write enable %0d, expected %0d",
               cycle,
               slot,
               lane,
               probe_we[slot][lane],
               expect_we[slot][lane]
               ));
        end else if (expect_we[slot][lane] && (probe_addr[slot][lane] != expect_addr[slot][lane] ||
                                               probe_wdata[slot][lane] != expect_data[slot][lane]))
        begin
          fail($sformatf(
               "cycle %0d: slot %0d lane %0d wrote %08h at %0d, expected %08h at %0d",
               cycle,
               slot,
               lane,
               probe_wdata[slot][lane],
               probe_addr[slot][lane],
               expect_data[slot][lane],
               expect_addr[slot][lane]
               ));
        end
      end
    end
  endtask

  // Read responses due this cycle
  task automatic check_reads();
    if (reads.size() != 0 && reads[0].due == cycle) begin
      read_t rd;
      rd = reads.pop_front();
      if (!flat_ow_rd_valid) begin
        fail($sformatf(
             "cycle %0d: no read response for sample %0d beat %0d", cycle, rd.sample, rd.beat));
      end else if (flat_ow_rd_data != samples[rd.sample].row[rd.beat]) begin
        fail($sformatf(
             "sample %0d (F %0d D %0d dense %0d bf16 %0d) beat %0d: read %0128h, expected %0128h",
             rd.sample,
             samples[rd.sample].features,
             samples[rd.sample].dim,
             samples[rd.sample].dense_first,
             samples[rd.sample].bf16,
             rd.beat,
             flat_ow_rd_data,
             samples[rd.sample].row[rd.beat]
             ));
      end
    end else if (flat_ow_rd_valid) begin
      fail($sformatf("cycle %0d: read response with no request", cycle));
    end
  endtask

  // Hand-over to the writer
  task automatic take_sample();
    ow_flat_sample_ready = $urandom_range(99) < ready_pct;
    if (!flat_ow_sample_valid) return;
    if (next_handoff >= samples.size()) begin
      fail("hand-over beyond the last sample");
      return;
    end
    begin
      sample_c s;
      s = samples[next_handoff];
      if (!s.done_seen || cycle <= s.done_at + FLAT_WR_DELAY) begin
        fail($sformatf(
             "cycle %0d: sample %0d handed over before its last write", cycle, next_handoff));
      end
      if (!ow_flat_sample_ready) begin
        cov_handoff_stall++;
        return;
      end

      // Last row write at the formula. The start token of a sample that begins
      // at once sits one cycle before the first step, so count from there.
      begin
        longint latency;
        longint expected;
        latency = slot_row_write_at[s.slot] - (s.begin_at - 1);
        expected = longint'(s.tiles) * s.dim + (s.features - 2) % ARRAY_N + SPEC_K;
        if (latency != expected) begin
          fail($sformatf(
               "sample %0d F %0d D %0d: last buffer write after %0d cycles, expected %0d",
               next_handoff,
               s.features,
               s.dim,
               latency,
               expected
               ));
        end
        latency_checked++;
      end
      if (flat_ow_sample.slot != 1'(s.slot) || flat_ow_sample.sample.meta != s.meta ||
          flat_ow_sample.sample.stat != s.stat) begin
        fail($sformatf(
             "sample %0d handed over as slot %0d sample %0d, expected slot %0d",
             next_handoff,
             flat_ow_sample.slot,
             flat_ow_sample.sample.meta.sample,
             s.slot
             ));
      end
      begin
        reader_t rd;
        rd.sample = next_handoff;
        for (int b = 0; b < s.beats; b++) rd.order.push_back(b);
        rd.order.shuffle();
        active.push_back(rd);
      end
      next_handoff++;
    end
  endtask

  // Reads of handed-over slots, then the free
  task automatic issue_reads();
    ow_flat_rd_valid = 1'b0;
    ow_flat_rd_slot  = 1'($urandom);
    ow_flat_rd_beat  = OUT_BEAT_W'($urandom);
    if (active.size() > 1) cov_two_readers++;
    if (!rd_block && active.size() != 0 && $urandom_range(99) < read_pct) begin
      int pick;
      int beat;
      sample_c s;
      read_t rd;
      pick = $urandom_range(active.size() - 1);
      s = samples[active[pick].sample];
      beat = active[pick].order.pop_front();
      ow_flat_rd_valid = 1'b1;
      ow_flat_rd_slot = 1'(s.slot);
      ow_flat_rd_beat = OUT_BEAT_W'(beat);
      rd.sample = active[pick].sample;
      rd.beat = beat;
      rd.due = cycle + FLAT_RD_LAT;
      reads.push_back(rd);
      rd_block = s.bf16;
      if (active[pick].order.size() == 0) begin
        active[pick].last_due = rd.due;
        finishing.push_back(active[pick]);
        free_at.push_back(rd.due + longint'($urandom_range(4)));
        active.delete(pick);
      end
    end else begin
      rd_block = 1'b0;
    end

    ow_flat_free_valid = 1'b0;
    ow_flat_free_slot  = 1'($urandom);
    if (finishing.size() != 0 && free_at[0] <= cycle) begin
      ow_flat_free_valid = 1'b1;
      ow_flat_free_slot = 1'(samples[finishing[0].sample].slot);
      model_busy[samples[finishing[0].sample].slot] = 1'b0;
      void'(finishing.pop_front());
      void'(free_at.pop_front());
      freed++;
    end
  endtask

  // Start gate, then the array's streams of this cycle
  task automatic drive_array();
    spad_ia_start_valid = 1'b0;
    spad_ia_start = sample_t'({$urandom, $urandom, $urandom});
    if (next_start < samples.size()) begin
      if (start_gap > 0) begin
        start_gap--;
      end else if (!flat_spad_slot_free) begin
        cov_gate_closed++;
      end else begin
        sample_c s;
        s = samples[next_start];
        spad_ia_start_valid = 1'b1;
        spad_ia_start.meta = s.meta;
        s.slot = int'(model_res);
        model_busy[model_res] = 1'b1;
        model_res = !model_res;
        schedule(next_start, cycle);
        if (s.bf16) cov_bf16++;
        if (s.dense_first) cov_dense++;
        next_start++;
        start_gap = ($urandom_range(3) == 0) ? $urandom_range(300) : 0;
        ready_pct = ($urandom_range(2) == 0) ? 100 : 20 + $urandom_range(70);
        read_pct  = ($urandom_range(2) == 0) ? 100 : 10 + $urandom_range(80);
      end
    end

    ia_flat_start_valid = start_ev.exists(cycle);
    ia_flat_start = sample_t'({$urandom, $urandom, $urandom});
    if (ia_flat_start_valid) begin
      ia_flat_start.meta = samples[start_ev[cycle]].meta;
      start_ev.delete(cycle);
    end

    ia_flat_dense_valid = dense_owner.exists(cycle);
    ia_flat_dense_index = 8'($urandom);
    ia_flat_dense_data  = 16'($urandom);
    if (ia_flat_dense_valid) begin
      ia_flat_dense_index = dense_index_ev[cycle];
      ia_flat_dense_data  = samples[dense_owner[cycle]].dense[dense_index_ev[cycle]];
    end

    ia_flat_row_valid = row_ev.exists(cycle);
    ia_flat_row_feature = FEAT_W'($urandom);
    ia_flat_row_col = FEAT_W'($urandom);
    ia_flat_row_mask = ARRAY_N'($urandom);
    for (int l = 0; l < array_n; l++) ia_flat_row_data[32*l+:32] = $urandom;
    if (ia_flat_row_valid) begin
      ia_flat_row_feature = row_ev[cycle].feature;
      ia_flat_row_col = row_ev[cycle].col;
      ia_flat_row_mask = row_ev[cycle].mask;
      ia_flat_row_data = row_ev[cycle].data;
    end

    // The done token may trail the last row, never past the next sample's first row
    if (last_row_owner.exists(cycle)) begin
      int k;
      int delay;
      k = last_row_owner[cycle];
      delay = $urandom_range(2);
      if (k + 1 < next_start && samples[k+1].first_row_at - cycle - 1 < delay) begin
        delay = int'(samples[k+1].first_row_at - cycle - 1);
      end
      if (delay > 0) cov_done_late++;
      done_ev[cycle+delay] = k;
      last_row_owner.delete(cycle);
    end
    ia_flat_done_valid = done_ev.exists(cycle);
    ia_flat_done = sstat_t'($urandom);
    if (ia_flat_done_valid) begin
      sample_c s;
      s = samples[done_ev[cycle]];
      ia_flat_done = s.stat;
      s.done_at = cycle;
      s.done_seen = 1'b1;
      done_ev.delete(cycle);
    end
  endtask

  always @(negedge clk) begin
    if (finished) begin
      // idle once done
    end else if (!rst_n) begin
      cycle = 0;
      model_busy = '0;
      model_res = 1'b0;
      slot_row_write_at = '{default: -1};
      model_free = 1'b1;
      rd_block = 1'b0;
      spad_ia_start_valid = 1'b0;
      ia_flat_start_valid = 1'b0;
      ia_flat_row_valid = 1'b0;
      ia_flat_dense_valid = 1'b0;
      ia_flat_done_valid = 1'b0;
      ow_flat_sample_ready = 1'b0;
      ow_flat_rd_valid = 1'b0;
      ow_flat_free_valid = 1'b0;
    end else begin
      cycle++;

      // Outputs of this cycle
      if (flat_spad_slot_free != model_free) begin
        fail($sformatf(
             "cycle %0d: slot free %0d, expected %0d", cycle, flat_spad_slot_free, model_free));
      end
      check_writes();
      check_reads();

      // Last tile-row write of each slot
      for (int slot = 0; slot < slots; slot++) begin
        if ((u_dut.ram_we_q[slot] & ~u_dut.ram_dense_q[slot]) != '0) begin
          slot_row_write_at[slot] = cycle;
        end
      end

      row_ev.delete(cycle - FLAT_WR_DELAY);
      row_owner.delete(cycle - FLAT_WR_DELAY);
      dense_owner.delete(cycle - FLAT_WR_DELAY);
      dense_index_ev.delete(cycle - FLAT_WR_DELAY);

      // Inputs of this cycle, reads before the hand-over they may follow
      issue_reads();
      take_sample();
      drive_array();
      model_free = !model_busy[model_res];

      if (next_start == samples.size() && freed == samples.size() && reads.size() == 0) begin
        drain++;
      end
      if (drain == DRAIN_CYCLES || errors > MAX_ERRORS || cycle > TIMEOUT_CYCLES) begin
        if (cycle > TIMEOUT_CYCLES) fail("time-out");
        if (next_handoff != samples.size()) begin
          fail($sformatf("%0d of %0d samples handed over", next_handoff, samples.size()));
        end
        $display("flat %s: %0d samples in %0d cycles, %0d BF16, %0d dense first, %0d skipped tiles",
                 NAME, samples.size(), cycle, cov_bf16, cov_dense, cov_last_tile_skipped);
        $display("flat %s: %0d cycles of dense and row writes together, %0d with two slots read",
                 NAME, cov_overlap, cov_two_readers);
        $display("flat %s: last write of %0d samples at the formula, specification K %0d", NAME,
                 latency_checked, SPEC_K);
        $display(
            "flat %s: %0d cycles gated on the slot, %0d hand-over stalls, %0d late done tokens",
            NAME, cov_gate_closed, cov_handoff_stall, cov_done_late);
        if (cov_gate_closed == 0 || cov_two_readers == 0 || cov_handoff_stall == 0 ||
            cov_done_late == 0) begin
          fail("a slot gate, two-slot read, hand-over stall or late done case was never reached");
        end
        $display("flat %s: %s, %0d errors", NAME, (errors == 0) ? "passed" : "failed", errors);
        finished = 1'b1;
      end
    end
  end

  initial begin
    string path;
    finished = 1'b0;
    errors = 0;
    latency_checked = 0;
    array_n = ARRAY_N;
    lanes = LANES;
    slots = SLOTS;
    if (!$value$plusargs({"vectors_", NAME, "=%s"}, path)) begin
      $fatal(1, "ERROR flat %s: +vectors_%s= missing", NAME, NAME);
    end
    read_vectors(path);
    $display("flat %s: N %0d, %0d samples read, row pipe %0d, FLAT_WR_DELAY %0d, FLAT_RD_LAT %0d",
             NAME, ARRAY_N, samples.size(), ROW_PIPE, FLAT_WR_DELAY, FLAT_RD_LAT);
  end

endmodule

module tb_flat;

  localparam int RESET_CYCLES = 4;

  logic clk = 1'b0;
  logic rst_n;
  bit [2:0] finished;
  int errors[3];

  always #5 clk = ~clk;

  tb_flat_env #(
      .ARRAY_N(16),
      .D_MAX  (256),
      .F_MAX  (64),
      .NAME   ("n16")
  ) u_n16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  tb_flat_env #(
      .ARRAY_N(8),
      .D_MAX  (128),
      .F_MAX  (32),
      .NAME   ("n8")
  ) u_n8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  tb_flat_env #(
      .ARRAY_N(2),
      .D_MAX  (32),
      .F_MAX  (12),
      .NAME   ("n2")
  ) u_n2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[2]),
      .errors  (errors[2])
  );

  initial begin
    // Asynchronous reset from a known level, released between edges
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
    wait (finished == '1);
    if (errors[0] + errors[1] + errors[2] == 0) $display("PASS flat");
    else $display("FAIL flat: %0d errors", errors[0] + errors[1] + errors[2]);
    $finish;
  end

endmodule
