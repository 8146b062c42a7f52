// Gradient collect-side testbench

module tb_grad_collect
  import fsh_pkg::*;
  import fsh_grad_pkg::*;
#(
    parameter int NUM_RD_PORTS = 2,
    parameter int D_MAX = 256,
    parameter int GRAD_WORDS = 16,
    parameter int GRAD_SETS = 4,
    parameter int GRAD_WAYS = 2
);

  localparam int JOB_CYCLES_MAX = 200000;
  localparam int QUIET_CYCLES = 4;
  localparam int READ_DELAY_MIN = 4;
  localparam int READ_DELAY_SPAN = 80;
  localparam int FLUSH_DELAY_SPAN = 40;
  localparam int ERRORS_SHOWN = 20;

  typedef struct {
    logic inject;
    grad_inject_t inject_data;
    rowreq_t row;
  } row_item_t;

  typedef struct {
    logic half;
    int   entries;
    logic last;
  } close_t;

  typedef struct {
    grad_entry_t entry;
    logic poison;
  } entry_t;

  typedef struct {
    logic ue;
    logic check;
    logic [GRAD_WORD_BITS-1:0] data;
  } word_t;

  typedef struct {
    int   due;
    drd_t req;
    int   beat;
  } pending_beat_t;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test

  logic job_start;
  job_t job_q;
  logic idx_grad_bag_valid;
  logic grad_idx_bag_ready;
  bag_t idx_grad_bag;
  logic idx_grad_row_valid;
  logic grad_idx_row_ready;
  rowreq_t idx_grad_row;
  logic dy_rd_valid;
  logic dy_rd_ready;
  drd_t dy_rd;
  logic [NUM_RD_PORTS-1:0] dy_beat_valid;
  dbeat_t dy_beat[NUM_RD_PORTS];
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
  logic cnt_contrib;
  logic cnt_merged;
  logic cnt_stall;
  logic [GRAD_COUNT_W-1:0] cnt_corrected;
  logic [GRAD_COUNT_W-1:0] cnt_uncorrected;
  logic inject_arm;
  grad_inject_t inject;
  logic inject_done;

  fsh_grad_collect #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .D_MAX       (D_MAX),
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .job_q             (job_q),
      .idx_grad_bag_valid(idx_grad_bag_valid),
      .grad_idx_bag_ready(grad_idx_bag_ready),
      .idx_grad_bag      (idx_grad_bag),
      .idx_grad_row_valid(idx_grad_row_valid),
      .grad_idx_row_ready(grad_idx_row_ready),
      .idx_grad_row      (idx_grad_row),
      .dy_rd_valid       (dy_rd_valid),
      .dy_rd_ready       (dy_rd_ready),
      .dy_rd             (dy_rd),
      .dy_beat_valid     (dy_beat_valid),
      .dy_beat           (dy_beat),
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
      .cnt_contrib       (cnt_contrib),
      .cnt_merged        (cnt_merged),
      .cnt_stall         (cnt_stall),
      .cnt_corrected     (cnt_corrected),
      .cnt_uncorrected   (cnt_uncorrected),
      .inject_arm        (inject_arm),
      .inject            (inject),
      .inject_done       (inject_done)
  );

  function automatic void fail(string message);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("ERROR grad_collect cycle %0d: %s", cycle, message);
  endfunction

  // Job data, loaded from the vector file

  string job_name;
  int job_batch;
  int job_tables;
  int job_dim;
  int job_expect_stall;
  logic [AXI_DATA_W-1:0] dy_mem[int];
  logic dy_err_mem[int];
  bag_t bags[$];
  row_item_t rows[$];
  close_t closes[$];
  entry_t entries[$];
  word_t words[$];
  gend_t end_status;
  int end_contrib;
  int end_merged;
  int end_corrected;
  int end_uncorrected;

  // Counts seen
  int seen_contrib;
  int seen_merged;
  int seen_stall;
  int seen_corrected;
  int seen_uncorrected;
  int total_stall = 0;
  int stall_expected_jobs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_contrib += int'(cnt_contrib);
      seen_merged += int'(cnt_merged);
      seen_stall += int'(cnt_stall);
      seen_corrected += int'(cnt_corrected);
      seen_uncorrected += int'(cnt_uncorrected);
    end
  end

  // Read one job from the file, false at the end of the file
  function automatic bit load_job(int fd);
    string keyword;
    int count;
    int mode;
    int bf16;
    logic [ADDR_W-1:0] dense;
    dy_mem.delete();
    dy_err_mem.delete();
    bags.delete();
    rows.delete();
    closes.delete();
    entries.delete();
    words.delete();
    count = $fscanf(fd, "%s", keyword);
    if (count != 1) return 1'b0;
    if (keyword != "job") begin
      fail($sformatf("expected a job line, read %s", keyword));
      return 1'b0;
    end
    count = $fscanf(
        fd,
        "%s %d %d %d %d %d %h %d",
        job_name,
        job_batch,
        job_tables,
        job_dim,
        mode,
        bf16,
        dense,
        job_expect_stall
    );
    job_q = '0;
    job_q.batch = SAMPLE_W'(job_batch);
    job_q.last_feature = FEAT_W'(job_tables);
    job_q.dim = DIM_W'(job_dim);
    job_q.mode = mode_e'(mode);
    job_q.dense_bf16 = bf16[0];
    job_q.backward = 1'b1;
    job_q.dense_addr = dense;
    forever begin
      count = $fscanf(fd, "%s", keyword);
      if (count != 1) begin
        fail("vector file ends inside a job");
        return 1'b0;
      end
      case (keyword)
        "dy": begin
          int index;
          int err;
          logic [AXI_DATA_W-1:0] data;
          count = $fscanf(fd, "%d %d %h", index, err, data);
          dy_mem[index] = data;
          dy_err_mem[index] = err[0];
        end
        "bag": begin
          bag_t bag;
          int sample;
          int feature;
          int length;
          int poison;
          int err;
          int last_sample;
          logic [31:0] recip;
          count = $fscanf(fd, "%d %d %d %h %d %d %d", sample, feature, length, recip, poison, err,
                          last_sample);
          bag = '0;
          bag.meta.sample = SAMPLE_W'(sample);
          bag.meta.last_sample = last_sample[0];
          bag.meta.last_feature = FEAT_W'(job_tables);
          bag.meta.dim = DIM_W'(job_dim);
          bag.feature = FEAT_W'(feature);
          bag.mode = mode_e'(mode);
          bag.rows = BAG_LEN_W'(length);
          bag.recip = recip;
          bag.poison = poison[0];
          bag.err = err_e'(err);
          bags.push_back(bag);
        end
        "row": begin
          row_item_t item;
          int poison;
          int err;
          logic [ADDR_W-1:0] addr;
          logic [31:0] weight;
          item.inject = 1'b0;
          item.inject_data = '0;
          item.row = '0;
          count = $fscanf(fd, "%h %h %d %d", addr, weight, poison, err);
          item.row.addr = addr;
          item.row.weight = weight;
          item.row.fmt = FMT_FP32;
          item.row.dim = DIM_W'(job_dim);
          item.row.poison = poison[0];
          item.row.err = err_e'(err);
          rows.push_back(item);
        end
        "inject": begin
          row_item_t item;
          int two;
          int bit0;
          int bit1;
          int codeword;
          item.row = '0;
          item.inject_data = '0;
          count = $fscanf(fd, "%d %d %d %d", two, bit0, bit1, codeword);
          item.inject = 1'b1;
          item.inject_data.two = two[0];
          item.inject_data.bit0 = 7'(bit0);
          item.inject_data.bit1 = 7'(bit1);
          item.inject_data.codeword = 5'(codeword);
          rows.push_back(item);
        end
        "close": begin
          close_t close;
          int half;
          int last;
          count = $fscanf(fd, "%d %d %d", half, close.entries, last);
          close.half = half[0];
          close.last = last[0];
          closes.push_back(close);
        end
        "entry": begin
          entry_t entry;
          int word;
          int sample;
          int feature;
          int poison;
          logic [GRAD_TAG_ADDR_W-1:0] addr;
          count = $fscanf(fd, "%h %d %d %d %d", addr, word, sample, feature, poison);
          entry.entry.addr = addr;
          entry.entry.word = GRAD_WORD_W'(word);
          entry.entry.sample = SAMPLE_W'(sample);
          entry.entry.feature = FEAT_W'(feature);
          entry.poison = poison[0];
          entries.push_back(entry);
        end
        "word": begin
          word_t word;
          int ue;
          int check;
          logic [GRAD_WORD_BITS-1:0] data;
          count = $fscanf(fd, "%d %d %h", ue, check, data);
          word.data = data;
          word.ue = ue[0];
          word.check = check[0];
          words.push_back(word);
        end
        "end": begin
          int errs;
          int first_err;
          int first_sample;
          int first_feature;
          int poisoned;
          count = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d",
              errs,
              first_err,
              first_sample,
              first_feature,
              poisoned,
              end_contrib,
              end_merged,
              end_corrected,
              end_uncorrected
          );
          end_status = '0;
          end_status.errs = ERR_KINDS'(errs);
          end_status.first_err = err_e'(first_err);
          end_status.first_sample = SAMPLE_W'(first_sample);
          end_status.first_feature = FEAT_W'(first_feature);
          end_status.poisoned = 32'(poisoned);
          return 1'b1;
        end
        default: begin
          fail($sformatf("unknown vector line %s", keyword));
          return 1'b0;
        end
      endcase
    end
  endfunction

  // Bag tokens, with random gaps. Drivers change inputs at the falling edge.
  task automatic drive_bags();
    foreach (bags[index]) begin
      @(negedge clk);
      repeat ($urandom_range(0, 2)) @(negedge clk);
      idx_grad_bag_valid = 1'b1;
      idx_grad_bag = bags[index];
      do @(posedge clk); while (!grad_idx_bag_ready);
      #1;
      idx_grad_bag_valid = 1'b0;
    end
  endtask

  // Quiet: no row or word of the collect side left in flight
  function automatic bit collect_quiet();
    return !u_dut.u_lookup.row_in_valid && !u_dut.u_lookup.t1_valid_q &&
        !u_dut.u_lookup.t2_valid_q && !u_dut.u_lookup.row_op_valid &&
        u_dut.u_lookup.inflight_q == '0;
  endfunction

  // Row requests. An injection waits for the rows before it to be written, so
  // it lands in the first word of the next contributing row.
  task automatic drive_rows();
    foreach (rows[index]) begin
      @(negedge clk);
      if (rows[index].inject) begin
        while (!collect_quiet()) @(negedge clk);
        repeat (QUIET_CYCLES) @(negedge clk);
        inject_arm = 1'b1;
        inject = rows[index].inject_data;
      end else begin
        if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
        idx_grad_row_valid = 1'b1;
        idx_grad_row = rows[index].row;
        do @(posedge clk); while (!grad_idx_row_ready);
        #1;
        idx_grad_row_valid = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (inject_done) begin
      #1;
      inject_arm = 1'b0;
    end
  end

  // dY memory: every beat returns after its own random delay, so beats of one
  // read and of different reads land in any order
  pending_beat_t pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      dy_rd_ready   <= 1'b0;
      dy_beat_valid <= '0;
    end else begin
      if (dy_rd_valid && dy_rd_ready) begin
        if (dy_rd.tag[GRAD_TAG_ROW] || dy_rd.beat != '0 || dy_rd.addr[BEAT_OFFSET_W-1:0] != '0) begin
          fail($sformatf(
               "dY read with tag %0h, beat %0d, address %0h", dy_rd.tag, dy_rd.beat, dy_rd.addr));
        end
        if (int'(dy_rd.port) >= NUM_RD_PORTS) fail($sformatf("dY read on port %0d", dy_rd.port));
        for (int beat = 0; beat < int'(dy_rd.beats); beat++) begin
          pending.push_back('{due: cycle + READ_DELAY_MIN + $urandom_range(0, READ_DELAY_SPAN),
                            req: dy_rd, beat: beat});
        end
      end
      dy_rd_ready   <= $urandom_range(0, 9) != 0;
      dy_beat_valid <= '0;
      for (int port = 0; port < NUM_RD_PORTS; port++) begin
        int pick;
        pick = -1;
        foreach (pending[index]) begin
          if (pick < 0 && pending[index].due <= cycle && int'(pending[index].req.port) == port) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          int address;
          address = int'((pending[pick].req.addr - job_q.dense_addr) >> BEAT_OFFSET_W) +
              pending[pick].beat;
          dy_beat_valid[port] <= 1'b1;
          dy_beat[port].tag   <= pending[pick].req.tag;
          dy_beat[port].beat  <= ROB_BEAT_W'(pending[pick].beat);
          dy_beat[port].last  <= pending[pick].beat == int'(pending[pick].req.beats) - 1;
          if (dy_mem.exists(address)) begin
            dy_beat[port].data <= dy_mem[address];
            dy_beat[port].err  <= dy_err_mem[address];
          end else begin
            fail($sformatf("dY read of beat %0d outside the matrix", address));
            dy_beat[port].data <= '0;
            dy_beat[port].err  <= 1'b1;
          end
          pending.delete(pick);
        end
      end
    end
  end

  // Flush side: read every entry and word of each closed group and check them
  close_t closes_seen[$];
  bit job_finished;

  always @(posedge clk) begin
    if (close_valid)
      closes_seen.push_back('{half: close_half, entries: int'(close_entries), last: close_last});
  end

  task automatic read_list(logic half, int index, output grad_entry_t entry, output logic poison);
    @(negedge clk);
    list_rd_en = 1'b1;
    list_rd_half = half;
    list_rd_index = GRAD_WORD_W'(index);
    @(negedge clk);
    list_rd_en = 1'b0;
    repeat (GRAD_LIST_RD_LAT - 1) @(negedge clk);
    entry  = list_rd_entry;
    poison = list_rd_poison;
  endtask

  task automatic read_word(logic half, int word, output logic [GRAD_WORD_BITS-1:0] data,
                           output logic ue);
    @(negedge clk);
    acc_rd_en   = 1'b1;
    acc_rd_half = half;
    acc_rd_word = GRAD_WORD_W'(word);
    @(negedge clk);
    acc_rd_en = 1'b0;
    repeat (GRAD_ACC_RD_LAT - 1) @(negedge clk);
    data = acc_rd_data;
    ue   = acc_rd_ue;
  endtask

  task automatic flush_groups();
    int row_words;
    row_words = int'(grad_row_words(DIM_W'(job_dim)));
    job_finished = 1'b0;
    while (!job_finished) begin
      close_t close;
      close_t expected;
      while (closes_seen.size() == 0) @(posedge clk);
      close = closes_seen.pop_front();
      if (closes.size() == 0) begin
        fail("close beyond the expected groups");
        job_finished = 1'b1;
        break;
      end
      expected = closes.pop_front();
      if (close.half != expected.half || close.entries != expected.entries ||
          close.last != expected.last) begin
        fail($sformatf(
             "%s: close half %0d, %0d entries, last %0d, expected %0d, %0d, %0d",
             job_name,
             close.half,
             close.entries,
             close.last,
             expected.half,
             expected.entries,
             expected.last
             ));
      end
      @(negedge clk);
      half_free[close.half] = 1'b0;
      repeat ($urandom_range(1, FLUSH_DELAY_SPAN)) @(negedge clk);
      for (int index = 0; index < expected.entries; index++) begin
        entry_t entry_expected;
        grad_entry_t entry;
        logic poison;
        entry_expected = entries.pop_front();
        read_list(close.half, index, entry, poison);
        if (entry != entry_expected.entry || poison != entry_expected.poison) begin
          fail($sformatf(
               "%s: entry %0d address %0h word %0d sample %0d feature %0d poison %0d, expected %0h %0d %0d %0d %0d",
               job_name,
               index,
               entry.addr,
               entry.word,
               entry.sample,
               entry.feature,
               poison,
               entry_expected.entry.addr,
               entry_expected.entry.word,
               entry_expected.entry.sample,
               entry_expected.entry.feature,
               entry_expected.poison
               ));
        end
        for (int word = 0; word < row_words; word++) begin
          word_t word_expected;
          logic [GRAD_WORD_BITS-1:0] data;
          logic ue;
          word_expected = words.pop_front();
          read_word(close.half, int'(entry_expected.entry.word) + word, data, ue);
          if (ue != word_expected.ue) begin
            fail($sformatf(
                 "%s: entry %0d word %0d uncorrectable %0d, expected %0d",
                 job_name,
                 index,
                 word,
                 ue,
                 word_expected.ue
                 ));
          end
          if (word_expected.check && data != word_expected.data) begin
            for (int lane = 0; lane < GRAD_LANES; lane++) begin
              if (data[32*lane+:32] != word_expected.data[32*lane+:32]) begin
                fail($sformatf(
                     "%s: entry %0d word %0d lane %0d is %08h, expected %08h",
                     job_name,
                     index,
                     word,
                     lane,
                     data[32*lane+:32],
                     word_expected.data[32*lane+:32]
                     ));
              end
            end
          end
        end
      end
      if (close.last) begin
        job_finished = 1'b1;
        if (bag_status != end_status) begin
          fail($sformatf(
               "%s: bag status errs %b first %0d at (%0d, %0d) poisoned %0d, expected %b %0d (%0d, %0d) %0d",
               job_name,
               bag_status.errs,
               bag_status.first_err,
               bag_status.first_sample,
               bag_status.first_feature,
               bag_status.poisoned,
               end_status.errs,
               end_status.first_err,
               end_status.first_sample,
               end_status.first_feature,
               end_status.poisoned
               ));
        end
      end else begin
        @(negedge clk);
        half_free[close.half] = 1'b1;
      end
    end
  endtask

  // Stop a job that hangs, in the drivers or in the checks
  int job_start_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && cycle - job_start_cycle > JOB_CYCLES_MAX) begin
      $display("ERROR grad_collect cycle %0d: %s: job did not finish in %0d cycles", cycle,
               job_name, JOB_CYCLES_MAX);
      $display("FAIL grad_collect: %0d errors and a hung job", errors);
      $finish;
    end
  end

  // Run one job and check its counts
  task automatic run_job();
    int start;
    seen_contrib = 0;
    seen_merged = 0;
    seen_stall = 0;
    seen_corrected = 0;
    seen_uncorrected = 0;
    @(negedge clk);
    half_free = 2'b11;
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    start = cycle;
    job_start_cycle = cycle;
    fork
      drive_bags();
      drive_rows();
      flush_groups();
    join_none
    wait fork;
    repeat (4) @(posedge clk);
    if (closes.size() != 0) fail($sformatf("%s: %0d groups not closed", job_name, closes.size()));
    if (seen_contrib != end_contrib || seen_merged != end_merged) begin
      fail($sformatf(
           "%s: %0d contributions and %0d merged, expected %0d and %0d",
           job_name,
           seen_contrib,
           seen_merged,
           end_contrib,
           end_merged
           ));
    end
    if (seen_corrected != end_corrected || seen_uncorrected != end_uncorrected) begin
      fail($sformatf(
           "%s: %0d corrected and %0d uncorrectable codewords, expected %0d and %0d",
           job_name,
           seen_corrected,
           seen_uncorrected,
           end_corrected,
           end_uncorrected
           ));
    end
    if (job_expect_stall != 0) begin
      stall_expected_jobs++;
      total_stall += seen_stall;
    end
    $display(
        "grad_collect: job %s passed its checks in %0d cycles, %0d contributions, %0d merged, %0d stall cycles",
        job_name, cycle - start, seen_contrib, seen_merged, seen_stall);
  endtask

  initial begin
    string path;
    int fd;
    int count;
    string keyword;
    int words_param;
    int sets_param;
    int ways_param;
    int ports_param;
    int dmax_param;
    int jobs;
    rst_n = 1'b0;
    job_start = 1'b0;
    job_q = '0;
    idx_grad_bag_valid = 1'b0;
    idx_grad_bag = '0;
    idx_grad_row_valid = 1'b0;
    idx_grad_row = '0;
    half_free = 2'b11;
    list_rd_en = 1'b0;
    list_rd_half = 1'b0;
    list_rd_index = '0;
    acc_rd_en = 1'b0;
    acc_rd_half = 1'b0;
    acc_rd_word = '0;
    inject_arm = 1'b0;
    inject = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("ERROR grad_collect: no +vectors file");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR grad_collect: cannot open %s", path);
      $finish;
    end
    count = $fscanf(
        fd,
        "%s %d %d %d %d %d",
        keyword,
        words_param,
        sets_param,
        ways_param,
        ports_param,
        dmax_param
    );
    if (count != 6 || words_param != GRAD_WORDS || sets_param != GRAD_SETS ||
        ways_param != GRAD_WAYS || ports_param != NUM_RD_PORTS || dmax_param != D_MAX) begin
      $display("ERROR grad_collect: the vectors are for another build");
      $finish;
    end
    $display("grad_collect: build of %0d words, %0d sets, %0d ways, %0d read ports", GRAD_WORDS,
             GRAD_SETS, GRAD_WAYS, NUM_RD_PORTS);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    jobs = 0;
    while (load_job(
        fd
    )) begin
      run_job();
      jobs++;
    end
    $fclose(fd);
    if (stall_expected_jobs > 0 && total_stall == 0) begin
      fail("jobs with back-to-back repeats saw no read-add-write stall");
    end
    if (jobs == 0) fail("no job in the vector file");
    if (errors == 0) $display("PASS grad_collect: %0d jobs", jobs);
    else $display("FAIL grad_collect: %0d errors", errors);
    $finish;
  end

endmodule
