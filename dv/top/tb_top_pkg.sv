// Top-level testbench shared state

package tb_top_pkg;

  localparam int BEAT_BYTES = 64;
  localparam int BUILD_PARAMS = 5;
  localparam int HOT_PARAMS = 3;
  localparam int HOT_REGS = 7;
  localparam int BURST_DIFF_LINES = 8;

  typedef bit [511:0] beat_t;
  typedef longint unsigned addr_t;

  // Memory image, responses and expected output
  beat_t mem_image[addr_t];
  bit [1:0] rd_resp[addr_t];
  bit [1:0] wr_resp[addr_t];
  beat_t expect_image[addr_t];

  // Output as written by the engine
  beat_t written_image[addr_t];
  int unsigned written_count[addr_t];

  // Case settings
  string case_dir;
  int unsigned case_seed;
  int unsigned case_build[BUILD_PARAMS];
  addr_t ring_base;
  int unsigned ring_size;
  int unsigned num_jobs;
  int unsigned doorbells[$];
  int unsigned rd_lat_min;
  int unsigned rd_lat_max;
  int unsigned rd_ar_stall;
  int unsigned rd_r_gap;
  int unsigned rd_interleave;
  int unsigned wr_aw_stall;
  int unsigned wr_w_stall;
  int unsigned wr_b_min;
  int unsigned wr_b_max;
  bit hot_configured;
  int unsigned hot_build[HOT_PARAMS];

  typedef struct {
    addr_t       desc_addr;
    addr_t       out_addr;
    int unsigned pitch;
    int unsigned batch;
    int unsigned elem_bytes;
    int unsigned elems;
    int unsigned features;
    int unsigned dim;
    bit          dense_first;
  } job_cfg_t;

  job_cfg_t jobs[$];

  // One line of an ADDR VALUE file
  typedef struct {
    addr_t addr;
    beat_t data;
  } image_line_t;

  // Directed-case knobs

  typedef struct {
    int    job;
    addr_t low;
    addr_t high;
  } row_span_t;

  image_line_t desc_images[$];
  int unsigned rd_delay[addr_t];
  bit case_checks[string];
  bit reset_configured;
  int unsigned reset_rd_outstanding;
  int unsigned reset_wr_outstanding;
  int unsigned stray_r_wanted;
  int unsigned stray_b_wanted;
  bit b_hold_configured;
  int b_hold_job;
  int b_hold_after;
  int unsigned b_hold_cycles;
  row_span_t row_spans[$];
  addr_t table_array_addr[int];
  string measure_kind;
  real measure_value;
  real measure_tolerance;

  // Injected scratchpad flips with the ECC counts expected after their job
  typedef struct {
    bit [31:0]   inject;
    int unsigned corrected;
    int unsigned uncorrected;
  } ecc_case_t;

  ecc_case_t ecc_cases[int];

  // Hot-row cache: flips armed before a job, memory patched after one, final counters
  typedef struct {
    bit [31:0] inject;
    bit        applied;
  } hot_inject_case_t;

  typedef struct {
    int    job;
    addr_t addr;
    beat_t data;
  } patch_line_t;

  hot_inject_case_t hot_injects[int];
  bit patch_jobs[int];
  patch_line_t patches[$];
  beat_t patch_saved[addr_t];
  bit patch_saved_absent[addr_t];
  bit hot_regs_configured;
  int unsigned hot_regs_expect[HOT_REGS];

  // Row bursts as (address, beats), counted per key
  int unsigned bursts_expect[longint unsigned];
  int unsigned bursts_seen[longint unsigned];
  int unsigned bursts_expect_total;
  int unsigned bursts_seen_total;

  typedef struct {
    bit [31:0]   tag;
    bit [7:0]    errors;
    bit [3:0]    code;
    int unsigned sample_min;
    int unsigned sample_max;
    int unsigned feature;
    bit [31:0]   poisoned;
  } cq_entry_t;

  cq_entry_t cq_expect[$];

  // Backward jobs: build, counters and injections of the case
  localparam int GRAD_PARAMS = 3;
  localparam int GRAD_REGS = 7;
  localparam int GRAD_BEAT_MISSES = 4;
  localparam int GRAD_SEARCH_ROWS = 64;

  bit grad_configured;
  int unsigned grad_build[GRAD_PARAMS];
  bit grad_regs_configured;
  int unsigned grad_regs_expect[GRAD_REGS];
  bit grad_limits_configured;
  int grad_stall_max;
  int grad_hold_min;
  int grad_hold_max;
  hot_inject_case_t grad_injects[int];
  int unsigned grad_b_delay;

  // Mode, dY format, closes by a full set and by full words, and contributions to a row of a
  // just closed group, of every backward job that is not rejected
  typedef struct {
    int mode;
    bit dy_bf16;
    int set_closes;
    int word_closes;
    int close_hits;
  } grad_job_t;

  grad_job_t grad_job_info[int];

  // Counters of a clear sweep, with the model's total over the case or -1 where it depends on
  // timing
  typedef struct {
    bit [11:0] addr;
    int        total;
    string     name;
  } clear_counter_t;

  clear_counter_t clear_counters[$];
  string reset_at_kind;
  int unsigned reset_at_count;

  // Row writes of the backward jobs in order, their beats, and the final image they leave
  typedef struct {
    int          job;
    int          row;
    addr_t       addr;
    int unsigned beats;
    int unsigned first;
  } grad_row_t;

  typedef struct {
    int    job;
    beat_t data;
  } grad_final_t;

  typedef struct {
    int          job;
    int unsigned count;
  } grad_read_t;

  grad_row_t grad_rows[$];
  beat_t grad_row_beats[$];
  grad_final_t grad_image[addr_t];
  grad_read_t grad_reads[addr_t][$];
  int unsigned bursts_optional[longint unsigned];
  int unsigned bursts_optional_total;
  bit grad_jobs[int];

  // Write monitor state of the running attempt
  int unsigned grad_next_row;
  int unsigned grad_next_beat;
  int unsigned grad_bursts_open[int];
  longint grad_done_cycles[addr_t][$];
  int unsigned grad_read_pos[addr_t];
  int unsigned grad_unexpected_writes;
  beat_t grad_saved[addr_t];
  bit grad_saved_absent[addr_t];

  // Observed events
  longint tb_cycle;
  longint ctl_request_cycles[addr_t][$];
  longint ctl_accept_cycles[addr_t][$];
  int unsigned desc_fetches;
  longint job_last_b_cycle[int];
  longint job_first_row_cycle[int];
  longint job_last_row_cycle[int];
  int unsigned job_b_beats[int];
  int unsigned job_expect_beats[int];
  longint written_cycle[addr_t];
  int unsigned rd_outstanding[4];
  int unsigned wr_outstanding;

  // Stray responses and held write responses, driven by the testbench
  bit stray_enable;
  int unsigned stray_r_done;
  int unsigned stray_b_done;
  bit stray_r_now;
  bit stray_b_now;
  int stray_r_port;
  int stray_r_id = -1;
  int stray_b_id = -1;
  bit b_hold_active;
  int error_count;
  int miss_lines;
  int max_miss_lines = 100000;
  bit allow_unmapped_reads;
  int unsigned unmapped_reads;

  function automatic void report_error(string message);
    error_count++;
    $display("ERROR cycle %0d: %s (seed %0d)", tb_cycle, message, case_seed);
  endfunction

  function automatic void report_miss(string message);
    error_count++;
    miss_lines++;
    if (miss_lines <= max_miss_lines) $display("MISS %s (seed %0d)", message, case_seed);
  endfunction

  function automatic void report_unparsed(string path, int line);
    report_error($sformatf("unparsed line %0d in %s", line, path));
  endfunction

  // Read a file of ADDR VALUE lines, the value in hex or in decimal
  function automatic void read_lines(string path, bit decimal, ref image_line_t lines[$]);
    int fd;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      image_line_t line;
      int number;
      int fields;
      if (decimal) begin
        fields = $fscanf(fd, "%h %d\n", line.addr, number);
        line.data = beat_t'(number);
      end else begin
        fields = $fscanf(fd, "%h %h\n", line.addr, line.data);
      end
      if (fields == 2) begin
        lines.push_back(line);
      end else if (fields > 0 || !$feof(fd)) begin
        report_unparsed(path, lines.size() + 1);
        break;
      end
    end
    $fclose(fd);
  endfunction

  // Load a file of ADDR DATA lines
  function automatic void load_beats(string path, ref beat_t image[addr_t]);
    image_line_t lines[$];
    read_lines(path, 1'b0, lines);
    foreach (lines[k]) image[lines[k].addr] = lines[k].data;
  endfunction

  // Load a file of ADDR RESP lines, SLVERR or DECERR
  function automatic void load_responses(string path, ref bit [1:0] responses[addr_t]);
    image_line_t lines[$];
    read_lines(path, 1'b1, lines);
    foreach (lines[k]) begin
      if (lines[k].data != 2 && lines[k].data != 3) begin
        report_unparsed(path, k + 1);
        return;
      end
      responses[lines[k].addr] = 2'(lines[k].data);
    end
  endfunction

  // Load a file of ADDR CYCLES lines
  function automatic void load_delays(string path);
    image_line_t lines[$];
    read_lines(path, 1'b1, lines);
    foreach (lines[k]) begin
      if (int'(lines[k].data) <= 0) begin
        report_unparsed(path, k + 1);
        return;
      end
      rd_delay[lines[k].addr] = int'(lines[k].data);
    end
  endfunction

  // Load the descriptor of every job in ring order
  function automatic void load_descriptors(string path);
    read_lines(path, 1'b0, desc_images);
    if (desc_images.size() != num_jobs)
      report_error($sformatf(
                   "%s holds %0d descriptors, expected %0d", path, desc_images.size(), num_jobs));
  endfunction

  function automatic void load_config(string path);
    int fd;
    string key;
    bit ended;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    ended = 1'b0;
    while (!ended && $fscanf(
        fd, "%s", key
    ) == 1) begin
      int fields;
      case (key)
        "seed": fields = $fscanf(fd, "%d", case_seed) - 1;
        "build":
        fields = $fscanf(
            fd,
            "%d %d %d %d %d",
            case_build[0],
            case_build[1],
            case_build[2],
            case_build[3],
            case_build[4]
        ) - 5;
        "hot": begin
          fields = $fscanf(fd, "%d %d %d", hot_build[0], hot_build[1], hot_build[2]) - 3;
          hot_configured = 1'b1;
        end
        "hot_inject": begin
          int number;
          int applied;
          string rest;
          hot_inject_case_t inject;
          void'($fgets(rest, fd));
          applied = -1;
          fields = $sscanf(rest, "%d %h %d", number, inject.inject, applied);

          // Without the model's word, the flip counts as applied unless it aims at the reserved
          // target
          if (applied < 0) applied = inject.inject[19:18] != 2'd3;
          fields = (fields == 2 || fields == 3) ? 0 : -1;
          inject.applied = applied != 0;
          hot_injects[number] = inject;
        end
        "grad": begin
          fields = $fscanf(fd, "%d %d %d", grad_build[0], grad_build[1], grad_build[2]) - 3;
          grad_configured = 1'b1;
        end
        "grad_regs": begin
          fields = -GRAD_REGS;
          for (int k = 0; k < GRAD_REGS; k++) fields += $fscanf(fd, "%d", grad_regs_expect[k]);
          grad_regs_configured = 1'b1;
        end
        "grad_limits": begin
          fields = $fscanf(fd, "%d %d %d", grad_stall_max, grad_hold_min, grad_hold_max) - 3;
          grad_limits_configured = 1'b1;
        end
        "grad_inject": begin
          int number;
          int applied;
          hot_inject_case_t inject;
          fields = $fscanf(fd, "%d %h %d", number, inject.inject, applied) - 3;
          inject.applied = applied != 0;
          grad_injects[number] = inject;
        end
        "grad_b_delay": fields = $fscanf(fd, "%d", grad_b_delay) - 1;
        "grad_job": begin
          int number;
          int dy_bf16;
          grad_job_t info;
          fields = $fscanf(fd, "%d %d %d %d %d %d", number, info.mode, dy_bf16, info.set_closes,
                           info.word_closes, info.close_hits) - 6;
          info.dy_bf16 = dy_bf16 != 0;
          grad_job_info[number] = info;
        end
        "clear_counter": begin
          clear_counter_t counter;
          fields = $fscanf(fd, "%h %d %s", counter.addr, counter.total, counter.name) - 3;
          clear_counters.push_back(counter);
        end
        "reset_at": begin
          fields = $fscanf(fd, "%s %d", reset_at_kind, reset_at_count) - 2;
          if (!(reset_at_kind inside {"grad_rows", "row_bursts"})) fields = -1;
        end
        "patch": begin
          int number;
          fields = $fscanf(fd, "%d", number) - 1;
          patch_jobs[number] = 1'b1;
        end
        "hot_regs": begin
          fields = -HOT_REGS;
          for (int k = 0; k < HOT_REGS; k++) fields += $fscanf(fd, "%d", hot_regs_expect[k]);
          hot_regs_configured = 1'b1;
        end
        "ring": fields = $fscanf(fd, "%h %d %d", ring_base, ring_size, num_jobs) - 3;
        "doorbells": begin
          int count;
          fields = $fscanf(fd, "%d", count) - 1;
          for (int k = 0; k < count; k++) begin
            int unsigned tail;
            fields += $fscanf(fd, "%d", tail) - 1;
            doorbells.push_back(tail);
          end
        end
        "rd_timing":
        fields = $fscanf(fd, "%d %d %d %d %d", rd_lat_min, rd_lat_max, rd_ar_stall, rd_r_gap,
                         rd_interleave) - 5;
        "wr_timing":
        fields = $fscanf(fd, "%d %d %d %d", wr_aw_stall, wr_w_stall, wr_b_min, wr_b_max) - 4;
        "job": begin
          job_cfg_t job;
          int number;
          int dense_first;
          fields = $fscanf(
              fd,
              "%d %h %h %d %d %d %d %d %d %d",
              number,
              job.desc_addr,
              job.out_addr,
              job.pitch,
              job.batch,
              job.elem_bytes,
              job.elems,
              job.features,
              job.dim,
              dense_first
          ) - 10;
          job.dense_first = dense_first != 0;
          if (number != jobs.size()) fields = -1;
          jobs.push_back(job);
        end
        "check": begin
          string name;
          fields = $fscanf(fd, "%s", name) - 1;
          case_checks[name] = 1'b1;
        end
        "reset": begin
          fields = $fscanf(fd, "%d %d", reset_rd_outstanding, reset_wr_outstanding) - 2;
          reset_configured = 1'b1;
        end
        "stray": fields = $fscanf(fd, "%d %d", stray_r_wanted, stray_b_wanted) - 2;
        "b_hold": begin
          fields = $fscanf(fd, "%d %d %d", b_hold_job, b_hold_after, b_hold_cycles) - 3;
          b_hold_configured = 1'b1;
        end
        "rows": begin
          row_span_t span;
          fields = $fscanf(fd, "%d %h %h", span.job, span.low, span.high) - 3;
          row_spans.push_back(span);
        end
        "tarray": begin
          int number;
          addr_t addr;
          fields = $fscanf(fd, "%d %h", number, addr) - 2;
          table_array_addr[number] = addr;
        end
        "measure":
        fields = $fscanf(fd, "%s %f %f", measure_kind, measure_value, measure_tolerance) - 3;
        "ecc": begin
          int number;
          ecc_case_t ecc;
          fields = $fscanf(fd, "%d %h %d %d", number, ecc.inject, ecc.corrected, ecc.uncorrected) - 4;
          ecc_cases[number] = ecc;
        end
        "end": begin
          fields = 0;
          ended  = 1'b1;
        end
        default: fields = -1;
      endcase
      if (fields != 0) begin
        report_error($sformatf("unparsed entry '%s' in %s", key, path));
        break;
      end
    end
    $fclose(fd);
    if (!ended) report_error($sformatf("%s has no end line", path));
    if (jobs.size() != num_jobs)
      report_error($sformatf("%s lists %0d jobs, expected %0d", path, jobs.size(), num_jobs));
  endfunction

  function automatic void load_completions(string path);
    int fd;
    cq_entry_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      int fields;
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h\n",
          entry.tag,
          entry.errors,
          entry.code,
          entry.sample_min,
          entry.sample_max,
          entry.feature,
          entry.poisoned
      );
      if (fields == 7) cq_expect.push_back(entry);
      else if (fields > 0 || !$feof(fd)) begin
        report_error($sformatf("unparsed line %0d in %s", cq_expect.size() + 1, path));
        break;
      end
    end
    $fclose(fd);
    if (cq_expect.size() != num_jobs)
      report_error($sformatf("%s holds %0d entries, expected %0d", path, cq_expect.size(), num_jobs
                   ));
  endfunction

  function automatic void load_case(string dir);
    case_dir = dir;
    load_config({dir, "/config.txt"});
    load_completions({dir, "/cq.txt"});
    load_beats({dir, "/mem.hex"}, mem_image);
    load_beats({dir, "/expect.hex"}, expect_image);
    load_responses({dir, "/rd_err.txt"}, rd_resp);
    load_responses({dir, "/wr_err.txt"}, wr_resp);
    load_delays({dir, "/rd_delay.txt"});
    load_descriptors({dir, "/desc.hex"});
    load_bursts({dir, "/row_bursts.txt"});
    load_optional_bursts({dir, "/row_bursts_optional.txt"});
    load_grad_writes({dir, "/grad_writes.txt"});
    load_grad_image({dir, "/grad_image.hex"});
    load_grad_reads({dir, "/grad_reads.txt"});
    if (patch_jobs.size() != 0) load_patches({dir, "/patch.hex"});
    foreach (expect_image[addr]) begin
      int job;
      job = job_of(addr);
      job_expect_beats[job] = job_expect_beats.exists(job) ? job_expect_beats[job] + 1 : 1;
    end
  endfunction

  function automatic longint unsigned burst_key(addr_t addr, int unsigned beats);
    return (longint'(addr) << 9) | longint'(beats & 9'h1FF);
  endfunction

  // Load the row bursts the model predicts, one ADDR BEATS line each
  function automatic void load_bursts(string path);
    image_line_t lines[$];
    read_lines(path, 1'b1, lines);
    foreach (lines[k]) begin
      longint unsigned key;
      if (lines[k].data == 0 || lines[k].data > 256) begin
        report_unparsed(path, k + 1);
        return;
      end
      key = burst_key(lines[k].addr, int'(lines[k].data));
      bursts_expect[key] = bursts_expect.exists(key) ? bursts_expect[key] + 1 : 1;
      bursts_expect_total++;
    end
  endfunction

  // Load the beats written into memory after a job, JOB ADDR DATA lines
  function automatic void load_patches(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      patch_line_t line;
      int fields;
      fields = $fscanf(fd, "%d %h %h\n", line.job, line.addr, line.data);
      if (fields == 3 && patch_jobs.exists(line.job)) begin
        patches.push_back(line);
      end else if (fields > 0 || !$feof(fd)) begin
        report_unparsed(path, patches.size() + 1);
        break;
      end
    end
    $fclose(fd);
    foreach (patch_jobs[job]) begin
      bit found;
      found = 1'b0;
      foreach (patches[k]) if (patches[k].job == job) found = 1'b1;
      if (!found) report_error($sformatf("%s holds no beat for job %0d", path, job));
    end
  endfunction

  // Write the patch of a job into the memory image, keeping the beats it replaces
  function automatic int apply_patch(int job);
    int count;
    count = 0;
    foreach (patches[k]) begin
      addr_t addr;
      if (patches[k].job != job) continue;
      addr = patches[k].addr;
      if (!patch_saved.exists(addr) && !patch_saved_absent.exists(addr)) begin
        if (mem_image.exists(addr)) patch_saved[addr] = mem_image[addr];
        else patch_saved_absent[addr] = 1'b1;
      end
      mem_image[addr] = patches[k].data;
      count++;
    end
    return count;
  endfunction

  // Put back the beats patched by an earlier run of the case
  function automatic void restore_patches();
    foreach (patch_saved[addr]) mem_image[addr] = patch_saved[addr];
    foreach (patch_saved_absent[addr]) mem_image.delete(addr);
    patch_saved.delete();
    patch_saved_absent.delete();
  endfunction

  // Record a row burst accepted on a read port
  function automatic void record_burst(addr_t addr, int unsigned beats);
    longint unsigned key;
    key = burst_key(addr, beats);
    bursts_seen[key] = bursts_seen.exists(key) ? bursts_seen[key] + 1 : 1;
    bursts_seen_total++;
  endfunction

  // Row bursts of the run against the model, as multisets
  function automatic void check_bursts();
    int shown;
    int differing;
    longint unsigned keys[$];
    foreach (bursts_expect[key]) keys.push_back(key);
    foreach (bursts_seen[key]) if (!bursts_expect.exists(key)) keys.push_back(key);
    keys.sort();
    shown = 0;
    differing = 0;
    foreach (keys[k]) begin
      int unsigned expected;
      int unsigned optional;
      int unsigned seen;
      expected = bursts_expect.exists(keys[k]) ? bursts_expect[keys[k]] : 0;
      optional = bursts_optional.exists(keys[k]) ? bursts_optional[keys[k]] : 0;
      seen = bursts_seen.exists(keys[k]) ? bursts_seen[keys[k]] : 0;
      if (seen >= expected && seen <= expected + optional) continue;
      differing++;
      error_count++;
      if (shown < BURST_DIFF_LINES) begin
        $display("MISS row burst 0x%012h of %0d beats: issued %0d times, expected %0d%s (seed %0d)",
                 keys[k] >> 9, keys[k] & 9'h1FF, seen, expected,
                 optional != 0 ? $sformatf(" to %0d", expected + optional) : "", case_seed);
        shown++;
      end
    end
    if (differing > shown) $display("MISS %0d more row bursts differ", differing - shown);
    $display("top: %0d row bursts issued, %0d expected and %0d optional, %0d addresses differ",
             bursts_seen_total, bursts_expect_total, bursts_optional_total, differing);
  endfunction

  // Job whose table rows hold an address, or -1
  function automatic int row_job_of(addr_t addr);
    foreach (row_spans[k]) begin
      if (addr >= row_spans[k].low && addr < row_spans[k].high) return row_spans[k].job;
    end
    return -1;
  endfunction

  // Cycle of a job's descriptor read in one of the control-read records, or -1. A ring slot
  // is read once for every pass of the ring, so job k takes the read of its slot numbered
  // k / RING_SIZE
  function automatic longint job_desc_event(ref longint cycles[addr_t][$], input int job);
    int pass;
    addr_t addr;
    addr = jobs[job].desc_addr;
    pass = job / int'(ring_size);
    if (!cycles.exists(addr) || cycles[addr].size() <= pass) return -1;
    return cycles[addr][pass];
  endfunction

  // Cycle in which the descriptor of a job was requested, or -1
  function automatic longint job_desc_cycle(int job);
    return job_desc_event(ctl_request_cycles, job);
  endfunction

  // Cycle of the AR handshake of a job's descriptor read, or -1
  function automatic longint job_desc_accept_cycle(int job);
    return job_desc_event(ctl_accept_cycles, job);
  endfunction

  // Read one beat of the image
  function automatic void read_beat(addr_t addr, int port, output beat_t data,
                                    output bit [1:0] resp);
    data = '0;
    resp = 2'b00;
    if (rd_resp.exists(addr)) begin
      resp = rd_resp[addr];
    end else if (mem_image.exists(addr)) begin
      data = mem_image[addr];
    end else begin
      unmapped_reads++;
      if (!allow_unmapped_reads)
        report_error($sformatf("port %0d read of unmapped beat 0x%012h", port, addr));
    end
  endfunction

  function automatic int job_of(addr_t addr);
    foreach (jobs[j]) begin
      if (jobs[j].batch != 0 && addr >= jobs[j].out_addr &&
          addr < jobs[j].out_addr + addr_t'(jobs[j].batch) * jobs[j].pitch)
        return j;
    end
    return -1;
  endfunction

  function automatic string element_name(int job, int element);
    int pair;
    int first;
    int dense;
    dense = jobs[job].dense_first ? jobs[job].dim : 0;
    if (element < dense) return $sformatf("element %0d (dense)", element);
    pair  = element - dense;
    first = 0;
    while (pair >= int'(jobs[job].features) - 1 - first) begin
      pair -= int'(jobs[job].features) - 1 - first;
      first++;
    end
    return $sformatf("element %0d (pair %0d,%0d)", element, first, first + 1 + pair);
  endfunction

  // Compare one written beat with its expected value element by element
  function automatic void compare_beat(addr_t addr, beat_t got, beat_t expected);
    int job;
    int sample;
    int offset;
    int size;
    job = job_of(addr);
    if (job < 0) begin
      report_miss($sformatf(
                  "beat 0x%012h outside every output area: got %h expected %h", addr, got, expected
                  ));
      return;
    end
    sample = int'((addr - jobs[job].out_addr) / jobs[job].pitch);
    offset = int'((addr - jobs[job].out_addr) % jobs[job].pitch);
    size   = int'(jobs[job].elem_bytes);
    for (int b = 0; b < BEAT_BYTES; b += size) begin
      bit [31:0] got_value;
      bit [31:0] expected_value;
      int element;
      got_value = 32'(got >> (8 * b));
      expected_value = 32'(expected >> (8 * b));
      if (size == 2) begin
        got_value = {16'h0, got_value[15:0]};
        expected_value = {16'h0, expected_value[15:0]};
      end
      if (got_value == expected_value) continue;
      element = (offset + b) / size;
      if (element >= int'(jobs[job].elems))
        report_miss($sformatf(
                    "job %0d sample %0d padding byte %0d: got 0x%0h expected 0x%0h",
                    job,
                    sample,
                    offset + b,
                    got_value,
                    expected_value
                    ));
      else
        report_miss($sformatf(
                    "job %0d sample %0d %s: got 0x%0h expected 0x%0h",
                    job,
                    sample,
                    element_name(
                        job, element
                    ),
                    got_value,
                    expected_value
                    ));
    end
  endfunction

  // Every output byte written exactly once and bit for bit
  function automatic void check_images();
    int job_misses[int];
    int matched;
    foreach (expect_image[addr]) begin
      int job;
      int errors_before;
      job = job_of(addr);
      errors_before = error_count;
      if (!written_count.exists(addr)) begin
        report_miss($sformatf(
                    "job %0d sample %0d beat 0x%012h never written",
                    job,
                    job < 0 ? 0 : int'((addr - jobs[job].out_addr) / jobs[job].pitch),
                    addr
                    ));
      end else begin
        if (written_count[addr] != 1)
          report_miss($sformatf(
                      "job %0d beat 0x%012h written %0d times", job, addr, written_count[addr]));
        if (written_image[addr] != expect_image[addr])
          compare_beat(addr, written_image[addr], expect_image[addr]);
      end
      if (error_count != errors_before) job_misses[job] = 1;
    end
    foreach (written_count[addr]) begin
      if (!expect_image.exists(addr))
        report_miss($sformatf("job %0d unexpected write to beat 0x%012h", job_of(addr), addr));
    end
    matched = 0;
    foreach (jobs[j]) if (!job_misses.exists(j)) matched++;
    $display("top: %0d of %0d jobs bit-exact, %0d output beats compared", matched, jobs.size(),
             expect_image.size());
  endfunction

  // Load the row writes, JOB ROW ADDR DATA lines with the beats of a row together
  function automatic void load_grad_writes(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      int job;
      int row;
      addr_t addr;
      beat_t data;
      int fields;
      fields = $fscanf(fd, "%d %d %h %h\n", job, row, addr, data);
      if (fields != 4) begin
        if (fields > 0 || !$feof(fd)) report_unparsed(path, grad_row_beats.size() + 1);
        break;
      end
      if (grad_rows.size() != 0 && grad_rows[$].job == job && grad_rows[$].row == row) begin
        if (addr != grad_rows[$].addr + addr_t'(grad_rows[$].beats) * BEAT_BYTES) begin
          report_unparsed(path, grad_row_beats.size() + 1);
          break;
        end
        grad_rows[$].beats++;
      end else begin
        grad_row_t entry;
        entry.job = job;
        entry.row = row;
        entry.addr = addr;
        entry.beats = 1;
        entry.first = grad_row_beats.size();
        grad_rows.push_back(entry);
      end
      grad_row_beats.push_back(data);
      grad_jobs[job] = 1'b1;
      job_expect_beats[job] = job_expect_beats.exists(job) ? job_expect_beats[job] + 1 : 1;
    end
    $fclose(fd);
  endfunction

  // Load the final beats, JOB ADDR DATA lines
  function automatic void load_grad_image(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      grad_final_t entry;
      addr_t addr;
      int fields;
      fields = $fscanf(fd, "%d %h %h\n", entry.job, addr, entry.data);
      if (fields == 3) begin
        grad_image[addr] = entry;
      end else if (fields > 0 || !$feof(fd)) begin
        report_unparsed(path, grad_image.size() + 1);
        break;
      end
    end
    $fclose(fd);
  endfunction

  // Load the writes each read of a written beat must follow, JOB ADDR COUNT lines in program order
  function automatic void load_grad_reads(string path);
    int fd;
    int lines;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    lines = 0;
    while (!$feof(
        fd
    )) begin
      grad_read_t entry;
      addr_t addr;
      int fields;
      fields = $fscanf(fd, "%d %h %d\n", entry.job, addr, entry.count);
      if (fields == 3) begin
        grad_reads[addr].push_back(entry);
        lines++;
      end else if (fields > 0 || !$feof(fd)) begin
        report_unparsed(path, lines + 1);
        break;
      end
    end
    $fclose(fd);
  endfunction

  // Load the row bursts that may or may not be issued
  function automatic void load_optional_bursts(string path);
    image_line_t lines[$];
    read_lines(path, 1'b1, lines);
    foreach (lines[k]) begin
      longint unsigned key;
      if (lines[k].data == 0 || lines[k].data > 256) begin
        report_unparsed(path, k + 1);
        return;
      end
      key = burst_key(lines[k].addr, int'(lines[k].data));
      bursts_optional[key] = bursts_optional.exists(key) ? bursts_optional[key] + 1 : 1;
      bursts_optional_total++;
    end
  endfunction

  // Elements of a row beat that differ, a few per beat
  function automatic void compare_grad_beat(string prefix, addr_t addr, beat_t got, beat_t expected);
    int shown;
    shown = 0;
    for (int e = 0; e < 16 && shown < GRAD_BEAT_MISSES; e++) begin
      if (got[32*e+:32] == expected[32*e+:32]) continue;
      report_miss($sformatf("%s: first wrong word at 0x%012h: expected 0x%08h got 0x%08h", prefix,
                            addr + addr_t'(4 * e), expected[32*e+:32], got[32*e+:32]));
      shown++;
    end
  endfunction

  // Write a beat into the image, keeping the beat it replaces for a run after reset
  function automatic void grad_store(addr_t addr, beat_t data);
    if (!grad_saved.exists(addr) && !grad_saved_absent.exists(addr)) begin
      if (mem_image.exists(addr)) grad_saved[addr] = mem_image[addr];
      else grad_saved_absent[addr] = 1'b1;
    end
    mem_image[addr] = data;
  endfunction

  // Judge one write burst outside every gather output area against the next backward row.
  // Returns the row index, or -1 for a burst that no row expects.
  function automatic int grad_write_burst(addr_t addr, ref beat_t data[$], input bit strobes_full);
    grad_row_t row;
    addr_t expected_addr;
    int unsigned expected_beats;
    int index;
    foreach (data[k]) grad_store(addr + addr_t'(k) * BEAT_BYTES, data[k]);
    if (!strobes_full)
      report_miss($sformatf("job %0d write burst at 0x%012h with a strobe clear", grad_next_row <
                            grad_rows.size() ? grad_rows[grad_next_row].job : -1, addr));

    // A row that starts a few rows ahead means the rows between were left out
    index = int'(grad_next_row);
    if (index < grad_rows.size() && addr != grad_rows[index].addr + addr_t'(grad_next_beat) * BEAT_BYTES) begin
      for (int k = index + 1; k < grad_rows.size() && k <= index + GRAD_SEARCH_ROWS; k++) begin
        if (grad_rows[k].addr == addr) begin
          for (int j = index; j < k; j++)
            report_miss($sformatf("job %0d row %0d at 0x%012h of %0d beats not written before row %0d",
                                  grad_rows[j].job, grad_rows[j].row, grad_rows[j].addr,
                                  grad_rows[j].beats, grad_rows[k].row));
          index = k;
          grad_next_row = k;
          grad_next_beat = 0;
          break;
        end
      end
    end
    if (index >= grad_rows.size() || addr != grad_rows[index].addr +
        addr_t'(grad_next_beat) * BEAT_BYTES) begin
      grad_unexpected_writes++;
      report_miss($sformatf("job %0d write burst at 0x%012h of %0d beats, expected %s",
                            index < grad_rows.size() ? grad_rows[index].job : -1, addr, data.size(),
                            index < grad_rows.size() ? $sformatf(
                                "row %0d at 0x%012h", grad_rows[index].row,
                                grad_rows[index].addr + addr_t'(grad_next_beat) * BEAT_BYTES) :
                                "no more backward rows"));
      return -1;
    end

    // One burst per row, two where the row crosses 4 KB
    row = grad_rows[index];
    expected_addr = row.addr + addr_t'(grad_next_beat) * BEAT_BYTES;
    expected_beats = row.beats - grad_next_beat;
    if (((expected_addr & 12'hFFF) >> 6) + expected_beats > fsh_pkg::PAGE_BEATS)
      expected_beats = fsh_pkg::PAGE_BEATS - int'((expected_addr & 12'hFFF) >> 6);
    if (data.size() != expected_beats)
      report_miss($sformatf("job %0d row %0d: write burst at 0x%012h of %0d beats, expected %0d",
                            row.job, row.row, addr, data.size(), expected_beats));
    foreach (data[k]) begin
      if (grad_next_beat + k >= row.beats) break;
      if (data[k] != grad_row_beats[row.first+grad_next_beat+k])
        compare_grad_beat($sformatf("job %0d row %0d", row.job, row.row), addr + addr_t'(k) * BEAT_BYTES,
                          data[k], grad_row_beats[row.first+grad_next_beat+k]);
    end
    grad_next_beat += data.size();
    if (grad_next_beat >= row.beats) begin
      grad_next_row++;
      grad_next_beat = 0;
    end
    grad_bursts_open[index] = grad_bursts_open.exists(index) ? grad_bursts_open[index] + 1 : 1;
    return index;
  endfunction

  // A write response of a backward row. The row counts as written once every burst has its response.
  function automatic void grad_write_response(int index, int unsigned beats);
    int job;
    job = grad_rows[index].job;
    job_last_b_cycle[job] = tb_cycle;
    job_b_beats[job] = job_b_beats.exists(job) ? job_b_beats[job] + beats : beats;
    grad_bursts_open[index]--;
    if (grad_bursts_open[index] != 0 || index >= int'(grad_next_row)) return;
    for (int k = 0; k < int'(grad_rows[index].beats); k++)
      grad_done_cycles[grad_rows[index].addr+addr_t'(k)*BEAT_BYTES].push_back(tb_cycle);
  endfunction

  // A row burst read of written beats must follow the write responses of every earlier write of
  // those beats, from the first cycle of ARVALID
  function automatic void grad_check_read(addr_t addr, int unsigned beats, longint start, int port);
    for (int k = 0; k < int'(beats); k++) begin
      addr_t beat;
      grad_read_t need;
      int unsigned pos;
      int unsigned done;
      beat = addr + addr_t'(k) * BEAT_BYTES;
      if (!grad_reads.exists(beat)) continue;
      pos = grad_read_pos.exists(beat) ? grad_read_pos[beat] : 0;
      if (pos >= grad_reads[beat].size()) continue;
      grad_read_pos[beat] = pos + 1;
      need = grad_reads[beat][pos];
      done = grad_done_cycles.exists(beat) ? grad_done_cycles[beat].size() : 0;
      if (need.count > done) begin
        report_miss($sformatf(
                    "job %0d read of 0x%012h on port %0d, ARVALID from cycle %0d, with %0d of its %0d earlier writes answered",
                    need.job, beat, port, start, done, need.count));
        return;
      end
      if (need.count != 0 && grad_done_cycles[beat][need.count-1] >= start) begin
        report_miss($sformatf(
                    "job %0d read of 0x%012h on port %0d, ARVALID from cycle %0d, not after the write response in cycle %0d",
                    need.job, beat, port, start, grad_done_cycles[beat][need.count-1]));
        return;
      end
    end
  endfunction

  // Every backward row written, and the final image bit for bit
  function automatic void check_grad_image();
    int compared;
    int shown;
    compared = 0;
    foreach (grad_image[addr]) begin
      beat_t got;
      got = mem_image.exists(addr) ? mem_image[addr] : '0;
      compared++;
      if (got != grad_image[addr].data)
        compare_grad_beat($sformatf("job %0d final image", grad_image[addr].job), addr, got,
                          grad_image[addr].data);
    end
    shown = 0;
    for (int k = int'(grad_next_row); k < grad_rows.size(); k++) begin
      if (shown++ < BURST_DIFF_LINES)
        report_miss($sformatf("job %0d row %0d at 0x%012h of %0d beats never written",
                              grad_rows[k].job, grad_rows[k].row, grad_rows[k].addr, grad_rows[k].beats));
      else error_count++;
    end
    if (grad_rows.size() != 0 || grad_image.size() != 0)
      $display("top: %0d of %0d backward rows written, %0d unexpected write bursts, %0d final beats compared",
               grad_next_row, grad_rows.size(), grad_unexpected_writes, compared);
  endfunction

  // Put back the beats written by backward rows of an earlier run of the case
  function automatic void restore_grad();
    foreach (grad_saved[addr]) mem_image[addr] = grad_saved[addr];
    foreach (grad_saved_absent[addr]) mem_image.delete(addr);
    grad_saved.delete();
    grad_saved_absent.delete();
    grad_next_row = 0;
    grad_next_beat = 0;
    grad_bursts_open.delete();
    grad_done_cycles.delete();
    grad_read_pos.delete();
    grad_unexpected_writes = 0;
  endfunction

  // Start a new run of the same case after a reset
  function automatic void clear_run();
    written_image.delete();
    written_count.delete();
    written_cycle.delete();
    ctl_request_cycles.delete();
    ctl_accept_cycles.delete();
    desc_fetches = 0;
    job_last_b_cycle.delete();
    job_first_row_cycle.delete();
    job_last_row_cycle.delete();
    job_b_beats.delete();
    bursts_seen.delete();
    bursts_seen_total = 0;
    restore_patches();
    restore_grad();
  endfunction

  // Draw the wait of the next owed stray response and count it down in cycles with traffic open
  function automatic void stray_countdown(bit owed, bit traffic, int unsigned gap, ref bit drawn,
                                          ref int unsigned countdown);
    if (!owed) begin
      drawn = 1'b0;
    end else if (!drawn) begin
      drawn = 1'b1;
      countdown = $urandom_range(gap, 1);
    end
    if (owed && traffic && countdown != 0) countdown--;
  endfunction

endpackage
