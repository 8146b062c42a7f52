// Gradient unit testbench

module tb_grad_unit;
  import fsh_pkg::*;

  parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS;
  parameter int D_MAX = DEFAULT_D_MAX;
  parameter int GRAD_WORDS = DEFAULT_GRAD_WORDS;
  parameter int GRAD_SETS = DEFAULT_GRAD_SETS;
  parameter int GRAD_WAYS = DEFAULT_GRAD_WAYS;

  localparam int MAX_ERRORS = 20;
  localparam int RESET_CYCLES = 4;
  localparam longint JOB_TIMEOUT = 200_000;
  localparam int BEAT_LANES = AXI_DATA_W / 32;
  localparam int SET_W = $clog2(GRAD_SETS);

  import "DPI-C" function int unsigned grad_fp32_add(
    input int unsigned a,
    input int unsigned b
  );

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Design under test
  logic cmd_grad_job_valid;
  logic grad_cmd_job_ready;
  job_t cmd_grad_job;
  logic idx_grad_bag_valid;
  logic grad_idx_bag_ready;
  bag_t idx_grad_bag;
  logic idx_grad_row_valid;
  logic grad_idx_row_ready;
  rowreq_t idx_grad_row;
  logic grad_issue_rd_valid;
  logic issue_grad_rd_ready;
  drd_t grad_issue_rd;
  logic [NUM_RD_PORTS-1:0] rob_grad_beat_valid;
  dbeat_t rob_grad_beat[NUM_RD_PORTS];
  logic grad_ow_beat_valid;
  logic ow_grad_beat_ready;
  gwbeat_t grad_ow_beat;
  logic grad_ow_end_valid;
  logic ow_grad_end_ready;
  gend_t grad_ow_end;
  logic ow_grad_row_done;
  logic grad_hot_upd_valid;
  gwbeat_t grad_hot_upd;
  logic [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] grad_cmd_count;
  logic [GRAD_COUNTERS-1:0] cmd_grad_count_clear;
  logic cmd_grad_inject_arm;
  grad_inject_t cmd_grad_inject;
  logic grad_cmd_inject_done;

  fsh_grad #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .D_MAX       (D_MAX),
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_grad_job_valid  (cmd_grad_job_valid),
      .grad_cmd_job_ready  (grad_cmd_job_ready),
      .cmd_grad_job        (cmd_grad_job),
      .idx_grad_bag_valid  (idx_grad_bag_valid),
      .grad_idx_bag_ready  (grad_idx_bag_ready),
      .idx_grad_bag        (idx_grad_bag),
      .idx_grad_row_valid  (idx_grad_row_valid),
      .grad_idx_row_ready  (grad_idx_row_ready),
      .idx_grad_row        (idx_grad_row),
      .grad_issue_rd_valid (grad_issue_rd_valid),
      .issue_grad_rd_ready (issue_grad_rd_ready),
      .grad_issue_rd       (grad_issue_rd),
      .rob_grad_beat_valid (rob_grad_beat_valid),
      .rob_grad_beat       (rob_grad_beat),
      .grad_ow_beat_valid  (grad_ow_beat_valid),
      .ow_grad_beat_ready  (ow_grad_beat_ready),
      .grad_ow_beat        (grad_ow_beat),
      .grad_ow_end_valid   (grad_ow_end_valid),
      .ow_grad_end_ready   (ow_grad_end_ready),
      .grad_ow_end         (grad_ow_end),
      .ow_grad_row_done    (ow_grad_row_done),
      .grad_hot_upd_valid  (grad_hot_upd_valid),
      .grad_hot_upd        (grad_hot_upd),
      .grad_cmd_count      (grad_cmd_count),
      .cmd_grad_count_clear(cmd_grad_count_clear),
      .cmd_grad_inject_arm (cmd_grad_inject_arm),
      .cmd_grad_inject     (cmd_grad_inject),
      .grad_cmd_inject_done(grad_cmd_inject_done)
  );

  // Jobs: sum mode, FP32 gradients, destination rows drawn from a small pool
  typedef struct {
    string name;
    int    dim;
    int    tables;
    int    batch;
    int    length_max;
    int    pool;
  } jobdef_t;

  jobdef_t jobdefs[$];

  class row_c;
    longint addr;
    int sample;
    int feature;
    logic [AXI_DATA_W-1:0] data[];
  endclass

  class entry_c;
    longint addr;
    int sample;
    int feature;
    int writes_before;
    logic [31:0] acc[];
  endclass

  jobdef_t jd;
  int job_index;
  int beats;
  int words;
  int dim_elems;
  longint dy_base;
  longint table_base[];
  logic [AXI_DATA_W-1:0] mem[longint];
  bag_t bag_queue[$];
  rowreq_t row_queue[$];
  row_c exp_rows[$];
  int occ_entry[longint];
  int entry_writes_before[$];
  int read_count[longint];
  int done_count[longint];
  int lookups;
  int entries_total;
  int groups_total;
  int rows_expected;

  int errors;
  longint cycle;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR grad: %s", msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL grad: stopped at the first error");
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

  function automatic logic [31:0] rand_value();
    return {1'($urandom), 8'(115 + $urandom_range(20)), 23'($urandom)};
  endfunction

  // Set of a row: address bits 47:6 folded slice by slice
  function automatic int set_of(longint addr);
    int set;
    set = 0;
    for (int b = 6; b < ADDR_W; b++) set ^= int'((addr >> b) & 1) << ((b - 6) % SET_W);
    return set;
  endfunction

  // Expected groups in contribution order, then the row writes
  task automatic make_job();
    longint pools[][$];
    entry_c all_entries[$];
    int entry_of[longint];
    int ways_used[int];
    int fill;
    int group;
    int pitch;
    logic [AXI_DATA_W-1:0] exp_mem[longint];

    beats = jd.dim + 1;
    words = (jd.dim >> 2) + 1;
    dim_elems = beats * BEAT_LANES;
    pitch = beats * 64;
    mem.delete();
    bag_queue.delete();
    row_queue.delete();
    exp_rows.delete();
    occ_entry.delete();
    read_count.delete();
    done_count.delete();
    lookups = 0;

    dy_base = 64'h0000_0001_0000_0000 + longint'($urandom_range(1 << 12)) * 64;
    table_base = new[jd.tables + 1];
    pools = new[jd.tables + 1];
    for (int t = 1; t <= jd.tables; t++) begin
      table_base[t] = 64'h0000_0008_0000_0000 + longint'(t) * 64'h1000_0000 +
          longint'($urandom_range(1 << 12)) * 64;
      for (int r = 0; r < jd.pool; r++) begin
        longint addr;
        addr = table_base[t] + longint'($urandom_range(1 << 14)) * longint'(pitch);
        pools[t].push_back(addr);
        if (!mem.exists(addr >> 6)) begin
          for (int b = 0; b < beats; b++) begin
            for (int lane = 0; lane < BEAT_LANES; lane++)
            mem[(addr>>6)+b][lane*32+:32] = rand_value();
          end
        end
      end
    end
    for (int s = 0; s < jd.batch; s++) begin
      for (int t = 1; t <= jd.tables; t++) begin
        for (int b = 0; b < beats; b++) begin
          for (int lane = 0; lane < BEAT_LANES; lane++) begin
            mem[((dy_base+longint'((s*jd.tables+t-1)*pitch))>>6)+b][lane*32+:32] = rand_value();
          end
        end
      end
    end
    exp_mem = mem;

    // Bags table by table, lookups in list order. Groups follow one another,
    // so the entries in allocation order are the row writes in order.
    fill = 0;
    group = 0;
    groups_total = 0;
    for (int t = 1; t <= jd.tables; t++) begin
      for (int s = 0; s < jd.batch; s++) begin
        bag_t bag;
        int length;
        longint dy_addr;
        length = $urandom_range(jd.length_max);
        dy_addr = dy_base + longint'((s * jd.tables + t - 1) * pitch);
        bag = '0;
        bag.meta.sample = SAMPLE_W'(s);
        bag.meta.last_sample = s == jd.batch - 1;
        bag.meta.last_feature = FEAT_W'(jd.tables);
        bag.meta.dim = DIM_W'(jd.dim);
        bag.feature = FEAT_W'(t);
        bag.fmt = FMT_FP32;
        bag.mode = MODE_SUM;
        bag.rows = BAG_LEN_W'(length);
        bag.recip = FP32_ONE;
        bag_queue.push_back(bag);
        for (int i = 0; i < length; i++) begin
          rowreq_t req;
          longint addr;
          int set;
          entry_c e;
          addr = pools[t][$urandom_range(jd.pool-1)];
          req = '0;
          req.addr = ADDR_W'(addr);
          req.fmt = FMT_FP32;
          req.dim = DIM_W'(jd.dim);
          req.beats = ROW_BEATS_W'(beats);
          req.weight = FP32_ONE;
          row_queue.push_back(req);
          lookups++;

          // Add into the group's entry, open one, or close the group
          set = set_of(addr);
          if (!entry_of.exists(addr)) begin
            if ((ways_used.exists(
                    set
                ) ? ways_used[set] : 0) == GRAD_WAYS || fill + words > GRAD_WORDS) begin
              group++;
              entry_of.delete();
              ways_used.delete();
              fill = 0;
            end
            if (group == groups_total) groups_total++;
            e = new();
            e.addr = addr;
            e.sample = s;
            e.feature = t;
            e.acc = new[dim_elems];
            for (int k = 0; k < dim_elems; k++) begin
              e.acc[k] = mem[((dy_addr)>>6)+k/BEAT_LANES][(k%BEAT_LANES)*32+:32];
            end
            entry_of[addr] = all_entries.size();
            all_entries.push_back(e);
            ways_used[set] = (ways_used.exists(set) ? ways_used[set] : 0) + 1;
            fill += words;
          end else begin
            e = all_entries[entry_of[addr]];
            for (int k = 0; k < dim_elems; k++) begin
              e.acc[k] =
                  fp32_add(e.acc[k], mem[((dy_addr)>>6)+k/BEAT_LANES][(k%BEAT_LANES)*32+:32]);
            end
          end
        end
      end
    end

    // Row writes in group and entry order
    entries_total = 0;
    entry_writes_before.delete();
    begin
      foreach (all_entries[i]) begin
        entry_c e;
        row_c   r;
        longint key;
        e = all_entries[i];
        key = e.addr * 256 + longint'(read_count.exists(e.addr) ? read_count[e.addr] : 0);
        occ_entry[key] = entries_total;
        entry_writes_before.push_back(done_count.exists(e.addr) ? done_count[e.addr] : 0);
        read_count[e.addr] = read_count.exists(e.addr) ? read_count[e.addr] + 1 : 1;
        done_count[e.addr] = entry_writes_before[entries_total] + 1;
        r = new();
        r.addr = e.addr;
        r.sample = e.sample;
        r.feature = e.feature;
        r.data = new[beats];
        for (int b = 0; b < beats; b++) begin
          for (int lane = 0; lane < BEAT_LANES; lane++) begin
            r.data[b][lane*32+:32] =
                fp32_add(exp_mem[(e.addr>>6)+b][lane*32+:32], e.acc[b*BEAT_LANES+lane]);
          end
          exp_mem[(e.addr>>6)+b] = r.data[b];
        end
        exp_rows.push_back(r);
        entries_total++;
      end
    end
    rows_expected = exp_rows.size();
    read_count.delete();
    done_count.delete();
  endtask

  // Read memory: out-of-order bursts split at 4 KB
  class burst_c;
    int port;
    longint due;
    logic [GRAD_TAG_W-1:0] tag;
    int land;
    int sent;
    logic [AXI_DATA_W-1:0] data[];
  endclass

  burst_c bursts[$];
  int dy_reads;
  int row_reads;

  task automatic accept_read();
    longint addr;
    int first_beats;
    addr = longint'(grad_issue_rd.addr);
    if (grad_issue_rd.tag[GRAD_TAG_ROW]) begin
      longint key;
      int occ;
      int e;
      row_reads++;
      occ = read_count.exists(addr) ? read_count[addr] : 0;
      read_count[addr] = occ + 1;
      key = addr * 256 + longint'(occ);
      if (!occ_entry.exists(key)) begin
        fail($sformatf("read of row %h, occurrence %0d, which no entry asks for", addr, occ));
      end else begin
        e = occ_entry[key];
        if ((done_count.exists(addr) ? done_count[addr] : 0) != entry_writes_before[e])
          fail($sformatf("read of row %h before the B responses of its earlier writes", addr));
      end
    end else begin
      dy_reads++;
    end
    first_beats = (4096 - int'(addr % 4096)) / 64;
    if (first_beats > int'(grad_issue_rd.beats)) first_beats = int'(grad_issue_rd.beats);
    for (int part = 0; part < 2; part++) begin
      burst_c b;
      int from;
      int count;
      from  = (part == 0) ? 0 : first_beats;
      count = (part == 0) ? first_beats : int'(grad_issue_rd.beats) - first_beats;
      if (count == 0) continue;
      b = new();
      b.port = int'(grad_issue_rd.port);
      b.due = cycle + longint'($urandom_range(5, 120));
      b.tag = grad_issue_rd.tag;
      b.land = int'(grad_issue_rd.beat) + from;
      b.sent = 0;
      b.data = new[count];
      for (int i = 0; i < count; i++) begin
        if (!mem.exists((addr >> 6) + from + i)) fail($sformatf("read of %h outside memory", addr));
        b.data[i] = mem[(addr>>6)+from+i];
      end
      bursts.push_back(b);
    end
  endtask

  task automatic drive_read_beats();
    rob_grad_beat_valid = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      int due[$];
      rob_grad_beat[p] = dbeat_t'({$urandom, $urandom, $urandom});
      foreach (bursts[i]) if (bursts[i].port == p && bursts[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        burst_c b;
        int pick;
        pick = due[$urandom_range(due.size()-1)];
        b = bursts[pick];
        rob_grad_beat_valid[p] = 1'b1;
        rob_grad_beat[p].tag = b.tag;
        rob_grad_beat[p].beat = ROB_BEAT_W'(b.land + b.sent);
        rob_grad_beat[p].err = 1'b0;
        rob_grad_beat[p].last = b.sent == b.data.size() - 1;
        rob_grad_beat[p].data = b.data[b.sent];
        b.sent++;
        if (b.sent == b.data.size()) bursts.delete(pick);
      end
    end
  endtask

  // Output writer: row order and values, late B responses, cache copy
  row_c cur_row;
  int cur_beat;
  row_c b_rows[$];
  longint b_due[$];
  longint b_last_due;
  int beats_written;
  int hot_beats;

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
             "row %h (sample %0d, feature %0d) written, expected %h (sample %0d, feature %0d)",
             grad_ow_beat.addr,
             grad_ow_beat.sample,
             grad_ow_beat.feature,
             cur_row.addr,
             cur_row.sample,
             cur_row.feature
             ));
      end
    end
    if (cur_row == null) begin
      fail("beat outside a row");
      return;
    end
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
    beats_written++;
    cur_beat++;
    if (cur_beat == beats) begin
      longint due;
      due = cycle + longint'($urandom_range(50, 400));
      b_last_due = (due > b_last_due) ? due : b_last_due + 1;
      b_rows.push_back(cur_row);
      b_due.push_back(b_last_due);
      cur_row = null;
    end
  endtask

  task automatic drive_row_done();
    ow_grad_row_done = 1'b0;
    if (b_rows.size() > 0 && b_due[0] <= cycle) begin
      row_c r;
      r = b_rows.pop_front();
      void'(b_due.pop_front());
      for (int b = 0; b < beats; b++) mem[(r.addr>>6)+b] = r.data[b];
      done_count[r.addr] = (done_count.exists(r.addr) ? done_count[r.addr] : 0) + 1;
      ow_grad_row_done   = 1'b1;
    end
  endtask

  // Index fetch: bag tokens and row requests on their own channels
  bit bag_taken;
  bit row_taken;
  bit job_taken;

  // Handshakes with the unit's ready outputs, as the edge takes them
  always @(posedge clk) begin
    bag_taken <= rst_n && idx_grad_bag_valid && grad_idx_bag_ready;
    row_taken <= rst_n && idx_grad_row_valid && grad_idx_row_ready;
    job_taken <= rst_n && cmd_grad_job_valid && grad_cmd_job_ready;
  end

  task automatic drive_index();
    if (bag_taken) void'(bag_queue.pop_front());
    if (row_taken) void'(row_queue.pop_front());
    if (!idx_grad_bag_valid || bag_taken) begin
      idx_grad_bag_valid = bag_queue.size() > 0 && $urandom_range(9) != 0;
      if (idx_grad_bag_valid) idx_grad_bag = bag_queue[0];
    end
    if (!idx_grad_row_valid || row_taken) begin
      idx_grad_row_valid = row_queue.size() > 0 && $urandom_range(9) != 0;
      if (idx_grad_row_valid) idx_grad_row = row_queue[0];
    end
  endtask

  // Test sequencing
  int state;
  longint job_cycle;
  bit end_seen;
  bit job_sent;

  task automatic check_job();
    int expected[GRAD_COUNTERS];
    expected = '{default: -1};
    expected[GRAD_CNT_CONTRIB] = lookups;
    expected[GRAD_CNT_MERGED] = lookups - entries_total;
    expected[GRAD_CNT_ROWS] = rows_expected;
    expected[GRAD_CNT_GROUPS] = groups_total;
    expected[GRAD_CNT_CORRECTED] = 0;
    expected[GRAD_CNT_UNCORRECTED] = 0;
    if (exp_rows.size() != 0)
      fail($sformatf("%s: %0d rows never written", jd.name, exp_rows.size()));
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      if (expected[c] >= 0 && int'(grad_cmd_count[c]) != expected[c])
        fail($sformatf(
             "%s: counter %0d is %0d, expected %0d", jd.name, c, grad_cmd_count[c], expected[c]));
    end
    if (hot_beats != beats_written)
      fail($sformatf(
           "%s: %0d beats copied to the cache, %0d written", jd.name, hot_beats, beats_written));
    $display(
        "grad: %s done, %0d lookups, %0d groups, %0d rows, %0d dY reads, %0d row reads, %0d hold cycles, %0d cycles",
        jd.name, lookups, groups_total, rows_expected, dy_reads, row_reads,
        grad_cmd_count[GRAD_CNT_HOLDS], job_cycle);
  endtask

  task automatic start_job();
    jd = jobdefs[job_index];
    make_job();
    $display(
        "grad: job %0d (%s), D %0d, %0d tables, batch %0d, %0d lookups, %0d groups, %0d rows to write",
        job_index, jd.name, beats * DIM_STEP, jd.tables, jd.batch, lookups, groups_total,
        rows_expected);
    cmd_grad_job = job_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    cmd_grad_job.rejected = 1'b0;
    cmd_grad_job.err = ERR_NONE;
    cmd_grad_job.batch = SAMPLE_W'(jd.batch);
    cmd_grad_job.last_feature = FEAT_W'(jd.tables);
    cmd_grad_job.dim = DIM_W'(jd.dim);
    cmd_grad_job.mode = MODE_SUM;
    cmd_grad_job.dense_bf16 = 1'b0;
    cmd_grad_job.backward = 1'b1;
    cmd_grad_job.dense_addr = ADDR_W'(dy_base);
    cmd_grad_job_valid = 1'b1;
    cmd_grad_count_clear = '1;
    cur_row = null;
    b_last_due = 0;
    beats_written = 0;
    hot_beats = 0;
    dy_reads = 0;
    row_reads = 0;
    end_seen = 1'b0;
    job_cycle = 0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      state = 0;
      cmd_grad_job_valid = 1'b0;
      idx_grad_bag_valid = 1'b0;
      idx_grad_row_valid = 1'b0;
      issue_grad_rd_ready = 1'b0;
      rob_grad_beat_valid = '0;
      ow_grad_beat_ready = 1'b0;
      ow_grad_end_ready = 1'b0;
      ow_grad_row_done = 1'b0;
      cmd_grad_count_clear = '0;
      cmd_grad_inject_arm = 1'b0;
    end else begin
      cycle++;
      job_cycle++;
      cmd_grad_count_clear = '0;
      if (job_taken) cmd_grad_job_valid = 1'b0;

      drive_read_beats();
      drive_row_done();
      if (state == 1) drive_index();

      case (state)
        0: begin
          if (job_index == jobdefs.size()) begin
            if (bursts.size() != 0 || b_rows.size() != 0) fail("reads or writes left at the end");
            if (errors == 0) $display("PASS grad");
            else $display("FAIL grad: %0d errors", errors);
            $finish;
          end else begin
            start_job();
            state = 1;
          end
        end
        1: begin
          if (end_seen && b_rows.size() == 0) begin
            check_job();
            job_index++;
            state = 0;
          end
          if (job_cycle > JOB_TIMEOUT) begin
            fail($sformatf(
                 "%s: time-out, %0d bags and %0d rows not taken, %0d rows not written",
                 jd.name,
                 bag_queue.size(),
                 row_queue.size(),
                 exp_rows.size()
                 ));
            $display("FAIL grad: %0d errors", errors);
            $finish;
          end
        end
        default: state = 0;
      endcase

      // Handshakes at the coming edge
      issue_grad_rd_ready = $urandom_range(9) != 0;
      ow_grad_beat_ready  = $urandom_range(9) != 0;
      ow_grad_end_ready   = 1'($urandom);
      if (grad_issue_rd_valid && issue_grad_rd_ready) accept_read();
      if (grad_ow_beat_valid && ow_grad_beat_ready) accept_beat();
      if (grad_ow_end_valid && ow_grad_end_ready) begin
        if (exp_rows.size() != 0 || cur_row != null) fail("job status before the last row");
        if (grad_ow_end !== '0)
          fail($sformatf("%s: status %p, expected no error", jd.name, grad_ow_end));
        end_seen = 1'b1;
      end
      if (errors > MAX_ERRORS) begin
        $display("FAIL grad: %0d errors", errors);
        $finish;
      end
    end
  end

  // Cache copy of every accepted beat
  always @(posedge clk) begin
    if (rst_n && grad_hot_upd_valid) begin
      hot_beats++;
      if (!(grad_ow_beat_valid && ow_grad_beat_ready) || grad_hot_upd !== grad_ow_beat)
        fail("cache copy differs from the accepted beat");
    end
  end

  initial begin
    jobdefs.push_back('{"merge", 3, 2, 12, 4, 8});
    jobdefs.push_back('{"wide", 7, 1, 24, 5, 14});
    jobdefs.push_back('{"narrow", 0, 3, 10, 6, 20});
    jobdefs.push_back('{"empty", 1, 1, 4, 0, 1});
    job_index = 0;
    errors = 0;
    cmd_grad_inject = '0;
    $display("grad: %0d read ports, GRAD_WORDS %0d, GRAD_SETS %0d, GRAD_WAYS %0d", NUM_RD_PORTS,
             GRAD_WORDS, GRAD_SETS, GRAD_WAYS);

    // Asynchronous reset from a known level, released between edges
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
  end

endmodule
