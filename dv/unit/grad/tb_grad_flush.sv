// Gradient flush testbench

module tb_grad_flush;
  import fsh_pkg::*;

  parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS;

  localparam int MAX_ERRORS = 20;
  localparam int RESET_CYCLES = 4;
  localparam longint JOB_TIMEOUT = 200_000;
  localparam int BEAT_LANES = AXI_DATA_W / 32;
  localparam int WORD_BEATS = GRAD_LANES / BEAT_LANES;
  localparam int GAP_LIMIT = 4;

  import "DPI-C" function int unsigned grad_fp32_add(
    input int unsigned a,
    input int unsigned b
  );

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Design under test
  logic job_start;
  job_t job_q;
  logic close_valid;
  logic close_half;
  logic [GRAD_WORD_W:0] close_entries;
  logic close_last;
  logic [1:0] half_free;
  logic list_rd_en;
  logic list_rd_half;
  logic [GRAD_WORD_W-1:0] list_rd_index;
  grad_entry_t list_rd_entry;
  logic list_rd_poison;
  logic acc_rd_en;
  logic acc_rd_half;
  logic [GRAD_WORD_W-1:0] acc_rd_word;
  logic [GRAD_WORD_BITS-1:0] acc_rd_data;
  logic acc_rd_ue;
  gend_t bag_status;
  logic row_rd_valid;
  logic row_rd_ready;
  drd_t row_rd;
  logic [NUM_RD_PORTS-1:0] row_beat_valid;
  dbeat_t row_beat[NUM_RD_PORTS];
  logic grad_ow_beat_valid;
  logic ow_grad_beat_ready;
  gwbeat_t grad_ow_beat;
  logic grad_ow_end_valid;
  logic ow_grad_end_ready;
  gend_t grad_ow_end;
  logic ow_grad_row_done;
  logic cnt_rows;
  logic cnt_groups;
  logic cnt_hold;
  logic job_done;

  fsh_grad_flush #(
      .NUM_RD_PORTS(NUM_RD_PORTS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .job_q             (job_q),
      .close_valid       (close_valid),
      .close_half        (close_half),
      .close_entries     (close_entries),
      .close_last        (close_last),
      .half_free         (half_free),
      .list_rd_en        (list_rd_en),
      .list_rd_half      (list_rd_half),
      .list_rd_index     (list_rd_index),
      .list_rd_entry     (list_rd_entry),
      .list_rd_poison    (list_rd_poison),
      .acc_rd_en         (acc_rd_en),
      .acc_rd_half       (acc_rd_half),
      .acc_rd_word       (acc_rd_word),
      .acc_rd_data       (acc_rd_data),
      .acc_rd_ue         (acc_rd_ue),
      .bag_status        (bag_status),
      .row_rd_valid      (row_rd_valid),
      .row_rd_ready      (row_rd_ready),
      .row_rd            (row_rd),
      .row_beat_valid    (row_beat_valid),
      .row_beat          (row_beat),
      .grad_ow_beat_valid(grad_ow_beat_valid),
      .ow_grad_beat_ready(ow_grad_beat_ready),
      .grad_ow_beat      (grad_ow_beat),
      .grad_ow_end_valid (grad_ow_end_valid),
      .ow_grad_end_ready (ow_grad_end_ready),
      .grad_ow_end       (grad_ow_end),
      .ow_grad_row_done  (ow_grad_row_done),
      .cnt_rows          (cnt_rows),
      .cnt_groups        (cnt_groups),
      .cnt_hold          (cnt_hold),
      .job_done          (job_done)
  );

  // Scenarios
  typedef struct {
    string name;
    int    dim;
    int    groups;
    int    entries;
    int    pool;
    int    rd_lat_min;
    int    rd_lat_max;
    int    rd_ready_pct;
    int    ow_ready_pct;
    int    b_delay_min;
    int    b_delay_max;
    int    collect_max;
    int    poison_pct;
    int    ue_pct;
    int    rd_fail_pct;
    bit    specials;
    bit    bag_err;
    bit    gap_check;
    bit    hold_expected;
    bit    boundary;
  } scen_t;

  scen_t scens[$];

  task automatic make_scens();
    scen_t s;
    // Rows repeat in consecutive groups, reads return at once, B responses late
    s = '{"order", 7, 8, 20, 26, 1, 8, 100, 100, 200, 600, 20, 0, 0, 0, 0, 0, 0, 1, 0};
    scens.push_back(s);
    // Distinct rows, long read latency, a writer that never stalls
    s = '{"gap", 7, 6, 32, 0, 90, 130, 100, 100, 300, 300, 0, 0, 0, 0, 0, 0, 1, 0, 0};
    scens.push_back(s);
    // Row errors with rows across 4 KB pages and stalls on both sides
    s = '{"errors", 4, 5, 18, 40, 5, 150, 70, 70, 50, 300, 40, 10, 10, 10, 0, 1, 0, 0, 0};
    scens.push_back(s);
    // One-beat rows
    s = '{"narrow", 0, 3, 60, 100, 10, 200, 80, 80, 20, 200, 60, 0, 0, 0, 0, 0, 0, 0, 0};
    scens.push_back(s);
    // Full-size rows with NaN, infinities and subnormals
    s = '{"wide", 15, 4, 14, 20, 1, 60, 90, 90, 100, 400, 30, 5, 5, 5, 1, 0, 0, 1, 0};
    scens.push_back(s);
    // Each group opens with the row that ended the group before it
    s = '{"boundary", 3, 12, 6, 12, 1, 4, 100, 100, 100, 300, 0, 0, 0, 0, 0, 0, 0, 1, 1};
    scens.push_back(s);
    // No contribution at all
    s = '{"empty", 3, 1, 0, 0, 1, 1, 100, 100, 1, 1, 0, 0, 0, 0, 0, 1, 0, 0, 0};
    scens.push_back(s);
  endtask

  // Job contents
  class row_c;
    longint addr;
    int beats;
    int sample;
    int feature;
    int group;
    logic [AXI_DATA_W-1:0] data[];
  endclass

  typedef struct {
    longint row;
    int word;
    int sample;
    int feature;
    bit poison;
    bit rd_fail;
    int writes_before;
  } tentry_t;

  scen_t sc;
  int job_index;
  int beats;
  int words;
  longint table_base;
  tentry_t entries[$];
  int group_first[$];
  int group_size[$];
  logic [GRAD_WORD_BITS-1:0] acc_word[int];
  bit acc_ue_flag[int];
  logic [AXI_DATA_W-1:0] mem[longint];
  row_c exp_rows[$];
  int exp_errors;
  gend_t exp_end;
  int occ_entry[longint];
  int read_count[longint];
  int done_count[longint];
  int rows_expected;

  int errors;
  longint cycle;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR grad_flush: %s", msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL grad_flush: stopped at the first error");
  endfunction

  function automatic bit is_nan(logic [31:0] value);
    return (value[30:23] == 8'hff) && (value[22:0] != '0);
  endfunction

  function automatic logic [31:0] fp32_add(logic [31:0] a, logic [31:0] b);
    logic [31:0] sum;
    if (is_nan(a) || is_nan(b)) return FP32_QNAN;
    sum = grad_fp32_add(a, b);
    return is_nan(sum) ? FP32_QNAN : sum;
  endfunction

  function automatic logic [31:0] rand_value(bit specials);
    int pick;
    pick = $urandom_range(99);
    if (specials && pick < 3) return {1'b0, 8'hff, 1'($urandom), 22'($urandom) | 22'd1};
    if (specials && pick < 5) return {1'($urandom), 8'hff, 23'd0};
    if (specials && pick < 7) return {1'($urandom), 8'h00, 23'($urandom)};
    if (specials && pick < 8) return {1'($urandom), 31'd0};
    return {1'($urandom), 8'(110 + $urandom_range(30)), 23'($urandom)};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] rand_beat(bit specials);
    logic [AXI_DATA_W-1:0] value;
    for (int lane = 0; lane < BEAT_LANES; lane++) value[lane*32+:32] = rand_value(specials);
    return value;
  endfunction

  function automatic longint row_addr(longint row);
    return table_base + row * longint'(beats) * 64;
  endfunction

  // Draw the groups, their accumulators and the faults, then the expected writes
  task automatic make_job();
    longint rows_pool[$];
    longint next_row;
    int fill;
    logic [AXI_DATA_W-1:0] exp_mem[longint];
    err_e code;

    beats = sc.dim + 1;
    words = (sc.dim >> 2) + 1;
    table_base = 64'h0000_0004_0000_0000 + longint'($urandom_range(1 << 20)) * 64;
    entries.delete();
    group_first.delete();
    group_size.delete();
    acc_word.delete();
    acc_ue_flag.delete();
    mem.delete();
    exp_rows.delete();
    occ_entry.delete();
    read_count.delete();
    done_count.delete();
    exp_errors = 0;
    rows_expected = 0;

    if (sc.pool > 0) begin
      for (int r = 0; r < sc.pool; r++) rows_pool.push_back(longint'($urandom_range(1 << 16)));
    end
    next_row = longint'($urandom_range(1 << 16));

    for (int g = 0; g < sc.groups; g++) begin
      longint picked[$];
      group_first.push_back(entries.size());
      group_size.push_back(sc.entries);
      if (sc.pool > 0) begin
        rows_pool.shuffle();
        if (sc.boundary && g > 0) begin
          longint carried;
          carried = entries[entries.size()-1].row;
          picked.push_back(carried);
          foreach (rows_pool[r]) begin
            if (rows_pool[r] != carried && picked.size() < sc.entries)
              picked.push_back(rows_pool[r]);
          end
        end else begin
          for (int e = 0; e < sc.entries; e++) picked.push_back(rows_pool[e]);
        end
      end else begin
        for (int e = 0; e < sc.entries; e++) begin
          picked.push_back(next_row);
          next_row += 1 + longint'($urandom_range(3));
        end
      end
      fill = 0;
      foreach (picked[e]) begin
        tentry_t t;
        t.row = picked[e];
        t.word = fill;
        t.sample = $urandom_range(300);
        t.feature = 1 + $urandom_range(20);
        t.poison = $urandom_range(99) < sc.poison_pct;
        t.rd_fail = $urandom_range(99) < sc.rd_fail_pct;
        t.writes_before = 0;
        fill += words;
        entries.push_back(t);
      end
      for (int w = 0; w < fill; w++) begin
        logic [GRAD_WORD_BITS-1:0] value;
        for (int b = 0; b < WORD_BEATS; b++)
        value[b*AXI_DATA_W+:AXI_DATA_W] = rand_beat(sc.specials);
        acc_word[g*GRAD_WORDS_MAX+w] = value;
        acc_ue_flag[g*GRAD_WORDS_MAX+w] = $urandom_range(99) < sc.ue_pct;
      end
    end

    // Table rows before the job
    foreach (entries[e]) begin
      longint addr;
      addr = row_addr(entries[e].row);
      if (!mem.exists(addr >> 6)) begin
        for (int b = 0; b < beats; b++) mem[(addr>>6)+b] = rand_beat(sc.specials);
      end
    end
    exp_mem = mem;

    // Bag errors from the collect side
    exp_end = '0;
    bag_status = '0;
    if (sc.bag_err) begin
      bag_status.first_err = ERR_IDX_RANGE;
      bag_status.errs = err_bit(ERR_IDX_RANGE) | err_bit(ERR_OFFSET);
      bag_status.first_sample = SAMPLE_W'(5 + $urandom_range(100));
      bag_status.first_feature = FEAT_W'(1 + $urandom_range(20));
      bag_status.poisoned = 32'(3 + $urandom_range(9));
    end
    exp_end = bag_status;

    // Expected writes in group and entry order
    foreach (entries[e]) begin
      int g;
      bit ue;
      longint addr;
      longint key;
      g = 0;
      while (g + 1 < sc.groups && group_first[g+1] <= e) g++;
      addr = row_addr(entries[e].row);
      key = addr * 256 + longint'(read_count.exists(addr) ? read_count[addr] : 0);
      occ_entry[key] = e;
      read_count[addr] = read_count.exists(addr) ? read_count[addr] + 1 : 1;
      entries[e].writes_before = done_count.exists(addr) ? done_count[addr] : 0;

      ue = entries[e].poison;
      for (int w = 0; w < words; w++) ue |= acc_ue_flag[g*GRAD_WORDS_MAX+entries[e].word+w];
      if (entries[e].rd_fail || ue) begin
        code = entries[e].rd_fail ? ERR_RD : ERR_ECC_UE;
        exp_errors++;
        exp_end.errs |= err_bit(code);
        exp_end.poisoned += 32'd1;
        if (exp_end.first_err == ERR_NONE ||
            {SAMPLE_W'(entries[e].sample), FEAT_W'(entries[e].feature), code} <
            {exp_end.first_sample, exp_end.first_feature, exp_end.first_err}) begin
          exp_end.first_err = code;
          exp_end.first_sample = SAMPLE_W'(entries[e].sample);
          exp_end.first_feature = FEAT_W'(entries[e].feature);
        end
      end else begin
        row_c r;
        r = new();
        r.addr = addr;
        r.beats = beats;
        r.sample = entries[e].sample;
        r.feature = entries[e].feature;
        r.group = g;
        r.data = new[beats];
        for (int b = 0; b < beats; b++) begin
          logic [GRAD_WORD_BITS-1:0] word;
          word = acc_word[g*GRAD_WORDS_MAX+entries[e].word+b/WORD_BEATS];
          for (int lane = 0; lane < BEAT_LANES; lane++) begin
            r.data[b][lane*32+:32] = fp32_add(exp_mem[(addr>>6)+b][lane*32+:32],
                                              word[((b%WORD_BEATS)*BEAT_LANES+lane)*32+:32]);
          end
          exp_mem[(addr>>6)+b] = r.data[b];
        end
        exp_rows.push_back(r);
        done_count[addr] = entries[e].writes_before + 1;
      end
    end
    rows_expected = exp_rows.size();
    read_count.delete();
    done_count.delete();
  endtask

  // Collect-side stub: fills a free half, then closes it
  int half_group[2];
  int stub_group;
  int stub_state;
  int stub_wait;
  logic [GRAD_WORD_W:0] list_due_q;
  bit list_pending;
  int list_group;
  int list_index;
  bit acc_pipe_valid[GRAD_ACC_RD_LAT];
  int acc_pipe_key[GRAD_ACC_RD_LAT];

  task automatic drive_stub();
    close_valid = 1'b0;
    if (stub_group < sc.groups) begin
      int half;
      half = stub_group % 2;
      if (stub_state == 0 && (half_free[half] || group_size[stub_group] == 0)) begin
        half_group[half] = stub_group;
        stub_wait = (sc.collect_max > 0) ? $urandom_range(sc.collect_max) : 0;
        stub_state = 1;
      end else if (stub_state == 1) begin
        if (stub_wait > 0) begin
          stub_wait--;
        end else begin
          close_valid = 1'b1;
          close_half = 1'(half);
          close_entries = (GRAD_WORD_W + 1)'(group_size[stub_group]);
          close_last = stub_group == sc.groups - 1;
          stub_group++;
          stub_state = 0;
        end
      end
    end
  endtask

  // Entry list and accumulator reads of the closed halves
  task automatic serve_reads();
    int half;
    int group;
    int key;

    // Respond to the reads of earlier cycles
    if (list_pending) begin
      tentry_t t;
      t = entries[group_first[list_group]+list_index];
      list_rd_entry.addr = GRAD_TAG_ADDR_W'(row_addr(t.row) >> 6);
      list_rd_entry.word = GRAD_WORD_W'(t.word);
      list_rd_entry.sample = SAMPLE_W'(t.sample);
      list_rd_entry.feature = FEAT_W'(t.feature);
      list_rd_poison = t.poison;
    end else begin
      list_rd_entry  = grad_entry_t'({$urandom, $urandom, $urandom});
      list_rd_poison = 1'($urandom);
    end
    list_pending = 1'b0;
    if (acc_pipe_valid[GRAD_ACC_RD_LAT-1]) begin
      key = acc_pipe_key[GRAD_ACC_RD_LAT-1];
      acc_rd_ue = acc_ue_flag[key];
      acc_rd_data = acc_ue_flag[key] ? GRAD_WORD_BITS'({64{$urandom}}) : acc_word[key];
    end else begin
      acc_rd_ue   = 1'($urandom);
      acc_rd_data = GRAD_WORD_BITS'({64{$urandom}});
    end
    for (int s = GRAD_ACC_RD_LAT - 1; s > 0; s--) begin
      acc_pipe_valid[s] = acc_pipe_valid[s-1];
      acc_pipe_key[s]   = acc_pipe_key[s-1];
    end
    acc_pipe_valid[0] = 1'b0;

    // Take this cycle's reads
    if (list_rd_en) begin
      half  = int'(list_rd_half);
      group = half_group[half];
      if (half_free[half]) fail($sformatf("list read of half %0d, which is free", half));
      if (group < 0) begin
        fail($sformatf("list read of half %0d, which holds no group", half));
      end else if (int'(list_rd_index) >= group_size[group]) begin
        fail($sformatf("list read of entry %0d of a group of %0d", list_rd_index, group_size[group]
             ));
      end else begin
        list_pending = 1'b1;
        list_group   = group;
        list_index   = int'(list_rd_index);
      end
    end
    if (acc_rd_en) begin
      half  = int'(acc_rd_half);
      group = half_group[half];
      key   = group * GRAD_WORDS_MAX + int'(acc_rd_word);
      if (half_free[half]) fail($sformatf("word read of half %0d, which is free", half));
      if (!acc_word.exists(key)) begin
        fail($sformatf("read of word %0d, which group %0d does not use", acc_rd_word, group));
      end else begin
        acc_pipe_valid[0] = 1'b1;
        acc_pipe_key[0]   = key;
      end
    end
  endtask

  // Read memory: out-of-order bursts, 4 KB splits, failed rows
  class burst_c;
    int port;
    longint due;
    logic [GRAD_TAG_W-1:0] tag;
    int land;
    int sent;
    bit fail_beat[];
    logic [AXI_DATA_W-1:0] data[];
  endclass

  burst_c bursts[$];
  int reads_after_write;

  task automatic accept_read();
    longint addr;
    longint key;
    int e;
    int first_beats;
    int occ;
    int fail_at;
    addr = longint'(row_rd.addr);
    occ = read_count.exists(addr) ? read_count[addr] : 0;
    key = addr * 256 + longint'(occ);
    read_count[addr] = occ + 1;
    if (!occ_entry.exists(key)) begin
      fail($sformatf("read of row %h, occurrence %0d, which no entry asks for", addr, occ));
      return;
    end
    e = occ_entry[key];
    if (int'(row_rd.beats) != beats)
      fail($sformatf("read of %0d beats, expected %0d", row_rd.beats, beats));
    if (!row_rd.tag[GRAD_TAG_ROW]) fail("row read without the row tag bit");
    if (int'(row_rd.port) >= NUM_RD_PORTS) fail($sformatf("read on port %0d", row_rd.port));

    // Every earlier write of the row must have its B response
    if ((done_count.exists(addr) ? done_count[addr] : 0) != entries[e].writes_before) begin
      fail($sformatf(
           "read of row %h after %0d of its %0d earlier writes completed",
           addr,
           done_count.exists(
               addr
           ) ? done_count[addr] : 0,
           entries[e].writes_before
           ));
    end
    if (entries[e].writes_before > 0) reads_after_write++;

    fail_at = entries[e].rd_fail ? $urandom_range(beats - 1) : -1;
    first_beats = (4096 - int'(addr % 4096)) / 64;
    if (first_beats > beats) first_beats = beats;
    for (int part = 0; part < 2; part++) begin
      burst_c b;
      int from;
      int count;
      from  = (part == 0) ? 0 : first_beats;
      count = (part == 0) ? first_beats : beats - first_beats;
      if (count == 0) continue;
      b = new();
      b.port = int'(row_rd.port);
      b.due = cycle + longint'($urandom_range(sc.rd_lat_min, sc.rd_lat_max));
      b.tag = row_rd.tag;
      b.land = int'(row_rd.beat) + from;
      b.sent = 0;
      b.fail_beat = new[count];
      b.data = new[count];
      for (int i = 0; i < count; i++) begin
        b.fail_beat[i] = (from + i) == fail_at;
        b.data[i] = mem.exists((addr >> 6) + from + i) ? mem[(addr>>6)+from+i] : 'x;
      end
      bursts.push_back(b);
    end
  endtask

  task automatic drive_read_beats();
    row_beat_valid = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      int due[$];
      row_beat[p] = dbeat_t'({$urandom, $urandom, $urandom});
      foreach (bursts[i]) if (bursts[i].port == p && bursts[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        burst_c b;
        int pick;
        pick = due[$urandom_range(due.size()-1)];
        b = bursts[pick];
        row_beat_valid[p] = 1'b1;
        row_beat[p].tag = b.tag;
        row_beat[p].beat = ROB_BEAT_W'(b.land + b.sent);
        row_beat[p].err = b.fail_beat[b.sent];
        row_beat[p].last = b.sent == b.data.size() - 1;
        row_beat[p].data = b.data[b.sent];
        b.sent++;
        if (b.sent == b.data.size()) bursts.delete(pick);
      end
    end
  endtask

  // Output writer: row order and values, B responses held back
  row_c cur_row;
  int cur_beat;
  row_c b_rows[$];
  longint b_due[$];
  longint b_last_due;
  longint first_beat_cycle[int];
  longint last_beat_cycle[int];
  int rows_written;
  int beats_written;

  task automatic accept_beat();
    if (grad_ow_beat.first) begin
      if (cur_row != null) fail("first beat inside a row");
      if (exp_rows.size() == 0) begin
        fail($sformatf("row %h written, no row expected", grad_ow_beat.addr));
        return;
      end
      cur_row  = exp_rows.pop_front();
      cur_beat = 0;
      if (longint'(grad_ow_beat.addr) != cur_row.addr || int'(grad_ow_beat.beats) != beats ||
          int'(grad_ow_beat.sample) != cur_row.sample ||
          int'(grad_ow_beat.feature) != cur_row.feature) begin
        fail($sformatf(
             "row %h (%0d beats, sample %0d, feature %0d) written, expected %h (sample %0d, feature %0d)",
             grad_ow_beat.addr,
             grad_ow_beat.beats,
             grad_ow_beat.sample,
             grad_ow_beat.feature,
             cur_row.addr,
             cur_row.sample,
             cur_row.feature
             ));
      end
      if (!first_beat_cycle.exists(cur_row.group)) first_beat_cycle[cur_row.group] = cycle;
    end
    if (cur_row == null) begin
      fail("beat outside a row");
      return;
    end
    if (grad_ow_beat.data !== cur_row.data[cur_beat]) begin
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        if (grad_ow_beat.data[lane*32+:32] !== cur_row.data[cur_beat][lane*32+:32]) begin
          fail($sformatf(
               "row %h beat %0d lane %0d: %h, expected %h",
               cur_row.addr,
               cur_beat,
               lane,
               grad_ow_beat.data[lane*32+:32],
               cur_row.data[cur_beat][lane*32+:32]
               ));
          break;
        end
      end
    end
    if (grad_ow_beat.last != (cur_beat == beats - 1)) fail("last flag on the wrong beat");
    last_beat_cycle[cur_row.group] = cycle;
    beats_written++;
    cur_beat++;
    if (cur_beat == beats || grad_ow_beat.last) begin
      longint due;
      due = cycle + longint'($urandom_range(sc.b_delay_min, sc.b_delay_max));
      b_last_due = (due > b_last_due) ? due : b_last_due + 1;
      b_rows.push_back(cur_row);
      b_due.push_back(b_last_due);
      rows_written++;
      cur_row = null;
    end
  endtask

  // Memory takes the row at its B response, so an early read sees the old row
  task automatic drive_row_done();
    ow_grad_row_done = 1'b0;
    if (b_rows.size() > 0 && b_due[0] <= cycle) begin
      row_c r;
      r = b_rows.pop_front();
      void'(b_due.pop_front());
      for (int b = 0; b < r.beats; b++) mem[(r.addr>>6)+b] = r.data[b];
      done_count[r.addr] = (done_count.exists(r.addr) ? done_count[r.addr] : 0) + 1;
      ow_grad_row_done   = 1'b1;
    end
  endtask

  // Test sequencing
  longint job_cycle;
  int state;
  int idle_wait;
  int holds;
  int rows_counted;
  int groups_counted;
  int holds_total;
  bit end_seen;

  task automatic check_job();
    int gap_max;
    int span;
    int groups_with_rows;
    if (exp_rows.size() != 0)
      fail($sformatf("%s: %0d rows never written", sc.name, exp_rows.size()));
    if (rows_counted != rows_expected)
      fail($sformatf("%s: %0d rows counted, %0d written", sc.name, rows_counted, rows_expected));
    groups_with_rows = 0;
    foreach (group_size[g]) if (group_size[g] > 0) groups_with_rows++;
    if (groups_counted != groups_with_rows)
      fail($sformatf(
           "%s: %0d groups counted, expected %0d", sc.name, groups_counted, groups_with_rows));
    gap_max = 0;
    span = 0;
    for (int g = 1; g < sc.groups; g++) begin
      if (first_beat_cycle.exists(
              g
          ) && last_beat_cycle.exists(
              g - 1
          ) && int'(first_beat_cycle[g] - last_beat_cycle[g-1]) > gap_max)
        gap_max = int'(first_beat_cycle[g] - last_beat_cycle[g-1]);
    end
    if (first_beat_cycle.size() > 0) begin
      int first;
      int last;
      void'(first_beat_cycle.first(first));
      void'(last_beat_cycle.last(last));
      span = int'(last_beat_cycle[last] - first_beat_cycle[first] + 1);
    end
    $display("grad_flush: %s done, %0d rows written, %0d not written, %0d beats in %0d cycles",
             sc.name, rows_expected, exp_errors, beats_written, span);
    $display(
        "grad_flush: %s: %0d reads after an earlier write of the row, %0d hold cycles, largest gap between groups %0d cycles",
        sc.name, reads_after_write, holds, gap_max);
    // Steady state from the second group, once the first reads have landed
    if (sc.gap_check) begin
      int steady_beats;
      int steady_span;
      steady_beats = (sc.groups - 1) * sc.entries * beats;
      steady_span  = int'(last_beat_cycle[sc.groups-1] - first_beat_cycle[1] + 1);
      $display("grad_flush: %s: %0d beats from the second group on in %0d cycles", sc.name,
               steady_beats, steady_span);
      if (gap_max > GAP_LIMIT)
        fail($sformatf(
             "%s: write port idle for %0d cycles between groups, limit %0d",
             sc.name,
             gap_max,
             GAP_LIMIT
             ));
      if (steady_span > steady_beats + steady_beats / 50 + 8)
        fail($sformatf("%s: %0d beats took %0d cycles", sc.name, steady_beats, steady_span));
    end
    if (sc.hold_expected && (reads_after_write == 0 || holds == 0))
      fail($sformatf("%s: no read waited for an earlier write", sc.name));
    if (sc.rd_fail_pct > 0 && exp_errors == 0) fail($sformatf("%s: no row error drawn", sc.name));
  endtask

  task automatic start_job();
    sc = scens[job_index];
    make_job();
    $display("grad_flush: job %0d (%s), D %0d, %0d groups of %0d entries, %0d rows to write",
             job_index, sc.name, (sc.dim + 1) * DIM_STEP, sc.groups, sc.entries, rows_expected);
    job_q = job_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job_q.dim = DIM_W'(sc.dim);
    job_q.backward = 1'b1;
    job_start = 1'b1;
    stub_group = 0;
    stub_state = 0;
    half_group = '{-1, -1};
    cur_row = null;
    b_last_due = 0;
    first_beat_cycle.delete();
    last_beat_cycle.delete();
    bursts.delete();
    rows_written = 0;
    beats_written = 0;
    reads_after_write = 0;
    holds = 0;
    rows_counted = 0;
    groups_counted = 0;
    end_seen = 1'b0;
    job_cycle = 0;
  endtask

  // Counter increments as the edge takes them
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_rows) rows_counted++;
      if (cnt_groups) groups_counted++;
      if (cnt_hold) begin
        holds++;
        holds_total++;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      state = 0;
      job_start = 1'b0;
      close_valid = 1'b0;
      row_rd_ready = 1'b0;
      row_beat_valid = '0;
      ow_grad_beat_ready = 1'b0;
      ow_grad_end_ready = 1'b0;
      ow_grad_row_done = 1'b0;
      list_pending = 1'b0;
      foreach (acc_pipe_valid[s]) acc_pipe_valid[s] = 1'b0;
    end else begin
      cycle++;
      job_cycle++;
      job_start = 1'b0;

      serve_reads();
      drive_read_beats();
      drive_row_done();

      case (state)
        0: begin
          if (job_index == scens.size()) begin
            if (bursts.size() != 0 || b_rows.size() != 0) fail("reads or writes left at the end");
            $display("grad_flush: %0d jobs, %0d hold cycles", scens.size(), holds_total);
            if (errors == 0) $display("PASS grad_flush");
            else $display("FAIL grad_flush: %0d errors", errors);
            $finish;
          end else begin
            start_job();
            state = 1;
          end
        end
        1: begin
          drive_stub();
          if (end_seen && b_rows.size() == 0) begin
            check_job();
            job_index++;
            idle_wait = 20;
            state = 2;
          end
          if (job_cycle > JOB_TIMEOUT) begin
            fail($sformatf(
                 "%s: time-out, %0d rows left, %0d B responses pending",
                 sc.name,
                 exp_rows.size(),
                 b_rows.size()
                 ));
            $display("FAIL grad_flush: %0d errors", errors);
            $finish;
          end
        end
        default: begin
          if (idle_wait > 0) idle_wait--;
          else state = 0;
        end
      endcase

      // Handshakes at the coming edge
      row_rd_ready = $urandom_range(99) < sc.rd_ready_pct;
      ow_grad_beat_ready = $urandom_range(99) < sc.ow_ready_pct;
      ow_grad_end_ready = 1'($urandom);
      if (row_rd_valid && row_rd_ready) accept_read();
      if (grad_ow_beat_valid && ow_grad_beat_ready) accept_beat();
      if (grad_ow_end_valid && ow_grad_end_ready) begin
        if (state != 1 || end_seen) fail("job status outside a job");
        if (exp_rows.size() != 0 || cur_row != null) fail("job status before the last row");
        if (grad_ow_end !== exp_end) begin
          fail($sformatf(
               "%s: status errs %b first %0d at (%0d, %0d) poisoned %0d, expected errs %b first %0d at (%0d, %0d) poisoned %0d",
               sc.name,
               grad_ow_end.errs,
               grad_ow_end.first_err,
               grad_ow_end.first_sample,
               grad_ow_end.first_feature,
               grad_ow_end.poisoned,
               exp_end.errs,
               exp_end.first_err,
               exp_end.first_sample,
               exp_end.first_feature,
               exp_end.poisoned
               ));
        end
        end_seen = 1'b1;
      end
      if (errors > MAX_ERRORS) begin
        $display("FAIL grad_flush: %0d errors", errors);
        $finish;
      end
    end
  end

  initial begin
    make_scens();
    job_index = 0;
    holds_total = 0;
    errors = 0;
    bag_status = '0;
    job_q = '0;
    close_half = 1'b0;
    close_entries = '0;
    close_last = 1'b0;
    acc_rd_data = '0;
    acc_rd_ue = 1'b0;
    list_rd_entry = '0;
    list_rd_poison = 1'b0;
    $display("grad_flush: %0d read ports, %0d scenarios", NUM_RD_PORTS, scens.size());

    // Asynchronous reset from a known level, released between edges
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
  end

endmodule
