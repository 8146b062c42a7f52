// Index fetch testbench

module tb_idx;

  import fsh_pkg::*;

  localparam int READ_REQS = 3;
  localparam int CTRL_TAGS = 2 ** CTRL_TAG_W;
  localparam int HALF_FREE_LIMIT = 32;
  localparam int RATE_SKIP = 2000;

  // Requester code of each control read channel
  localparam logic [CTRL_REQ_W-1:0] CHANNEL_REQ[READ_REQS] = '{
      CREQ_OFFSETS,
      CREQ_INDICES,
      CREQ_WEIGHTS
  };

  typedef struct {
    int          slot;
    int          half;
    int          batch;
    int          tables;
    int          dim;
    int          mode;
    int          wide;
    int          out_bf16;
    int          dense_first;
    int          dense_bf16;
    int          hot_lookup;
    logic [47:0] dense_addr;
    logic [47:0] out_addr;
    int          rows;
    int          overlap;
    int          backward;
    int          first_table;
  } job_rec_t;

  typedef struct {
    int      bag;
    bit      last_of_bag;
    bit      backward;
    rowreq_t req;
  } row_exp_t;

  typedef struct {
    int     channel;
    int     tag;
    longint beat;
    int     beats;
    int     sent;
    longint due;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Design under test
  logic                    cmd_idx_job_valid;
  logic                    idx_cmd_job_ready;
  job_t                    cmd_idx_job;
  logic                    cmd_idx_table_we;
  logic                    cmd_idx_table_half;
  logic    [  TABLE_W-1:0] cmd_idx_table_index;
  table_t                  cmd_idx_table;
  logic    [          1:0] idx_cmd_half_free;
  logic    [READ_REQS-1:0] idx_issue_creq_valid;
  logic    [READ_REQS-1:0] issue_idx_creq_ready;
  creq_t                   idx_issue_creq       [READ_REQS];
  logic                    rob_ctl_resp_valid;
  cresp_t                  rob_ctl_resp;
  logic                    idx_issue_row_valid;
  logic                    issue_idx_row_ready;
  rowreq_t                 idx_issue_row;
  logic                    idx_rob_bag_valid;
  logic                    rob_idx_bag_ready;
  bag_t                    idx_rob_bag;
  logic                    idx_grad_bag_valid;
  logic                    grad_idx_bag_ready;
  bag_t                    idx_grad_bag;
  logic                    idx_grad_row_valid;
  logic                    grad_idx_row_ready;
  rowreq_t                 idx_grad_row;

  fsh_idx #(
      .D_MAX(256),
      .F_MAX(64)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_idx_job_valid   (cmd_idx_job_valid),
      .idx_cmd_job_ready   (idx_cmd_job_ready),
      .cmd_idx_job         (cmd_idx_job),
      .cmd_idx_table_we    (cmd_idx_table_we),
      .cmd_idx_table_half  (cmd_idx_table_half),
      .cmd_idx_table_index (cmd_idx_table_index),
      .cmd_idx_table       (cmd_idx_table),
      .idx_cmd_half_free   (idx_cmd_half_free),
      .idx_issue_creq_valid(idx_issue_creq_valid),
      .issue_idx_creq_ready(issue_idx_creq_ready),
      .idx_issue_creq      (idx_issue_creq),
      .rob_ctl_resp_valid  (rob_ctl_resp_valid),
      .rob_ctl_resp        (rob_ctl_resp),
      .idx_issue_row_valid (idx_issue_row_valid),
      .issue_idx_row_ready (issue_idx_row_ready),
      .idx_issue_row       (idx_issue_row),
      .idx_rob_bag_valid   (idx_rob_bag_valid),
      .rob_idx_bag_ready   (rob_idx_bag_ready),
      .idx_rob_bag         (idx_rob_bag),
      .idx_grad_bag_valid  (idx_grad_bag_valid),
      .grad_idx_bag_ready  (grad_idx_bag_ready),
      .idx_grad_bag        (idx_grad_bag),
      .idx_grad_row_valid  (idx_grad_row_valid),
      .grad_idx_row_ready  (grad_idx_row_ready),
      .idx_grad_row        (idx_grad_row)
  );

  // Test inputs and expected streams
  job_rec_t job_list[$];
  table_t table_list[$];
  bag_t bag_exp[$];
  bit bag_backward[$];
  row_exp_t row_exp[$];
  logic [AXI_DATA_W-1:0] mem[longint];
  bit fail_beat[longint];

  // Settings
  string dir;
  int latency;
  int jitter;
  int bag_stall;
  int row_stall;
  int creq_stall;
  int resp_gap;
  real rate_min;
  longint timeout;
  longint reset_at;
  int fp8_rows_min;

  // Progress
  longint cycle;
  int errors;
  int bags_seen;
  int rows_seen;
  int jobs_sent;
  int reads_done;
  int beats_done;
  read_t reads[$];
  bit tag_busy[READ_REQS][CTRL_TAGS];
  int job_rows_seen[$];
  longint job_first_offset_read[$];
  longint job_last_row[$];
  int job_of_row[$];
  int active_job_on_half[2];
  longint half_release_due[2];
  longint job_last_bag[$];
  int job_bag_end[$];
  int bag_job;
  longint half_armed_cycle[2];
  longint row_cycle[$];
  int format_rows[8];
  int backward_bags_seen;
  int backward_rows_seen;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR idx cycle %0d: %s", cycle, message);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL idx: stopped at the first error");
  endfunction

  // Field lists for mismatch reports
  function automatic string bag_text(bag_t bag);
    return $sformatf(
        "job %0d s %0d f %0d fmt %0d mode %0d rows %0d recip %h poison %0d err %0d %s",
        bag.meta.job,
        bag.meta.sample,
        bag.feature,
        bag.fmt,
        bag.mode,
        bag.rows,
        bag.recip,
        bag.poison,
        bag.err,
        $sformatf(
            "last_s %0d last_f %0d dim %0d ob %0d df %0d",
            bag.meta.last_sample,
            bag.meta.last_feature,
            bag.meta.dim,
            bag.meta.out_bf16,
            bag.meta.dense_first
        )
    );
  endfunction

  function automatic string row_text(rowreq_t row);
    return $sformatf(
        "addr %h fmt %0d dim %0d hot %0d beats %0d poison %0d err %0d weight %h sb %0d/%0d/%0d",
        row.addr,
        row.fmt,
        row.dim,
        row.hot_lookup,
        row.beats,
        row.poison,
        row.err,
        row.weight,
        row.sb_en,
        row.sb_beat,
        row.sb_word
    );
  endfunction

  // First field of a row request that differs
  function automatic string row_diff(rowreq_t got, rowreq_t want);
    if (got.addr !== want.addr)
      return $sformatf("addr (expected %h, actual %h)", want.addr, got.addr);
    if (got.fmt !== want.fmt) return $sformatf("fmt (expected %0d, actual %0d)", want.fmt, got.fmt);
    if (got.dim !== want.dim) return $sformatf("dim (expected %0d, actual %0d)", want.dim, got.dim);
    if (got.hot_lookup !== want.hot_lookup)
      return $sformatf("hot_lookup (expected %0d, actual %0d)", want.hot_lookup, got.hot_lookup);
    if (got.beats !== want.beats)
      return $sformatf("beats (expected %0d, actual %0d)", want.beats, got.beats);
    if (got.poison !== want.poison)
      return $sformatf("poison (expected %0d, actual %0d)", want.poison, got.poison);
    if (got.err !== want.err) return $sformatf("err (expected %0d, actual %0d)", want.err, got.err);
    if (got.weight !== want.weight)
      return $sformatf("weight (expected %h, actual %h)", want.weight, got.weight);
    if (got.sb_en !== want.sb_en)
      return $sformatf("sb_en (expected %0d, actual %0d)", want.sb_en, got.sb_en);
    if (got.sb_beat !== want.sb_beat)
      return $sformatf("sb_beat (expected %0d, actual %0d)", want.sb_beat, got.sb_beat);
    return $sformatf("sb_word (expected %0d, actual %0d)", want.sb_word, got.sb_word);
  endfunction

  // Load the suite
  task automatic load_files();
    int fd;
    string line;
    string kind;
    job_rec_t job;
    table_t tab;
    longint beat;
    logic [AXI_DATA_W-1:0] data;
    int fields;
    int value[14];
    logic [63:0] wide_value[6];

    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL idx: cannot open %s/jobs.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.substr(0, 0) == "J") begin
        fields = $sscanf(
            line,
            "J %d %d %d %d %d %d %d %d %d %d %d %h %h %d %d %d",
            job.slot,
            job.half,
            job.batch,
            job.tables,
            job.dim,
            job.mode,
            job.wide,
            job.out_bf16,
            job.dense_first,
            job.dense_bf16,
            job.hot_lookup,
            wide_value[0],
            wide_value[1],
            job.rows,
            job.overlap,
            job.backward
        );
        if (fields != 16) $fatal(1, "FAIL idx: bad job line %s", line);
        job.dense_addr = wide_value[0][47:0];
        job.out_addr = wide_value[1][47:0];
        job.first_table = table_list.size();
        job_list.push_back(job);
      end else if (line.substr(0, 0) == "T") begin
        fields = $sscanf(
            line,
            "T %h %h %d %h %h %h",
            wide_value[0],
            wide_value[1],
            value[0],
            wide_value[2],
            wide_value[3],
            wide_value[4]
        );
        if (fields != 6) $fatal(1, "FAIL idx: bad table line %s", line);
        tab.base = wide_value[0][47:0];
        tab.rows = wide_value[1][31:0];
        tab.fmt = fmt_e'(value[0]);
        tab.index_addr = wide_value[2][47:0];
        tab.offset_addr = wide_value[3][47:0];
        tab.weight_addr = wide_value[4][47:0];
        table_list.push_back(tab);
      end else if (line.len() > 1) begin
        $fatal(1, "FAIL idx: unparsed line %s", line);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/mem.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL idx: cannot open %s/mem.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.len() <= 1) continue;
      fields = $sscanf(line, "M %h %h", beat, data);
      if (fields != 2) $fatal(1, "FAIL idx: bad memory line %s", line);
      mem[beat] = data;
    end
    $fclose(fd);

    fd = $fopen({dir, "/errors.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL idx: cannot open %s/errors.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      if (line.len() <= 1) continue;
      fields = $sscanf(line, "E %h", beat);
      if (fields != 1) $fatal(1, "FAIL idx: bad error line %s", line);
      fail_beat[beat] = 1'b1;
    end
    $fclose(fd);

    fd = $fopen({dir, "/bags.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL idx: cannot open %s/bags.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      bag_t bag;
      if (line.len() <= 1) continue;
      fields = $sscanf(
          line,
          "B %d %d %d %d %d %d %d %d %d %d %h %h %d %d %d",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          wide_value[0],
          wide_value[1],
          value[10],
          value[11],
          value[12]
      );
      if (fields != 15) $fatal(1, "FAIL idx: bad bag line %s", line);
      bag = '0;
      bag.meta.job = JOB_W'(value[0]);
      bag.meta.serial = '0;
      bag.meta.sample = SAMPLE_W'(value[1]);
      bag.meta.last_sample = value[2][0];
      bag.meta.last_feature = FEAT_W'(value[3]);
      bag.meta.dim = DIM_W'(value[4]);
      bag.meta.out_bf16 = value[5][0];
      bag.meta.dense_first = value[6][0];
      bag.feature = FEAT_W'(value[7]);
      bag.fmt = fmt_e'(value[8]);
      bag.mode = mode_e'(value[9]);
      bag.rows = wide_value[0][31:0];
      bag.recip = wide_value[1][31:0];
      bag.poison = value[10][0];
      bag.err = err_e'(value[11]);
      bag_exp.push_back(bag);
      bag_backward.push_back(value[12][0]);
    end
    $fclose(fd);

    fd = $fopen({dir, "/rows.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL idx: cannot open %s/rows.txt", dir);
    while ($fgets(
        line, fd
    )) begin
      row_exp_t row;
      if (line.len() <= 1) continue;
      fields = $sscanf(
          line,
          "R %d %d %h %d %d %d %d %d %d %h %d %d %d %d",
          row.bag,
          value[0],
          wide_value[0],
          value[7],
          value[8],
          value[9],
          value[1],
          value[2],
          value[3],
          wide_value[1],
          value[4],
          value[5],
          value[6],
          value[10]
      );
      if (fields != 14) $fatal(1, "FAIL idx: bad row line %s", line);
      row.last_of_bag = value[0][0];
      row.req.addr = wide_value[0][47:0];
      row.req.fmt = fmt_e'(value[7]);
      row.req.dim = DIM_W'(value[8]);
      row.req.hot_lookup = value[9][0];
      row.req.beats = ROW_BEATS_W'(value[1]);
      row.req.poison = value[2][0];
      row.req.err = err_e'(value[3]);
      row.req.weight = wide_value[1][31:0];
      row.req.sb_en = value[4][0];
      row.req.sb_beat = ROW_BEATS_W'(value[5]);
      row.req.sb_word = 3'(value[6]);
      row.backward = value[10][0];
      row_exp.push_back(row);
    end
    $fclose(fd);

    // Map every row to its job
    begin
      int total = 0;
      foreach (job_list[j]) begin
        for (int r = 0; r < job_list[j].rows; r++) job_of_row.push_back(j);
        job_rows_seen.push_back(0);
        job_first_offset_read.push_back(-1);
        job_last_row.push_back(-1);
        job_last_bag.push_back(-1);
        job_bag_end.push_back(
            (j == 0 ? 0 : job_bag_end[j-1] + 1) +
                              job_list[j].batch * (job_list[j].tables + (job_list[j].backward ? 0 : 1)) -
                              1);
        total += job_list[j].rows;
      end
      if (total != row_exp.size()) begin
        $fatal(1, "FAIL idx: job row counts %0d differ from %0d rows", total, row_exp.size());
      end
    end
  endtask

  // Every earlier job has left the index fetch
  function automatic bit jobs_drained(int j);
    for (int i = 0; i < j; i++) begin
      if (job_rows_seen[i] < job_list[i].rows || job_last_bag[i] < 0) return 1'b0;
    end
    return idx_cmd_half_free == 2'b11;
  endfunction

  // Send the jobs, each once its table RAM half and job slot are free. A backward job
  // is a barrier: it waits for every earlier job, and the next job waits for it.
  task automatic send_jobs();
    foreach (job_list[j]) begin
      job_rec_t job = job_list[j];
      job_t token;
      bit barrier;

      barrier = job.backward || (j > 0 && job_list[j-1].backward);
      while ((j >= MAX_JOBS && job_rows_seen[j-MAX_JOBS] < job_list[j-MAX_JOBS].rows) ||
             !idx_cmd_half_free[job.half] || (barrier && !jobs_drained(
          j
      ))) begin
        @(posedge clk);
      end

      for (int t = 0; t < job.tables; t++) begin
        cmd_idx_table_we    <= 1'b1;
        cmd_idx_table_half  <= 1'(job.half);
        cmd_idx_table_index <= TABLE_W'(t);
        cmd_idx_table       <= table_list[job.first_table+t];
        @(posedge clk);
      end
      cmd_idx_table_we <= 1'b0;

      token = '0;
      token.job = JOB_W'(job.slot);
      token.batch = SAMPLE_W'(job.batch);
      token.last_feature = FEAT_W'(job.tables);
      token.dim = DIM_W'(job.dim);
      token.mode = mode_e'(job.mode);
      token.idx64 = 1'(job.wide);
      token.out_bf16 = 1'(job.out_bf16);
      token.dense_first = 1'(job.dense_first);
      token.dense_bf16 = 1'(job.dense_bf16);
      token.hot_lookup = 1'(job.hot_lookup);
      token.backward = 1'(job.backward);
      token.table_half = 1'(job.half);
      token.dense_addr = job.dense_addr;
      token.out_addr = job.out_addr;
      cmd_idx_job_valid <= 1'b1;
      cmd_idx_job <= token;
      do @(posedge clk); while (!idx_cmd_job_ready);
      cmd_idx_job_valid <= 1'b0;
      active_job_on_half[job.half] = j;
      half_armed_cycle[job.half]   = cycle;
      half_release_due[job.half]   = -1;
      jobs_sent++;
      $display("idx: cycle %0d %s job %0d sent (slot %0d, half %0d, B %0d, T %0d, %0d rows)",
               cycle, job.backward ? "backward" : "gather", j, job.slot, job.half, job.batch,
               job.tables, job.rows);
    end
  endtask

  // Which job an offset read belongs to
  function automatic int offset_read_job(longint beat);
    foreach (job_list[j]) begin
      for (int t = 0; t < job_list[j].tables; t++) begin
        longint first = longint'(table_list[job_list[j].first_table+t].offset_addr) >> 6;
        longint count = (longint'(job_list[j].batch) * (job_list[j].wide ? 8 : 4)) / 64 + 1;
        if (beat >= first && beat < first + count) return j;
      end
    end
    return -1;
  endfunction

  // Control read memory
  always @(posedge clk) begin
    creq_t req;
    read_t rd;
    cresp_t resp;
    int due[$];
    int pick;
    int owner;
    longint beat;

    if (!rst_n) begin
      issue_idx_creq_ready <= '0;
      rob_ctl_resp_valid   <= 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Accept reads
      for (int c = 0; c < READ_REQS; c++) begin
        if (idx_issue_creq_valid[c] && issue_idx_creq_ready[c]) begin
          req = idx_issue_creq[c];
          rd.channel = c;
          rd.tag = int'(req.tag);
          rd.beat = longint'(req.addr) >> 6;
          rd.beats = int'(req.len) + 1;
          rd.sent = 0;
          rd.due = cycle + latency + $urandom_range(jitter);
          if (req.addr[5:0] != '0)
            error($sformatf("read %0d at %h not 64-byte aligned", c, req.addr));
          if (rd.beats > CTRL_MAX_BEATS) error($sformatf("read %0d of %0d beats", c, rd.beats));
          if ((int'(req.addr[11:6]) + rd.beats) > 64) begin
            error($sformatf("read %0d at %h of %0d beats crosses 4 KB", c, req.addr, rd.beats));
          end
          if (tag_busy[c][rd.tag]) error($sformatf("read %0d reuses live tag %0d", c, rd.tag));
          tag_busy[c][rd.tag] = 1'b1;
          for (int b = 0; b < rd.beats; b++) begin
            if (!mem.exists(rd.beat + b)) begin
              error($sformatf("read %0d of unmapped beat %h", c, (rd.beat + b) << 6));
            end
          end
          if (c == 0) begin
            owner = offset_read_job(rd.beat);
            if (owner < 0) error($sformatf("offset read at %h belongs to no job", req.addr));
            else if (job_first_offset_read[owner] < 0) job_first_offset_read[owner] = cycle;
          end
          reads.push_back(rd);
        end
        issue_idx_creq_ready[c] <= ($urandom_range(99) >= creq_stall);
      end

      // Return one beat of a random due read
      rob_ctl_resp_valid <= 1'b0;
      if (reads.size() != 0 && $urandom_range(99) >= resp_gap) begin
        due.delete();
        foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          pick = due[$urandom_range(due.size()-1)];
          beat = reads[pick].beat + reads[pick].sent;
          resp.requester = CHANNEL_REQ[reads[pick].channel];
          resp.tag = CTRL_TAG_W'(reads[pick].tag);
          resp.err = fail_beat.exists(beat);
          resp.data = (resp.err || !mem.exists(beat)) ? '0 : mem[beat];
          reads[pick].sent++;
          resp.last = (reads[pick].sent == reads[pick].beats);
          rob_ctl_resp_valid <= 1'b1;
          rob_ctl_resp <= resp;
          beats_done++;
          if (resp.last) begin
            tag_busy[reads[pick].channel][reads[pick].tag] = 1'b0;
            reads.delete(pick);
            reads_done++;
          end
        end
      end
    end
  end

  // Compare a bag token from either port with the next expected one
  task automatic check_bag(bag_t bag_got, bit backward);
    bag_t bag_want;
    if (bags_seen >= bag_exp.size()) begin
      error("bag token beyond the expected stream");
    end else begin
      bag_want = bag_exp[bags_seen];
      if (backward != bag_backward[bags_seen]) begin
        error($sformatf(
              "bag %0d left on the %s port", bags_seen, backward ? "gradient" : "reorder buffer"));
      end
      if (bag_got !== bag_want) begin
        error($sformatf(
              "bag %0d: got %s; expected %s", bags_seen, bag_text(bag_got), bag_text(bag_want)));
      end
    end
    if (bags_seen == job_bag_end[bag_job]) begin
      job_last_bag[bag_job] = cycle;
      arm_release(bag_job);
      bag_job++;
    end
    if (backward) backward_bags_seen++;
    bags_seen++;
  endtask

  // Compare a row request from either port with the next expected one
  task automatic check_row(rowreq_t row_got, bit backward);
    row_exp_t row_want;
    bag_t bag_want;
    int owner;
    if (rows_seen >= row_exp.size()) begin
      error("row request beyond the expected stream");
    end else begin
      row_want = row_exp[rows_seen];
      owner = job_of_row[rows_seen];
      if (backward != row_want.backward) begin
        error($sformatf("row %0d left on the %s port", rows_seen, backward ? "gradient" : "issuer"
              ));
      end
      if (row_got !== row_want.req) begin
        bag_want = bag_exp[row_want.bag];
        error($sformatf(
              "row %0d (bag %0d, %s, D %0d): %s; got %s; expected %s",
              rows_seen,
              row_want.bag,
              bag_want.fmt.name(),
              (int'(bag_want.meta.dim) + 1) * 16,
              row_diff(
                  row_got, row_want.req
              ),
              row_text(
                  row_got
              ),
              row_text(
                  row_want.req
              )
              ));
      end
      if (row_want.last_of_bag && bags_seen <= row_want.bag) begin
        error(
            $sformatf(
            "row %0d is the last of bag %0d but the bag token has not left", rows_seen, row_want.bag
            ));
      end
      format_rows[bag_exp[row_want.bag].fmt]++;
      job_rows_seen[owner]++;
      if (job_rows_seen[owner] == job_list[owner].rows) begin
        job_last_row[owner] = cycle;
        arm_release(owner);
      end
      row_cycle.push_back(cycle);
    end
    if (backward) backward_rows_seen++;
    rows_seen++;
  endtask

  // Compare the bag tokens and the row requests of both ports
  always @(posedge clk) begin
    if (!rst_n) begin
      rob_idx_bag_ready   <= 1'b0;
      issue_idx_row_ready <= 1'b0;
      grad_idx_bag_ready  <= 1'b0;
      grad_idx_row_ready  <= 1'b0;
    end else begin
      if (idx_rob_bag_valid && rob_idx_bag_ready) check_bag(idx_rob_bag, 1'b0);
      if (idx_grad_bag_valid && grad_idx_bag_ready) check_bag(idx_grad_bag, 1'b1);
      if (idx_issue_row_valid && issue_idx_row_ready) check_row(idx_issue_row, 1'b0);
      if (idx_grad_row_valid && grad_idx_row_ready) check_row(idx_grad_row, 1'b1);

      rob_idx_bag_ready   <= ($urandom_range(99) >= bag_stall);
      issue_idx_row_ready <= ($urandom_range(99) >= row_stall);
      grad_idx_bag_ready  <= ($urandom_range(99) >= bag_stall);
      grad_idx_row_ready  <= ($urandom_range(99) >= row_stall);
    end
  end

  // A half must come free soon after both the last row and the last bag token of its job
  function automatic void arm_release(int j);
    if (job_last_row[j] >= 0 && job_last_bag[j] >= 0 && active_job_on_half[job_list[j].half] == j)
        begin
      half_release_due[job_list[j].half] = cycle + HALF_FREE_LIMIT;
    end
  endfunction

  // Table RAM halves stay in use until the last row request of their job
  always @(posedge clk) begin
    int j;

    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        j = active_job_on_half[h];
        if (j >= 0 && cycle > half_armed_cycle[h] && idx_cmd_half_free[h]) begin
          if (job_rows_seen[j] < job_list[j].rows) begin
            error($sformatf("half %0d free before the last row of job %0d", h, j));
          end
          active_job_on_half[h] = -1;
          half_release_due[h]   = -1;
        end else if (j >= 0 && half_release_due[h] >= 0 && cycle > half_release_due[h]) begin
          error($sformatf(
                "half %0d still busy %0d cycles after job %0d ended", h, HALF_FREE_LIMIT, j));
          active_job_on_half[h] = -1;
        end
      end
    end
  end

  // Forget everything in flight
  task automatic clear_progress();
    reads.delete();
    foreach (tag_busy[c, t]) tag_busy[c][t] = 1'b0;
    bags_seen = 0;
    rows_seen = 0;
    backward_bags_seen = 0;
    backward_rows_seen = 0;
    jobs_sent = 0;
    row_cycle.delete();
    foreach (format_rows[f]) format_rows[f] = 0;
    foreach (job_list[j]) begin
      job_rows_seen[j] = 0;
      job_first_offset_read[j] = -1;
      job_last_row[j] = -1;
      job_last_bag[j] = -1;
    end
    bag_job = 0;
    for (int h = 0; h < 2; h++) begin
      active_job_on_half[h] = -1;
      half_release_due[h]   = -1;
      half_armed_cycle[h]   = 0;
    end
  endtask

  // Send every job and wait for both streams
  task automatic run_jobs();
    int seen_rows_last;
    fork
      send_jobs();
      begin
        seen_rows_last = 0;
        while (rows_seen < row_exp.size() || bags_seen < bag_exp.size()) begin
          @(posedge clk);

          // Stop once the streams are clearly wrong, so a runaway bag cannot run for hours
          if (errors >= 20) $fatal(1, "FAIL idx %s: stopping after %0d errors", dir, errors);

          if (cycle >= timeout) begin
            error($sformatf(
                  "timeout: %0d of %0d bags, %0d of %0d rows, %0d jobs sent, %0d reads open",
                  bags_seen,
                  bag_exp.size(),
                  rows_seen,
                  row_exp.size(),
                  jobs_sent,
                  reads.size()
                  ));

            // Stop here, because the job sender may wait for rows that never come
            $fatal(1, "FAIL idx %s: timed out at cycle %0d", dir, cycle);
          end
          if (rows_seen / 20000 != seen_rows_last / 20000) begin
            $display("idx: cycle %0d, %0d of %0d rows, %0d of %0d bags", cycle, rows_seen,
                     row_exp.size(), bags_seen, bag_exp.size());
          end
          seen_rows_last = rows_seen;
        end
      end
    join
  endtask

  initial begin
    longint rate_span;
    real rate;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "FAIL idx: +dir= missing");
    if (!$value$plusargs("latency=%d", latency)) latency = 200;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 40;
    if (!$value$plusargs("bag_stall=%d", bag_stall)) bag_stall = 0;
    if (!$value$plusargs("row_stall=%d", row_stall)) row_stall = 0;
    if (!$value$plusargs("creq_stall=%d", creq_stall)) creq_stall = 0;
    if (!$value$plusargs("resp_gap=%d", resp_gap)) resp_gap = 0;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    if (!$value$plusargs("rate_min=%f", rate_min)) rate_min = 0.0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("fp8_rows_min=%d", fp8_rows_min)) fp8_rows_min = 0;

    load_files();
    $display("idx: %s: %0d jobs, %0d bags, %0d rows, %0d memory beats, %0d failing beats", dir,
             job_list.size(), bag_exp.size(), row_exp.size(), mem.num(), fail_beat.num());
    $display("idx: latency %0d+%0d, stalls bag %0d%% row %0d%% read %0d%%, response gaps %0d%%",
             latency, jitter, bag_stall, row_stall, creq_stall, resp_gap);

    cycle = 0;
    cmd_idx_job_valid = 1'b0;
    cmd_idx_table_we = 1'b0;
    clear_progress();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Reset in mid-traffic, then run every job again from the first cycle after reset
    if (reset_at > 0) begin
      fork
        run_jobs();
      join_none
      while (cycle < reset_at) @(posedge clk);
      disable fork;
      $display("idx: cycle %0d reset with %0d rows, %0d bags and %0d reads in flight", cycle,
               rows_seen, bags_seen, reads.size());
      rst_n <= 1'b0;
      cmd_idx_job_valid <= 1'b0;
      cmd_idx_table_we <= 1'b0;
      repeat (4) @(posedge clk);
      clear_progress();
      if (idx_cmd_half_free !== 2'b11) error("half free not set in reset");
      rst_n <= 1'b1;
    end
    run_jobs();

    // Nothing more may come out
    repeat (400) @(posedge clk);
    if (reads.size() != 0) error($sformatf("%0d control reads still open", reads.size()));
    if (idx_cmd_half_free !== 2'b11) error($sformatf("half free %b at the end", idx_cmd_half_free));
    if (bags_seen != bag_exp.size()) error($sformatf("%0d bags seen", bags_seen));
    if (rows_seen != row_exp.size()) error($sformatf("%0d rows seen", rows_seen));

    // Every offset ring entry and list slot is back, apart from the beats held for a next job
    if (int'(u_dut.u_off.off_free_q) != fsh_idx_pkg::OFF_RING_DEPTH) begin
      error($sformatf("%0d offset ring entries free at the end", u_dut.u_off.off_free_q));
    end
    if (int'(u_dut.u_ilist.slot_free_q) + int'(u_dut.u_ilist.held_count_q) != 128 ||
        int'(u_dut.u_wlist.slot_free_q) + int'(u_dut.u_wlist.held_count_q) != 128) begin
      error($sformatf(
            "list slots free at the end: %0d and %0d held, %0d and %0d held",
            u_dut.u_ilist.slot_free_q,
            u_dut.u_ilist.held_count_q,
            u_dut.u_wlist.slot_free_q,
            u_dut.u_wlist.held_count_q
            ));
    end

    // Next job starts before the previous one drains
    foreach (job_list[j]) begin
      if (j > 0 && job_list[j].overlap) begin
        $display("idx: job %0d first offset read at cycle %0d, job %0d last row at cycle %0d", j,
                 job_first_offset_read[j], j - 1, job_last_row[j-1]);
        if (job_first_offset_read[j] < 0 || job_first_offset_read[j] >= job_last_row[j-1]) begin
          error($sformatf("job %0d did not start before job %0d drained", j, j - 1));
        end
      end
    end

    // Sustained row request rate after the first reads return
    if (row_cycle.size() > 4000) begin
      rate_span = row_cycle[row_cycle.size()-1] - row_cycle[RATE_SKIP] + 1;
      rate = real'(row_cycle.size() - RATE_SKIP) / real'(rate_span);
      $display("idx: row request rate %0d rows in %0d cycles = %0.4f per cycle",
               row_cycle.size() - RATE_SKIP, rate_span, rate);
      if (rate < rate_min) error($sformatf("row request rate %0.4f below %0.4f", rate, rate_min));
    end else if (rate_min > 0.0) begin
      error("too few rows to measure the rate");
    end

    // Report rows of every format
    $display("idx: rows of formats 0 to 6: %0d %0d %0d %0d %0d %0d %0d", format_rows[0],
             format_rows[1], format_rows[2], format_rows[3], format_rows[4], format_rows[5],
             format_rows[6]);
    if (format_rows[FMT_FP8_E4M3] < fp8_rows_min || format_rows[FMT_FP8_E5M2] < fp8_rows_min)
      error($sformatf("fewer than %0d rows of an FP8 format compared", fp8_rows_min));

    $display("idx: %0d bags and %0d rows of backward jobs compared", backward_bags_seen,
             backward_rows_seen);
    $display("idx: %0d control reads, %0d beats, %0d cycles", reads_done, beats_done, cycle);
    if (errors == 0) begin
      $display("PASS idx %s", dir);
    end else begin
      $display("FAIL idx %s: %0d errors", dir, errors);
    end
    $finish;
  end

endmodule
