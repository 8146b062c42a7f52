// Command processor testbench model

package tb_cmd_pkg;

  import fsh_pkg::*;

  typedef longint unsigned u64_t;

  // Memory of 64-byte lines, indexed by line address
  logic [511:0] mem[u64_t];
  bit mem_err[u64_t];

  // Verdict
  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL cmd: stopped at the first error");
    if (errors >= 30) begin
      $display("FAIL cmd: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Stand-in knobs, percentages and cycle ranges
  int creq_ready_pct = 100;
  int ar_ready_pct = 100;
  int resp_min_lat = 1;
  int resp_max_lat = 30;
  int resp_gap_pct = 10;
  int resp_noise_pct = 10;
  int idx_ready_pct = 100;
  int idx_free_min = 3;
  int idx_free_max = 40;
  int idx_hold_max = 0;
  int ow_ready_pct = 100;
  int ow_end_min = 0;
  int ow_end_max = 40;
  int hot_ready_pct = 100;
  int hot_creq_pct = 100;
  int hot_end_min = 0;
  int hot_end_max = 40;
  int hot_max_lines = 24;
  int grad_ready_pct = 100;

  // Descriptor and table entry as software writes them
  typedef struct {
    logic [31:0] tag;
    logic [15:0] batch;
    logic [7:0]  tables;
    logic [7:0]  flags;
    logic [15:0] dim;
    logic [7:0]  kind;
    logic [63:0] dense_addr;
    logic [63:0] out_addr;
    logic [63:0] table_addr;
  } desc_s;

  typedef struct {
    logic [63:0] base;
    logic [31:0] rows;
    logic [7:0]  format;
    logic [15:0] dim;
    logic [63:0] index_addr;
    logic [63:0] offset_addr;
    logic [63:0] weight_addr;
  } entry_s;

  // Fill reserved bytes with noise, which the engine must ignore
  function automatic logic [511:0] noise_line();
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[w*32+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [511:0] pack_desc(desc_s d);
    logic [511:0] line = noise_line();
    line[31:0]    = d.tag;
    line[47:32]   = d.batch;
    line[55:48]   = d.tables;
    line[63:56]   = d.flags;
    line[79:64]   = d.dim;
    line[87:80]   = d.kind;
    line[191:128] = d.dense_addr;
    line[255:192] = d.out_addr;
    line[319:256] = d.table_addr;
    return line;
  endfunction

  function automatic logic [511:0] pack_entry(entry_s e);
    logic [511:0] line = noise_line();
    line[63:0]    = e.base;
    line[95:64]   = e.rows;
    line[103:96]  = e.format;
    line[127:112] = e.dim;
    line[191:128] = e.index_addr;
    line[255:192] = e.offset_addr;
    line[319:256] = e.weight_addr;
    return line;
  endfunction

  function automatic bit addr_ok(logic [63:0] addr);
    return (addr[5:0] == 0) && (addr[63:48] == 0);
  endfunction

  // One job as submitted, with its expected and observed outcome
  class job_c;
    int id;
    int ring_index;
    u64_t desc_line;
    desc_s desc;
    entry_s entries[$];

    // Expected from the specification
    bit desc_ok;
    bit barrier;
    bit backward;
    bit rejected;
    err_e err;
    logic [31:0] tag;

    // Observed on the way
    int slot;
    int ordinal;
    u64_t start_stamp;
    bit fetched;
    bit idx_taken;
    bit grad_taken;

    // Expected completion entry, with a range for an end stamp the specification leaves open
    logic [CQ_ERR_KINDS-1:0] cq_errs;
    logic [CQ_ERR_W-1:0] cq_first_err;
    logic [SAMPLE_W-1:0] cq_first_sample;
    logic [FEAT_W-1:0] cq_first_feature;
    logic [31:0] cq_poisoned;
    u64_t cq_end_stamp;
    bit cq_end_open;

    function new(int id);
      this.id = id;
      this.fetched = 0;
      this.idx_taken = 0;
      this.grad_taken = 0;
    endfunction

    // Outcome by the descriptor check rules
    function void predict(int f_max, int d_max);
      bit desc_bad;
      bit table_read_bad = 0;
      bit table_bad = 0;
      desc_bad = (desc.batch == 0) || (desc.tables == 0) || (int'(desc.tables) > f_max - 1) ||
          (desc.dim % 16 != 0) || (desc.dim < 16) || (int'(desc.dim) > d_max) ||
          (desc.flags[1:0] == 2'd3) || desc.flags[7] || !addr_ok(desc.dense_addr) ||
          !addr_ok(desc.table_addr);

      // A backward job ignores its output address
      if (desc.kind != 4 && !addr_ok(desc.out_addr)) desc_bad = 1;
      desc_ok  = 0;
      barrier  = 0;
      backward = 0;

      // A failed read leaves the kind unknown
      if (mem_err.exists(desc_line)) begin
        rejected = 1;
        err = ERR_DESC;
        tag = 0;
        return;
      end
      tag = desc.tag;
      if (desc.kind > 4) begin
        rejected = 1;
        err = ERR_DESC_INVALID;
        return;
      end

      // A backward job holds the fetch even when it is rejected
      backward = (desc.kind == 4);

      // Pin and unpin jobs, unpin-all is never rejected
      if (desc.kind != 0 && !backward) begin
        barrier = 1;
        rejected = (desc.kind != 3) && ((desc.batch == 0) || !addr_ok(desc.table_addr));
        err = rejected ? ERR_DESC_INVALID : ERR_NONE;
        return;
      end
      desc_ok = !desc_bad;
      if (desc_bad) begin
        rejected = 1;
        err = ERR_DESC_INVALID;
        return;
      end
      foreach (entries[t]) begin
        entry_s e = entries[t];
        if (mem_err.exists(u64_t'(desc.table_addr >> 6) + t)) table_read_bad = 1;
        if ((e.format > 6) || (e.dim != desc.dim) || !addr_ok(
                e.base
            ) || !addr_ok(
                e.index_addr
            ) || !addr_ok(
                e.offset_addr
            ) || ((desc.flags[1:0] == 2'd2) && !addr_ok(
                e.weight_addr
            )) || (backward && (e.format != 0)))
          table_bad = 1;
      end
      rejected = table_read_bad || table_bad;
      err = table_read_bad ? ERR_DESC : (table_bad ? ERR_DESC_INVALID : ERR_NONE);
    endfunction
  endclass

  // First field of a job token that differs from the descriptor, or an empty string. A
  // backward job's output fields are ignored, and it never looks rows up in the cache.
  function automatic string token_diff(job_t job, job_c exp);
    if (job.batch != exp.desc.batch) return "batch";
    if (job.last_feature != FEAT_W'(exp.desc.tables)) return "last feature";
    if (job.dim != DIM_W'(exp.desc.dim / 16 - 1)) return "dim";
    if (job.mode != mode_e'(exp.desc.flags[1:0])) return "mode";
    if (job.idx64 != exp.desc.flags[2]) return "index width";
    if (job.dense_bf16 != exp.desc.flags[5]) return "dense format";
    if (job.dense_addr != exp.desc.dense_addr[47:0]) return "dense address";
    if (job.backward != exp.backward) return "backward flag";
    if (exp.backward) begin
      if (job.hot_lookup) return "cache lookup of a backward job";
    end else begin
      if (job.hot_lookup != exp.desc.flags[6]) return "cache lookup";
      if (job.out_bf16 != exp.desc.flags[3]) return "output format";
      if (job.dense_first != exp.desc.flags[4]) return "dense-first flag";
      if (job.out_addr != exp.desc.out_addr[47:0]) return "output address";
    end
    return "";
  endfunction

  // Jobs on their way through the stand-ins, oldest first
  job_c fetch_q[$];
  job_c ow_q[$];
  job_c idx_q[$];
  job_c cq_q[$];
  job_c hot_q[$];
  job_c bar_reject_q[$];
  job_c grad_q[$];
  job_c jobs_by_id[int];

  // Pin and unpin jobs in flight and the fill engine stand-in's reads
  bit barrier_in_flight = 0;
  bit backward_in_flight = 0;
  bit hot_running = 0;
  bit hot_offer_valid = 0;
  creq_t hot_offer;
  int hot_reads_taken = 0;
  int hot_reads_seen = 0;
  u64_t last_ow_end_cycle = 0;
  u64_t last_end_stamp = 0;

  // Table array lines of jobs whose descriptor is valid
  int tbl_owner[u64_t];
  int tbl_reads[u64_t];

  // Ring placement and the testbench copy of the cycle counter
  u64_t ring_first_line = 0;
  int ring_lines = 0;
  u64_t tb_cycle = 0;

  // Coverage of the interesting cases
  int cov_split = 0;
  int cov_full_burst = 0;
  int cov_desc_overlap = 0;
  int cov_noise = 0;
  int cov_half[2] = '{0, 0};
  int cov_end_back_to_back = 0;
  int cov_bar_behind = 0;
  int cov_bar_rejected = 0;
  int cov_hot_jobs[3] = '{0, 0, 0};
  int cov_hot_reads = 0;
  int cov_hot_creq_stall = 0;
  int cov_kind_rejected = 0;
  int cov_bw_jobs = 0;
  int cov_bw_rejected = 0;
  int cov_bw_behind = 0;

  // Job counters since the last reset
  int fetched_count = 0;
  int ended_count = 0;
  int popped_count = 0;
  int max_in_flight = 0;

  function automatic void model_reset();
    fetch_q.delete();
    ow_q.delete();
    idx_q.delete();
    cq_q.delete();
    hot_q.delete();
    bar_reject_q.delete();
    grad_q.delete();
    barrier_in_flight = 0;
    backward_in_flight = 0;
    hot_running = 0;
    hot_reads_taken = 0;
    hot_reads_seen = 0;
    last_end_stamp = 0;
    last_ow_end_cycle = 0;
    tbl_owner.delete();
    tbl_reads.delete();
    fetched_count = 0;
    ended_count   = 0;
    popped_count  = 0;
  endfunction

  // Expected index fetch table entry
  function automatic table_t table_of(entry_s e);
    table_t t;
    t.base = e.base[47:0];
    t.rows = e.rows;
    t.fmt = fmt_e'(e.format[2:0]);
    t.index_addr = e.index_addr[47:0];
    t.offset_addr = e.offset_addr[47:0];
    t.weight_addr = e.weight_addr[47:0];
    return t;
  endfunction

endpackage
