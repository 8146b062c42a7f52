// Gradient unit testbench

module tb_grad;
  import fsh_pkg::*;

  parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS;
  parameter int D_MAX = DEFAULT_D_MAX;
  parameter int GRAD_WORDS = DEFAULT_GRAD_WORDS;
  parameter int GRAD_SETS = DEFAULT_GRAD_SETS;
  parameter int GRAD_WAYS = DEFAULT_GRAD_WAYS;

  localparam int MAX_ERRORS = 20;
  localparam int RESET_CYCLES = 4;
  localparam longint JOB_TIMEOUT = 300_000;
  localparam int QUIET_CYCLES = 64;
  localparam int SETTLE_CYCLES = 16;
  localparam int BEAT_LANES = AXI_DATA_W / 32;
  localparam int MODEL_COUNTERS = 6;
  localparam int BEAT_GAP_PCT = 10;

  // Timing fields of a job, in case file order
  localparam int T_BAG_GAP = 0;
  localparam int T_ROW_GAP = 1;
  localparam int T_RD_READY = 2;
  localparam int T_LAT = 3;
  localparam int T_OW_READY = 4;
  localparam int T_B_MIN = 5;
  localparam int T_B_MAX = 6;
  localparam int T_B_HOLD_PCT = 7;
  localparam int T_B_HOLD_MIN = 8;
  localparam int T_B_HOLD_MAX = 9;
  localparam int T_END_READY = 10;
  localparam int TIMING_FIELDS = 11;

  localparam int LAT_SHORT = 0;
  localparam int LAT_LONG = 1;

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

  // Case contents
  typedef struct {
    int writes_before;
    bit optional;
  } rowread_t;

  class write_c;
    longint addr;
    int beats;
    int sample;
    int feature;
    int hold;
    logic [AXI_DATA_W-1:0] data[$];
  endclass

  string counter_names[GRAD_COUNTERS] = '{
      "GRAD_CONTRIB",
      "GRAD_MERGED",
      "GRAD_ROWS",
      "GRAD_GROUPS",
      "GRAD_ECC_CORR",
      "GRAD_ECC_UNCORR",
      "GRAD_STALLS",
      "GRAD_HOLDS"
  };

  int fd;
  string case_path;
  string case_name;
  int case_seed;
  int seed;
  int jobs_total;
  int errors;
  longint cycle;
  bit finished;
  bit trace;

  logic [AXI_DATA_W-1:0] mem[longint];
  bit rd_fail[longint];

  int job_number;
  job_t job_token;
  bit job_clear;
  int timing[TIMING_FIELDS];
  bag_t bags[$];
  rowreq_t rows[$];
  int row_bag[$];
  int inject_row[$];
  logic [31:0] inject_value[$];
  int dy_reads[longint];
  int dy_optional[longint];
  int dy_beats[longint];
  rowread_t row_reads[longint][$];
  bit row_optional[longint];
  int row_beats;
  write_c writes[$];
  gend_t exp_status;
  longint exp_count[MODEL_COUNTERS];
  bit stall_zero;
  bit hold_zero;
  bit hold_min;
  int bags_sent;
  int rows_sent;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS)
      $display("ERROR grad: %s job %0d seed %0d (run seed %0d): %s", case_name, job_number, case_seed, seed,
               msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL grad: stopped at the first error");
  endfunction

  // Loops and the clocked blocks stop on finished, because $finish ends the run only after them
  function automatic void give_up(string msg);
    fail(msg);
    $display("FAIL grad: %s, %0d errors", case_name, errors);
    finished = 1'b1;
    $finish;
  endfunction

  // Read one job's lines, the image beats before it included
  task automatic load_job();
    string line;
    string key;
    bit done;
    bags.delete();
    rows.delete();
    row_bag.delete();
    inject_row.delete();
    inject_value.delete();
    dy_reads.delete();
    dy_optional.delete();
    dy_beats.delete();
    row_reads.delete();
    row_optional.delete();
    writes.delete();
    done = 1'b0;
    while (!done && !finished) begin
      if ($fgets(line, fd) == 0) give_up("case file ends inside a job");
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "mem": begin
          longint addr;
          logic [AXI_DATA_W-1:0] data;
          if ($sscanf(line, "mem %h %h", addr, data) != 2) give_up({"bad line: ", line});
          mem[addr>>6] = data;
        end
        "rderr": begin
          longint addr;
          if ($sscanf(line, "rderr %h", addr) != 1) give_up({"bad line: ", line});
          rd_fail[addr>>6] = 1'b1;
        end
        "job": begin
          int number, slot, batch, tables, dim, mode, idx64, bf16, half, clear, bag_count, row_count;
          longint dy;
          if ($sscanf(
                  line,
                  "job %d %d %d %d %d %d %d %d %d %h %d %d %d",
                  number,
                  slot,
                  batch,
                  tables,
                  dim,
                  mode,
                  idx64,
                  bf16,
                  half,
                  dy,
                  clear,
                  bag_count,
                  row_count
              ) != 13)
            give_up({"bad line: ", line});
          job_number = number;
          job_token = '0;
          job_token.job = JOB_W'(slot);
          job_token.err = ERR_NONE;
          job_token.batch = SAMPLE_W'(batch);
          job_token.last_feature = FEAT_W'(tables);
          job_token.dim = DIM_W'(dim);
          job_token.mode = mode_e'(mode);
          job_token.idx64 = 1'(idx64);
          job_token.dense_bf16 = 1'(bf16);
          job_token.backward = 1'b1;
          job_token.table_half = 1'(half);
          job_token.dense_addr = ADDR_W'(dy);
          job_clear = 1'(clear);
          row_beats = dim + 1;
        end
        "timing": begin
          if ($sscanf(
                  line,
                  "timing %d %d %d %d %d %d %d %d %d %d %d",
                  timing[0],
                  timing[1],
                  timing[2],
                  timing[3],
                  timing[4],
                  timing[5],
                  timing[6],
                  timing[7],
                  timing[8],
                  timing[9],
                  timing[10]
              ) != TIMING_FIELDS)
            give_up({"bad line: ", line});
        end
        "bag": begin
          int sample, last, feature, poison, err;
          logic [31:0] length, recip;
          bag_t bag;
          if ($sscanf(
                  line, "bag %d %d %d %h %h %d %d", sample, last, feature, length, recip, poison, err
              ) != 7)
            give_up({"bad line: ", line});
          bag = '0;
          bag.meta.job = job_token.job;
          bag.meta.sample = SAMPLE_W'(sample);
          bag.meta.last_sample = 1'(last);
          bag.meta.last_feature = job_token.last_feature;
          bag.meta.dim = job_token.dim;
          bag.feature = FEAT_W'(feature);
          bag.fmt = FMT_FP32;
          bag.mode = job_token.mode;
          bag.rows = length;
          bag.recip = recip;
          bag.poison = 1'(poison);
          bag.err = err_e'(err);
          for (int k = 0; k < int'(length); k++) row_bag.push_back(bags.size());
          bags.push_back(bag);
        end
        "row": begin
          longint addr;
          logic [31:0] weight;
          int poison, err;
          rowreq_t row;
          if ($sscanf(line, "row %h %h %d %d", addr, weight, poison, err) != 4)
            give_up({"bad line: ", line});
          row = '0;
          row.addr = ADDR_W'(addr);
          row.fmt = FMT_FP32;
          row.dim = job_token.dim;
          row.beats = ROW_BEATS_W'(row_beats);
          row.poison = 1'(poison);
          row.err = err_e'(err);
          row.weight = weight;
          rows.push_back(row);
        end
        "inject": begin
          int row;
          logic [31:0] value;
          if ($sscanf(line, "inject %d %h", row, value) != 2) give_up({"bad line: ", line});
          inject_row.push_back(row);
          inject_value.push_back(value);
        end
        "dyread": begin
          longint addr;
          int count, optional;
          if ($sscanf(line, "dyread %h %d %d", addr, count, optional) != 3)
            give_up({"bad line: ", line});
          if (optional != 0) dy_optional[addr] = dy_optional.exists(addr) ? dy_optional[addr] + 1 : 1;
          else dy_reads[addr] = dy_reads.exists(addr) ? dy_reads[addr] + 1 : 1;
          dy_beats[addr] = count;
        end
        "rowread": begin
          longint addr;
          int count, prior, optional;
          rowread_t read;
          if ($sscanf(line, "rowread %h %d %d %d", addr, count, prior, optional) != 4)
            give_up({"bad line: ", line});
          read.writes_before = prior;
          read.optional = 1'(optional);
          row_reads[addr].push_back(read);
          if (optional != 0) row_optional[addr] = 1'b1;
        end
        "write": begin
          write_c w;
          longint addr;
          int count, sample, feature, hold;
          if ($sscanf(line, "write %h %d %d %d %d", addr, count, sample, feature, hold) != 5)
            give_up({"bad line: ", line});
          w = new();
          w.addr = addr;
          w.beats = count;
          w.sample = sample;
          w.feature = feature;
          w.hold = hold;
          for (int b = 0; b < count && !finished; b++) begin
            logic [AXI_DATA_W-1:0] data;
            if ($fgets(line, fd) == 0 || $sscanf(line, "data %h", data) != 1)
              give_up("write without its data lines");
            w.data.push_back(data);
          end
          writes.push_back(w);
        end
        "status": begin
          int errs, code, sample, feature, poisoned;
          if ($sscanf(line, "status %h %d %d %d %d", errs, code, sample, feature, poisoned) != 5)
            give_up({"bad line: ", line});
          exp_status = '0;
          exp_status.errs = ERR_KINDS'(errs);
          exp_status.first_err = err_e'(code);
          exp_status.first_sample = SAMPLE_W'(sample);
          exp_status.first_feature = FEAT_W'(feature);
          exp_status.poisoned = 32'(poisoned);
        end
        "counters": begin
          int s0, h0, h1;
          if ($sscanf(
                  line,
                  "counters %d %d %d %d %d %d %d %d %d",
                  exp_count[0],
                  exp_count[1],
                  exp_count[2],
                  exp_count[3],
                  exp_count[4],
                  exp_count[5],
                  s0,
                  h0,
                  h1
              ) != 9)
            give_up({"bad line: ", line});
          stall_zero = 1'(s0);
          hold_zero = 1'(h0);
          hold_min = 1'(h1);
        end
        "endjob": done = 1'b1;
        default: give_up({"unknown line: ", line});
      endcase
    end
  endtask

  // Handshakes taken at the rising edge, acted on at the next falling edge
  bit fire_job;
  bit fire_bag;
  bit fire_row;
  bit fire_rd;
  drd_t taken_rd;
  bit fire_beat;
  gwbeat_t taken_beat;
  bit fire_end;
  gend_t taken_end;
  bit fire_done;
  bit inject_taken;

  always @(posedge clk) begin
    if (rst_n && !finished) begin
      fire_job = cmd_grad_job_valid && grad_cmd_job_ready;
      fire_bag = idx_grad_bag_valid && grad_idx_bag_ready;
      fire_row = idx_grad_row_valid && grad_idx_row_ready;
      fire_rd = grad_issue_rd_valid && issue_grad_rd_ready;
      taken_rd = grad_issue_rd;
      fire_beat = grad_ow_beat_valid && ow_grad_beat_ready;
      taken_beat = grad_ow_beat;
      fire_end = grad_ow_end_valid && ow_grad_end_ready;
      taken_end = grad_ow_end;
      inject_taken = grad_cmd_inject_done;

      // Every accepted row beat goes to the cache as well, in the same cycle
      if (grad_hot_upd_valid !== fire_beat) begin
        fail($sformatf("cache update valid %b with row beat valid %b and ready %b", grad_hot_upd_valid,
                       grad_ow_beat_valid, ow_grad_beat_ready));
      end else if (fire_beat && grad_hot_upd !== grad_ow_beat) begin
        fail($sformatf("cache update beat of row %h differs from the row beat", grad_ow_beat.addr));
      end
    end
  end

  // Read memory with bursts split at 4 KB and returned out of order
  class burst_c;
    int port;
    longint due;
    logic [GRAD_TAG_W-1:0] tag;
    int land;
    int sent;
    bit err[$];
    logic [AXI_DATA_W-1:0] data[$];
  endclass

  burst_c bursts[$];
  int pending_writes[longint];
  int done_writes[longint];
  int reads_seen;
  int reads_after_write;

  function automatic int read_latency();
    int kind;
    kind = timing[T_LAT];
    if (kind > LAT_LONG) kind = $urandom_range(1);
    return (kind == LAT_SHORT) ? $urandom_range(1, 20) : $urandom_range(190, 210);
  endfunction

  task automatic accept_read(drd_t rd);
    longint addr;
    int beats;
    int first_beats;
    bit row_read;
    addr = longint'(rd.addr);
    beats = int'(rd.beats);
    row_read = rd.tag[GRAD_TAG_ROW];
    reads_seen++;
    if (trace)
      $display("grad: cycle %0d: %s read of %0d beats at %h on port %0d", cycle, row_read ? "row" : "gradient",
               beats, addr, rd.port);
    if (int'(rd.port) >= NUM_RD_PORTS) fail($sformatf("read of %h on port %0d", addr, rd.port));
    if (addr % 64 != 0 || beats < 1 || beats > GRAD_ROW_BEATS_MAX)
      fail($sformatf("read of %0d beats at %h", beats, addr));

    // Match the read with the model's
    if (!row_read) begin
      if (dy_reads.exists(addr) && dy_reads[addr] > 0) begin
        dy_reads[addr]--;
      end else if (dy_optional.exists(addr) && dy_optional[addr] > 0) begin
        dy_optional[addr]--;
      end else begin
        fail($sformatf("gradient read at %h, which no bag of the model reads", addr));
      end
      if (dy_beats.exists(addr) && dy_beats[addr] != beats)
        fail($sformatf("gradient read at %h of %0d beats, expected %0d", addr, beats, dy_beats[addr]));
    end else begin
      int done;
      done = done_writes.exists(addr) ? done_writes[addr] : 0;
      if (pending_writes.exists(addr) && pending_writes[addr] > 0)
        fail($sformatf("row %h read while %0d of its writes wait for the B response", addr,
                       pending_writes[addr]));
      if (!row_reads.exists(addr) || row_reads[addr].size() == 0) begin
        fail($sformatf("row read at %h, which no entry of the model reads", addr));
      end else begin
        rowread_t expect_read;
        expect_read = row_reads[addr].pop_front();
        if (!row_optional.exists(addr) && done != expect_read.writes_before)
          fail($sformatf("row %h read after %0d completed writes, expected after %0d", addr, done,
                         expect_read.writes_before));
        if (expect_read.writes_before > 0) reads_after_write++;
      end
      if (beats != row_beats)
        fail($sformatf("row read at %h of %0d beats, expected %0d", addr, beats, row_beats));
    end

    // Bursts with the data as memory holds them now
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
      b.port = int'(rd.port) % NUM_RD_PORTS;
      b.due = cycle + longint'(read_latency());
      b.tag = rd.tag;
      b.land = int'(rd.beat) + from;
      b.sent = 0;
      for (int i = 0; i < count; i++) begin
        longint beat_key;
        beat_key = (addr >> 6) + longint'(from + i);
        b.err.push_back(rd_fail.exists(beat_key));
        if (!mem.exists(beat_key)) begin
          fail($sformatf("read of beat %h, which the case does not hold", beat_key << 6));
          b.data.push_back('x);
        end else begin
          b.data.push_back(mem[beat_key]);
        end
      end
      bursts.push_back(b);
    end
  endtask

  task automatic drive_read_beats();
    rob_grad_beat_valid = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      int due[$];
      rob_grad_beat[p] = {17{$urandom}};
      foreach (bursts[i]) if (bursts[i].port == p && bursts[i].due <= cycle) due.push_back(i);
      if (due.size() > 0 && $urandom_range(99) >= BEAT_GAP_PCT) begin
        burst_c b;
        int pick;
        pick = due[$urandom_range(due.size()-1)];
        b = bursts[pick];
        rob_grad_beat_valid[p] = 1'b1;
        rob_grad_beat[p].tag = b.tag;
        rob_grad_beat[p].beat = ROB_BEAT_W'(b.land + b.sent);
        rob_grad_beat[p].err = b.err[b.sent];
        rob_grad_beat[p].last = b.sent == b.data.size() - 1;
        rob_grad_beat[p].data = b.data[b.sent];
        b.sent++;
        if (b.sent == b.data.size()) bursts.delete(pick);
      end
    end
  endtask

  // Output writer with B responses in row order
  write_c cur_write;
  int cur_beat;
  int write_next;
  write_c b_rows[$];
  longint b_due[$];
  longint b_last_due;

  task automatic accept_beat(gwbeat_t beat);
    if (beat.first) begin
      if (cur_write != null) fail($sformatf("first beat inside row %h", cur_write.addr));
      if (write_next >= writes.size()) begin
        fail($sformatf("row %h written, the model writes %0d rows", beat.addr, writes.size()));
        return;
      end
      cur_write = writes[write_next];
      write_next++;
      cur_beat = 0;
      if (longint'(beat.addr) != cur_write.addr || int'(beat.beats) != cur_write.beats ||
          int'(beat.sample) != cur_write.sample || int'(beat.feature) != cur_write.feature) begin
        fail($sformatf("row %0d written at %h, %0d beats, sample %0d, feature %0d, expected %h, %0d, %0d, %0d",
                       write_next - 1, beat.addr, beat.beats, beat.sample, beat.feature,
                       cur_write.addr, cur_write.beats, cur_write.sample, cur_write.feature));
      end
      pending_writes[cur_write.addr] =
          pending_writes.exists(cur_write.addr) ? pending_writes[cur_write.addr] + 1 : 1;
    end
    if (cur_write == null) begin
      fail("row beat without a first beat");
      return;
    end
    if (cur_beat < cur_write.beats && beat.data !== cur_write.data[cur_beat]) begin
      for (int word = 0; word < BEAT_LANES; word++) begin
        if (beat.data[word*32+:32] !== cur_write.data[cur_beat][word*32+:32]) begin
          fail($sformatf("row %h beat %0d word %0d: expected %h, got %h", cur_write.addr, cur_beat, word,
                         cur_write.data[cur_beat][word*32+:32], beat.data[word*32+:32]));
          break;
        end
      end
    end
    if (beat.last != (cur_beat == cur_write.beats - 1))
      fail($sformatf("row %h: last flag %b on beat %0d of %0d", cur_write.addr, beat.last, cur_beat,
                     cur_write.beats));
    cur_beat++;
    if (beat.last || cur_beat == cur_write.beats) begin
      longint due;
      if (cur_write.hold > 0) begin
        due = cycle + longint'(cur_write.hold);
      end else if ($urandom_range(99) < timing[T_B_HOLD_PCT]) begin
        due = cycle + longint'($urandom_range(timing[T_B_HOLD_MIN], timing[T_B_HOLD_MAX]));
      end else begin
        due = cycle + longint'($urandom_range(timing[T_B_MIN], timing[T_B_MAX]));
      end
      b_last_due = (due > b_last_due) ? due : b_last_due + 1;
      b_rows.push_back(cur_write);
      b_due.push_back(b_last_due);
      cur_write = null;
    end
  endtask

  // The memory takes the row at its B response, so a read that does not wait sees the old row
  task automatic drive_row_done();
    ow_grad_row_done = 1'b0;
    if (b_rows.size() > 0 && b_due[0] <= cycle) begin
      write_c w;
      w = b_rows.pop_front();
      void'(b_due.pop_front());
      for (int b = 0; b < w.beats; b++) mem[(w.addr>>6)+b] = w.data[b];
      pending_writes[w.addr]--;
      done_writes[w.addr] = done_writes.exists(w.addr) ? done_writes[w.addr] + 1 : 1;
      ow_grad_row_done = 1'b1;
    end
  endtask

  // Injection register, armed by a write and cleared by the unit's done pulse
  task automatic write_inject(logic [31:0] value);
    cmd_grad_inject.bit0 = value[6:0];
    cmd_grad_inject.bit1 = value[14:8];
    cmd_grad_inject.two = value[17];
    cmd_grad_inject.codeword = value[22:18];
    cmd_grad_inject_arm = value[16];
    $display("grad: %s job %0d: GRAD_INJECT %06h written before row %0d, cycle %0d", case_name, job_number,
             value, rows_sent, cycle);
  endtask

  // Test sequencing
  localparam int S_LOAD = 0;
  localparam int S_CLEAR = 1;
  localparam int S_TOKEN = 2;
  localparam int S_RUN = 3;
  localparam int S_SETTLE = 4;

  int state;
  int wait_cycles;
  longint job_cycle;
  int inject_next;
  int quiet;
  bit end_seen;
  longint stalls_total;
  longint holds_total;

  task automatic start_job();
    load_job();
    $display("grad: %s job %0d: B %0d, T %0d, D %0d, mode %0d, %s dY, %0d bags, %0d rows, %0d row writes",
             case_name, job_number, job_token.batch, job_token.last_feature, dim_value(job_token.dim),
             job_token.mode, job_token.dense_bf16 ? "BF16" : "FP32", bags.size(), rows.size(), writes.size());
    bags_sent = 0;
    rows_sent = 0;
    inject_next = 0;
    write_next = 0;
    cur_write = null;
    end_seen = 1'b0;
    reads_seen = 0;
    reads_after_write = 0;
    job_cycle = 0;
    quiet = 0;

    // Flips armed before the first row are written before the job starts
    while (inject_next < inject_row.size() && inject_row[inject_next] == 0) begin
      write_inject(inject_value[inject_next]);
      inject_next++;
    end
  endtask

  function automatic bit reads_left();
    foreach (dy_reads[addr]) if (dy_reads[addr] > 0) return 1'b1;
    foreach (row_reads[addr]) begin
      for (int k = 0; k < row_reads[addr].size(); k++) if (!row_reads[addr][k].optional) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_job();
    longint stalls;
    longint holds;
    if (write_next != writes.size())
      fail($sformatf("%0d of the model's %0d rows written", write_next, writes.size()));
    if (reads_left()) fail("reads of the model never issued");
    for (int c = 0; c < MODEL_COUNTERS; c++) begin
      if (longint'(grad_cmd_count[c]) != exp_count[c])
        fail($sformatf("%s is %0d, expected %0d", counter_names[c], grad_cmd_count[c], exp_count[c]));
    end
    stalls = longint'(grad_cmd_count[GRAD_CNT_STALLS]);
    holds  = longint'(grad_cmd_count[GRAD_CNT_HOLDS]);
    if (stall_zero && stalls != 0) fail($sformatf("%0d stall cycles without a merge", stalls));
    if (hold_zero && holds != 0) fail($sformatf("%0d hold cycles without a row in two groups", holds));
    if (hold_min && holds == 0) fail("no row read waited for a B response");
    $display("grad: %s job %0d done in %0d cycles, %0d reads, %0d after a write of the row, counters %0d %0d %0d %0d %0d %0d, stalls %0d, holds %0d",
             case_name, job_number, job_cycle, reads_seen, reads_after_write, grad_cmd_count[0],
             grad_cmd_count[1], grad_cmd_count[2], grad_cmd_count[3], grad_cmd_count[4], grad_cmd_count[5],
             stalls, holds);
  endtask

  task automatic drive_streams();
    // Count the cycles without traffic, the last row's bag token taken
    if (fire_bag || fire_row || bursts.size() != 0 || grad_issue_rd_valid || grad_ow_beat_valid ||
        b_rows.size() != 0 || (rows_sent > 0 && bags_sent <= row_bag[rows_sent-1]))
      quiet = 0;
    else quiet++;

    // Bag tokens
    if (fire_bag) begin
      idx_grad_bag_valid = 1'b0;
      if (trace) $display("grad: cycle %0d: bag %0d taken", cycle, bags_sent);
      bags_sent++;
    end
    if (!idx_grad_bag_valid && bags_sent < bags.size() && $urandom_range(99) >= timing[T_BAG_GAP]) begin
      idx_grad_bag_valid = 1'b1;
      idx_grad_bag = bags[bags_sent];
    end

    // Row requests, held back before a flip until the unit is quiet. The unit may take rows
    // ahead of their bag token, so the token of the last row taken must be in as well.
    if (fire_row) begin
      idx_grad_row_valid = 1'b0;
      if (trace) $display("grad: cycle %0d: row %0d taken", cycle, rows_sent);
      rows_sent++;
    end
    if (inject_next < inject_row.size() && inject_row[inject_next] == rows_sent && !idx_grad_row_valid) begin
      if (quiet >= QUIET_CYCLES) begin
        write_inject(inject_value[inject_next]);
        inject_next++;
        quiet = 0;
      end
    end else if (!idx_grad_row_valid && rows_sent < rows.size() &&
                 $urandom_range(99) >= timing[T_ROW_GAP]) begin
      idx_grad_row_valid = 1'b1;
      idx_grad_row = rows[rows_sent];
    end
  endtask

  always @(negedge clk) begin
    if (finished) begin
    end else if (!rst_n) begin
      cycle = 0;
      state = S_LOAD;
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
      if (inject_taken) begin
        cmd_grad_inject_arm = 1'b0;
        $display("grad: %s job %0d: GRAD_INJECT applied with %0d rows taken, cycle %0d", case_name, job_number,
               rows_sent, cycle);
      end

      if (fire_rd) accept_read(taken_rd);
      if (fire_beat) accept_beat(taken_beat);
      if (fire_end) begin
        if (state != S_RUN || end_seen) fail("job status outside a job");
        if (write_next != writes.size() || cur_write != null)
          fail($sformatf("job status after %0d of %0d rows", write_next, writes.size()));
        if (taken_end !== exp_status)
          fail($sformatf("status errs %b first %0d at (%0d, %0d) poisoned %0d, expected errs %b first %0d at (%0d, %0d) poisoned %0d",
                         taken_end.errs, taken_end.first_err, taken_end.first_sample, taken_end.first_feature,
                         taken_end.poisoned, exp_status.errs, exp_status.first_err, exp_status.first_sample,
                         exp_status.first_feature, exp_status.poisoned));
        end_seen = 1'b1;
      end
      drive_read_beats();
      drive_row_done();

      case (state)
        S_LOAD: begin
          if (job_number + 1 >= jobs_total) begin
            if (bursts.size() != 0 || b_rows.size() != 0) fail("reads or writes left at the end");
            $display("grad: %s: %0d jobs in %0d cycles, %0d stall and %0d hold cycles", case_name, jobs_total,
                     cycle, stalls_total, holds_total);
            if (errors == 0) $display("PASS grad %s", case_name);
            else $display("FAIL grad: %s, %0d errors", case_name, errors);
            finished = 1'b1;
            $finish;
          end else begin
            start_job();
            if (job_clear) cmd_grad_count_clear = '1;
            wait_cycles = 2 + $urandom_range(10);
            state = S_CLEAR;
          end
        end
        S_CLEAR: begin
          if (wait_cycles > 0) wait_cycles--;
          else begin
            cmd_grad_job_valid = 1'b1;
            cmd_grad_job = job_token;
            state = S_TOKEN;
          end
        end
        S_TOKEN: begin
          if (fire_job) begin
            cmd_grad_job_valid = 1'b0;
            state = S_RUN;
          end
        end
        S_RUN: begin
          drive_streams();
          if (end_seen && b_rows.size() == 0 && bursts.size() == 0) begin
            wait_cycles = SETTLE_CYCLES;
            state = S_SETTLE;
          end
        end
        default: begin
          if (wait_cycles > 0) begin
            wait_cycles--;
          end else begin
            check_job();
            stalls_total += longint'(grad_cmd_count[GRAD_CNT_STALLS]);
            holds_total  += longint'(grad_cmd_count[GRAD_CNT_HOLDS]);
            state = S_LOAD;
          end
        end
      endcase
      if (job_cycle > JOB_TIMEOUT)
        give_up($sformatf("time-out after %0d cycles, %0d of %0d bags and %0d of %0d rows taken, %0d of %0d rows written, %0d B responses and %0d bursts pending",
                          job_cycle, bags_sent, bags.size(), rows_sent, rows.size(), write_next, writes.size(),
                          b_rows.size(), bursts.size()));

      // Handshakes at the coming edge
      issue_grad_rd_ready = $urandom_range(99) < timing[T_RD_READY];
      ow_grad_beat_ready = $urandom_range(99) < timing[T_OW_READY];
      ow_grad_end_ready = $urandom_range(99) < timing[T_END_READY];
      if (errors > MAX_ERRORS) give_up("too many errors");
    end
  end

  initial begin
    string line;
    string build_name;
    int ports, d_max, words, sets, ways;
    errors = 0;
    finished = 1'b0;
    job_number = -1;
    stalls_total = 0;
    holds_total = 0;
    b_last_due = 0;
    fire_job = 0;
    fire_bag = 0;
    fire_row = 0;
    fire_rd = 0;
    fire_beat = 0;
    fire_end = 0;
    inject_taken = 0;
    cmd_grad_job = '0;
    idx_grad_bag = '0;
    idx_grad_row = '0;
    cmd_grad_inject = '0;
    foreach (timing[k]) timing[k] = 50;
    case_name = "?";
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("case=%s", case_path)) give_up("no +case= file given");
    fd = $fopen(case_path, "r");
    if (fd == 0) give_up({"cannot open ", case_path});
    if ($fgets(line, fd) == 0 || $sscanf(line, "case %s %s %d %d", case_name, build_name, case_seed, jobs_total) != 4)
      give_up("the case file has no case line");
    if ($fgets(line, fd) == 0 || $sscanf(line, "build %d %d %d %d %d", ports, d_max, words, sets, ways) != 5)
      give_up("the case file has no build line");
    if (ports != NUM_RD_PORTS || d_max != D_MAX || words != GRAD_WORDS || sets != GRAD_SETS || ways != GRAD_WAYS)
      give_up($sformatf("case for ports %0d, D_MAX %0d, %0d/%0d/%0d, build has %0d, %0d, %0d/%0d/%0d", ports, d_max,
                        words, sets, ways, NUM_RD_PORTS, D_MAX, GRAD_WORDS, GRAD_SETS, GRAD_WAYS));
    $display("grad: case %s, model seed %0d, run seed %0d, %0d jobs, %0d read ports, D_MAX %0d, groups of %0d words, %0d sets, %0d ways",
             case_name, case_seed, seed, jobs_total, NUM_RD_PORTS, D_MAX, GRAD_WORDS, GRAD_SETS, GRAD_WAYS);

    // Asynchronous reset from a known level, released between edges
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
  end

endmodule
