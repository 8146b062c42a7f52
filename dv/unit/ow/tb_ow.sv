// Output writer testbench

module tb_ow;
  import fsh_pkg::*;

  localparam int JOBS = 56;
  localparam int MAX_ERRORS = 20;
  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 100;
  localparam int PHASE_CYCLES = 600;
  localparam longint TIMEOUT_CYCLES = 200_000;
  localparam logic [STAMP_W-1:0] CYCLE_BASE = 64'h0000_0000_ffff_e000;

  logic clk = 1'b0;
  logic rst_n;
  logic dut_rst_n;

  always #5 clk = ~clk;

  // Reset released through the engine's synchronizer
  fsh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(dut_rst_n)
  );

  // Design under test
  logic cmd_ow_job_valid;
  logic ow_cmd_job_ready;
  job_t cmd_ow_job;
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
  logic m_axi_wr_awvalid;
  logic m_axi_wr_awready;
  logic [ADDR_W-1:0] m_axi_wr_awaddr;
  logic [AXI_ID_W-1:0] m_axi_wr_awid;
  logic [AXI_LEN_W-1:0] m_axi_wr_awlen;
  logic [2:0] m_axi_wr_awsize;
  logic [1:0] m_axi_wr_awburst;
  logic m_axi_wr_wvalid;
  logic m_axi_wr_wready;
  logic [AXI_DATA_W-1:0] m_axi_wr_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wr_wstrb;
  logic m_axi_wr_wlast;
  logic m_axi_wr_bvalid;
  logic m_axi_wr_bready;
  logic [AXI_ID_W-1:0] m_axi_wr_bid;
  logic [1:0] m_axi_wr_bresp;
  logic ow_cmd_end_valid;
  jend_t ow_cmd_end;
  logic [STAMP_W-1:0] cmd_ow_cycle;
  logic ow_cmd_stray;
  logic grad_ow_beat_valid;
  logic ow_grad_beat_ready;
  gwbeat_t grad_ow_beat;
  logic grad_ow_end_valid;
  logic ow_grad_end_ready;
  gend_t grad_ow_end;
  logic ow_grad_row_done;

  fsh_ow u_dut (
      .clk                 (clk),
      .rst_n               (dut_rst_n),
      .cmd_ow_job_valid    (cmd_ow_job_valid),
      .ow_cmd_job_ready    (ow_cmd_job_ready),
      .cmd_ow_job          (cmd_ow_job),
      .flat_ow_sample_valid(flat_ow_sample_valid),
      .ow_flat_sample_ready(ow_flat_sample_ready),
      .flat_ow_sample      (flat_ow_sample),
      .ow_flat_rd_valid    (ow_flat_rd_valid),
      .ow_flat_rd_slot     (ow_flat_rd_slot),
      .ow_flat_rd_beat     (ow_flat_rd_beat),
      .flat_ow_rd_valid    (flat_ow_rd_valid),
      .flat_ow_rd_data     (flat_ow_rd_data),
      .ow_flat_free_valid  (ow_flat_free_valid),
      .ow_flat_free_slot   (ow_flat_free_slot),
      .grad_ow_beat_valid  (grad_ow_beat_valid),
      .ow_grad_beat_ready  (ow_grad_beat_ready),
      .grad_ow_beat        (grad_ow_beat),
      .grad_ow_end_valid   (grad_ow_end_valid),
      .ow_grad_end_ready   (ow_grad_end_ready),
      .grad_ow_end         (grad_ow_end),
      .ow_grad_row_done    (ow_grad_row_done),
      .m_axi_wr_awvalid    (m_axi_wr_awvalid),
      .m_axi_wr_awready    (m_axi_wr_awready),
      .m_axi_wr_awaddr     (m_axi_wr_awaddr),
      .m_axi_wr_awid       (m_axi_wr_awid),
      .m_axi_wr_awlen      (m_axi_wr_awlen),
      .m_axi_wr_awsize     (m_axi_wr_awsize),
      .m_axi_wr_awburst    (m_axi_wr_awburst),
      .m_axi_wr_wvalid     (m_axi_wr_wvalid),
      .m_axi_wr_wready     (m_axi_wr_wready),
      .m_axi_wr_wdata      (m_axi_wr_wdata),
      .m_axi_wr_wstrb      (m_axi_wr_wstrb),
      .m_axi_wr_wlast      (m_axi_wr_wlast),
      .m_axi_wr_bvalid     (m_axi_wr_bvalid),
      .m_axi_wr_bready     (m_axi_wr_bready),
      .m_axi_wr_bid        (m_axi_wr_bid),
      .m_axi_wr_bresp      (m_axi_wr_bresp),
      .ow_cmd_end_valid    (ow_cmd_end_valid),
      .ow_cmd_end          (ow_cmd_end),
      .cmd_ow_cycle        (cmd_ow_cycle),
      .ow_cmd_stray        (ow_cmd_stray)
  );

  // Write port rules of the interface specification. The checker sees real
  // responses only, because the stray responses injected here break its rules.
  logic stray_sent;
  logic chk_bvalid;

  assign chk_bvalid = m_axi_wr_bvalid && !stray_sent;

  fsh_axi_wr_chk u_axi_wr_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_wr_awvalid),
      .awready(m_axi_wr_awready),
      .awaddr (m_axi_wr_awaddr),
      .awid   (m_axi_wr_awid),
      .awlen  (m_axi_wr_awlen),
      .awsize (m_axi_wr_awsize),
      .awburst(m_axi_wr_awburst),
      .wvalid (m_axi_wr_wvalid),
      .wready (m_axi_wr_wready),
      .wdata  (m_axi_wr_wdata),
      .wstrb  (m_axi_wr_wstrb),
      .wlast  (m_axi_wr_wlast),
      .bvalid (chk_bvalid),
      .bready (m_axi_wr_bready),
      .bid    (m_axi_wr_bid),
      .bresp  (m_axi_wr_bresp)
  );

  // Row of a backward job
  typedef struct {
    longint addr;
    int beats;
    int sample;
    int feature;
  } grow_t;

  // Jobs in ring order
  class job_c;
    int index;
    int slot;
    bit rejected;
    err_e err;
    int batch;
    int features;
    int dim;
    bit bf16;
    bit dense_first;
    longint out_addr;
    int beats;
    bit backward;
    grow_t rows[];
    gend_t gend;
    int rows_done;
    int fail_feature;
    int total_beats;
    sstat_t stat[];
    int bursts_min;
    int bursts_seen;
    int bursts_done;
    int beats_written;
    bit failed;
    int fail_sample;
    logic [STAMP_W-1:0] last_b_stamp;
    logic [STAMP_W-1:0] accepted_stamp;
  endclass

  typedef struct {
    int job;
    int sample;
    int beat;
    bit row_last;
  } owner_t;

  typedef struct {
    longint addr;
    int     len;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    bit                    last;
  } w_t;

  typedef struct {
    int         job;
    int sample;
    bit [1:0]   resp;
    longint     due;
    longint     held;
    bit         row_end;
  } b_t;

  typedef struct {
    int job;
    int sample;
    int beats_read;
    int beats;
    longint last_due;
  } handed_t;

  typedef struct {
    longint due;
    logic [AXI_DATA_W-1:0] data;
  } resp_t;

  job_c jobs[$];
  owner_t owner[longint];
  bit written[longint];
  int errors;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR ow: %s", msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL ow: stopped at the first error");
  endfunction

  function automatic logic [31:0] mix(logic [31:0] value);
    logic [31:0] x;
    x = value ^ (value >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    return x ^ (x >> 16);
  endfunction

  // Beat contents named by job, sample and beat
  function automatic logic [AXI_DATA_W-1:0] pattern(int job, int sample, int beat);
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      value[32*word+:32] = mix(32'(job * 1000003 + sample * 4099 + beat * 67 + word));
    end
    return value;
  endfunction

  // Fewest bursts for a row: 16 beats at most, no 4 KB crossing
  function automatic int burst_count(longint addr, int beats);
    int count;
    count = 0;
    while (beats > 0) begin
      int span;
      span = 16;
      if (beats < span) span = beats;
      if ((4096 - addr % 4096) / 64 < span) span = int'((4096 - addr % 4096) / 64);
      addr += longint'(span) * 64;
      beats -= span;
      count++;
    end
    return count;
  endfunction

  // Rows of a backward job, some just before a page end, and its status
  task automatic make_rows(job_c j, inout longint next_addr);
    j.rows = new[1 + $urandom_range(($urandom_range(3) == 0) ? 80 : 20)];
    foreach (j.rows[r]) begin
      grow_t row;
      row.beats = ($urandom_range(2) == 0) ? 8 : 1 + $urandom_range(15);
      if ($urandom_range(3) == 0) begin
        longint near_end;
        near_end = (next_addr / 4096 + 1) * 4096 - 64 * (1 + $urandom_range(row.beats));
        if (near_end > next_addr) next_addr = near_end;
      end
      row.addr = next_addr;
      row.sample = $urandom_range(9999);
      row.feature = 1 + $urandom_range(62);
      next_addr += longint'(row.beats) * 64 + 64 * longint'($urandom_range(1) * $urandom_range(30));
      j.rows[r] = row;
      j.total_beats += row.beats;
      j.bursts_min += burst_count(row.addr, row.beats);
      for (int b = 0; b < row.beats; b++) begin
        owner_t o;
        o.job = j.index;
        o.sample = r;
        o.beat = b;
        o.row_last = b == row.beats - 1;
        owner[row.addr+longint'(b)*64] = o;
        w_backward.push_back(1'b1);
      end
    end
    j.gend = gend_t'({$urandom, $urandom, $urandom});
    if ($urandom_range(1) == 0) begin
      j.gend.errs = '0;
    end else begin
      err_e code;
      code = err_e'(3 + $urandom_range(3));
      j.gend.errs = err_bit(code) | ERR_KINDS'($urandom) & 7'b011_1100;
      j.gend.first_err = code;
    end
  endtask

  task automatic make_jobs();
    longint next_addr;
    next_addr = 64'h0000_1234_0000;
    for (int k = 0; k < JOBS; k++) begin
      job_c j;
      int   elems;
      j = new();
      j.index = k;
      j.rejected = (k % 7 == 3) || (k % 11 == 5) || (k == JOBS - 1);
      j.backward = k % 4 == 1;
      j.err = ($urandom_range(1) == 0) ? ERR_DESC : ERR_DESC_INVALID;
      j.features = ($urandom_range(3) == 0) ? 64 : 2 + $urandom_range(62);
      j.dim = DIM_STEP * (1 + $urandom_range(15));
      j.bf16 = 1'($urandom);
      j.dense_first = 1'($urandom);
      j.batch = ($urandom_range(4) == 0) ? 12 + $urandom_range(20) : 1 + $urandom_range(6);
      elems = j.features * (j.features - 1) / 2 + (j.dense_first ? j.dim : 0);
      j.beats = j.bf16 ? (elems + 31) / 32 : (elems + 15) / 16;

      // Some rows start just before a page end
      if ($urandom_range(2) == 0) begin
        longint near_end;
        near_end = (next_addr / 4096 + 1) * 4096 - 64 * (1 + $urandom_range(6));
        if (near_end > next_addr) next_addr = near_end;
      end
      j.out_addr = next_addr;
      next_addr += longint'(j.batch * j.beats * 64) + 64 * longint'($urandom_range(40));

      j.stat = new[j.batch];
      foreach (j.stat[s]) begin
        j.stat[s] = '0;
        if ($urandom_range(3) == 0) begin
          err_e code;
          code = err_e'(3 + $urandom_range(3));
          j.stat[s].errs = err_bit(code) | ERR_KINDS'($urandom) & 7'b011_1100;
          j.stat[s].first_err = code;
          j.stat[s].first_feature = FEAT_W'($urandom_range(j.features - 1));
          j.stat[s].poisoned = FEAT_CNT_W'(1 + $urandom_range(j.features - 1));
        end
      end
      if (!j.rejected && j.backward) begin
        make_rows(j, next_addr);
      end else if (!j.rejected) begin
        j.total_beats = j.batch * j.beats;
        for (int s = 0; s < j.batch; s++) begin
          longint row;
          row = j.out_addr + longint'(s) * longint'(j.beats) * 64;
          j.bursts_min += burst_count(row, j.beats);
          for (int b = 0; b < j.beats; b++) begin
            owner_t o;
            o.job = k;
            o.sample = s;
            o.beat = b;
            owner[row+longint'(b)*64] = o;
            w_backward.push_back(1'b0);
          end
        end
      end
      j.fail_sample = -1;
      jobs.push_back(j);
    end
  endtask

  // Test state
  longint cycle;
  int phase;
  int phase_kind;
  int aw_pct;
  int w_pct;
  int b_delay_min;
  int b_delay_max;
  int err_pct;

  int next_job;
  int job_gap;
  bit [MAX_JOBS-1:0] slot_busy;
  int end_order[$];

  int offer_list_job[$];
  int offer_list_sample[$];
  int next_offer;
  int offer_gap;
  bit [1:0] flat_slot_busy;
  handed_t handed[2];
  bit next_flat_slot;
  bit last_read_bf16;
  resp_t responses[$];

  int grad_jobs[$];
  int grad_row;
  int grad_beat;
  int grad_gap;
  bit grad_beat_taken;
  bit grad_end_taken;
  bit row_done_due;
  int cov_grad_rows;
  int cov_grad_splits;
  int cov_grad_wr_first;
  int cov_grad_run;
  int cov_grad_run_max;
  int cov_grad_done_held;
  bit w_backward[$];
  int w_count;

  aw_t aw_queue[$];
  w_t w_queue[$];
  b_t b_queue[$];
  longint b_last_due;
  int aw_waiting;
  bit stray_sent_q;
  bit b_holding;
  bit job_taken;
  bit sample_taken;
  int strays_sent;
  int strays_seen;

  int cov_max_waiting;
  int cov_page_splits;
  int cov_w_first;
  int cov_errors_injected;
  int cov_w_stalls;
  int cov_ends;
  int cov_wr_first;
  int cov_w_run;
  int cov_w_run_max;
  int cov_rejected_waited;

  // Jobs to the writer, slots from a pool of four
  task automatic drive_jobs();
    if (job_taken) begin
      cmd_ow_job_valid = 1'b0;
      job_taken = 1'b0;
      job_gap = ($urandom_range(3) == 0) ? $urandom_range(200) : 0;
    end
    if (!cmd_ow_job_valid && next_job < JOBS) begin
      if (job_gap > 0) begin
        job_gap--;
      end else if (slot_busy != '1) begin
        job_c j;
        int   slot;
        j = jobs[next_job];
        do slot = $urandom_range(MAX_JOBS - 1); while (slot_busy[slot]);
        slot_busy[slot] = 1'b1;
        j.slot = slot;
        cmd_ow_job = job_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        cmd_ow_job.job = JOB_W'(slot);
        cmd_ow_job.rejected = j.rejected;
        cmd_ow_job.err = j.rejected ? j.err : ERR_NONE;
        cmd_ow_job.batch = SAMPLE_W'(j.batch);
        cmd_ow_job.last_feature = FEAT_W'(j.features - 1);
        cmd_ow_job.dim = DIM_W'(j.dim / DIM_STEP - 1);
        cmd_ow_job.out_bf16 = j.bf16;
        cmd_ow_job.dense_first = j.dense_first;
        cmd_ow_job.out_addr = ADDR_W'(j.out_addr);
        cmd_ow_job.backward = j.backward;
        cmd_ow_job_valid = 1'b1;
      end
    end

    // Handshake at the end of this cycle
    if (cmd_ow_job_valid && ow_cmd_job_ready) begin
      job_c j;
      j = jobs[next_job];
      j.accepted_stamp = cmd_ow_cycle;
      end_order.push_back(next_job);
      if (!j.rejected && j.backward) begin
        grad_jobs.push_back(next_job);
      end else if (!j.rejected) begin
        for (int s = 0; s < j.batch; s++) begin
          offer_list_job.push_back(next_job);
          offer_list_sample.push_back(s);
        end
      end
      next_job++;
      job_taken = 1'b1;
    end
  endtask

  // Flatten unit: hand-over, fixed-latency reads, frees
  task automatic check_flat();
    if (ow_flat_free_valid) begin
      int slot;
      slot = int'(ow_flat_free_slot);
      if (!flat_slot_busy[slot]) begin
        fail($sformatf("cycle %0d: free of slot %0d, which holds no sample", cycle, slot));
      end else if (handed[slot].beats_read != handed[slot].beats ||
                   handed[slot].last_due >= cycle) begin
        fail($sformatf(
             "cycle %0d: slot %0d freed after %0d of %0d beats",
             cycle,
             slot,
             handed[slot].beats_read,
             handed[slot].beats
             ));
      end
      flat_slot_busy[slot] = 1'b0;
    end

    if (ow_flat_rd_valid) begin
      int slot;
      int beat;
      slot = int'(ow_flat_rd_slot);
      beat = int'(ow_flat_rd_beat);
      if (last_read_bf16) fail($sformatf("cycle %0d: read right after a BF16 read", cycle));
      if (!flat_slot_busy[slot]) begin
        fail($sformatf("cycle %0d: read of slot %0d, which holds no sample", cycle, slot));
        last_read_bf16 = 1'b0;
      end else begin
        job_c  j;
        resp_t r;
        j = jobs[handed[slot].job];
        if (beat != handed[slot].beats_read) begin
          fail($sformatf(
               "cycle %0d: job %0d sample %0d beat %0d read, expected beat %0d",
               cycle,
               handed[slot].job,
               handed[slot].sample,
               beat,
               handed[slot].beats_read
               ));
        end
        handed[slot].beats_read++;
        r.due = cycle + FLAT_RD_LAT;
        r.data = pattern(handed[slot].job, handed[slot].sample, beat);
        handed[slot].last_due = r.due;
        responses.push_back(r);
        last_read_bf16 = j.bf16;
      end
    end else begin
      last_read_bf16 = 1'b0;
    end

    flat_ow_rd_valid = 1'b0;
    flat_ow_rd_data  = {16{$urandom}};
    if (responses.size() != 0 && responses[0].due == cycle) begin
      flat_ow_rd_valid = 1'b1;
      flat_ow_rd_data  = responses[0].data;
      void'(responses.pop_front());
    end

    if (sample_taken) begin
      flat_ow_sample_valid = 1'b0;
      sample_taken = 1'b0;
      offer_gap = ($urandom_range(2) == 0) ? $urandom_range(60) : 0;
    end
    if (!flat_ow_sample_valid && next_offer < offer_list_job.size()) begin
      if (offer_gap > 0) begin
        offer_gap--;
      end else if (!flat_slot_busy[next_flat_slot]) begin
        job_c j;
        int   s;
        j = jobs[offer_list_job[next_offer]];
        s = offer_list_sample[next_offer];
        flat_ow_sample = osample_t'({$urandom, $urandom, $urandom});
        flat_ow_sample.slot = next_flat_slot;
        flat_ow_sample.sample.meta.job = JOB_W'(j.slot);
        flat_ow_sample.sample.meta.sample = SAMPLE_W'(s);
        flat_ow_sample.sample.meta.last_sample = s == j.batch - 1;
        flat_ow_sample.sample.meta.last_feature = FEAT_W'(j.features - 1);
        flat_ow_sample.sample.meta.dim = DIM_W'(j.dim / DIM_STEP - 1);
        flat_ow_sample.sample.meta.out_bf16 = j.bf16;
        flat_ow_sample.sample.meta.dense_first = j.dense_first;
        flat_ow_sample.sample.stat = j.stat[s];
        flat_ow_sample_valid = 1'b1;
      end
    end

    // Handshake at the end of this cycle
    if (flat_ow_sample_valid && ow_flat_sample_ready) begin
      int slot;
      slot = int'(flat_ow_sample.slot);
      flat_slot_busy[slot] = 1'b1;
      handed[slot].job = offer_list_job[next_offer];
      handed[slot].sample = offer_list_sample[next_offer];
      handed[slot].beats_read = 0;
      handed[slot].beats = jobs[offer_list_job[next_offer]].beats;
      next_offer++;
      next_flat_slot = !next_flat_slot;
      sample_taken   = 1'b1;
    end
  endtask

  // Gradient unit: rows beat by beat, then the job status
  task automatic drive_grad();
    job_c j;
    if (grad_beat_taken) begin
      grad_ow_beat_valid = 1'b0;
      grad_beat_taken = 1'b0;
      // Rows come back to back in the phases without W stalls
      if (w_pct < 100 && $urandom_range(9) == 0) grad_gap = $urandom_range(12);
    end
    if (grad_end_taken) begin
      grad_ow_end_valid = 1'b0;
      grad_end_taken = 1'b0;
      void'(grad_jobs.pop_front());
      grad_row = 0;
      grad_beat = 0;
    end
    if (grad_jobs.size() == 0) return;
    j = jobs[grad_jobs[0]];

    if (grad_gap > 0) begin
      grad_gap--;
    end else if (grad_row < j.rows.size()) begin
      grow_t row;
      row = j.rows[grad_row];
      grad_ow_beat = gwbeat_t'({$urandom, $urandom, $urandom, $urandom});
      grad_ow_beat.first = grad_beat == 0;
      grad_ow_beat.last = grad_beat == row.beats - 1;
      grad_ow_beat.data = pattern(j.index, grad_row, grad_beat);
      if (grad_beat == 0) begin
        grad_ow_beat.addr = ADDR_W'(row.addr);
        grad_ow_beat.beats = ROW_BEATS_W'(row.beats);
        grad_ow_beat.sample = SAMPLE_W'(row.sample);
        grad_ow_beat.feature = FEAT_W'(row.feature);
      end
      grad_ow_beat_valid = 1'b1;
    end else if (!grad_ow_beat_valid && !grad_ow_end_valid) begin
      grad_ow_end = j.gend;
      grad_ow_end_valid = 1'b1;
    end

    // Handshakes at the end of this cycle
    if (grad_ow_beat_valid && ow_grad_beat_ready) begin
      grad_beat_taken = 1'b1;
      grad_beat++;
      if (grad_beat == j.rows[grad_row].beats) begin
        grad_row++;
        grad_beat = 0;
      end
    end
    if (grad_ow_end_valid && ow_grad_end_ready) grad_end_taken = 1'b1;
  endtask

  // Write memory: addresses, data, responses
  task automatic complete_bursts();
    while (aw_queue.size() != 0) begin
      int  count;
      aw_t aw;
      b_t  b;
      count = 0;
      foreach (w_queue[k]) begin
        if (w_queue[k].last) begin
          count = k + 1;
          break;
        end
      end
      if (count == 0) return;
      aw = aw_queue.pop_front();
      if (count != aw.len + 1) begin
        fail($sformatf("burst at %012h has %0d beats, AWLEN %0d", aw.addr, count, aw.len));
      end
      b.job = -1;
      b.sample = -1;
      b.row_end = 1'b0;
      for (int k = 0; k < count; k++) begin
        longint addr;
        w_t w;
        w = w_queue.pop_front();
        addr = aw.addr + longint'(k) * 64;
        if (!owner.exists(addr)) begin
          fail($sformatf("write to %012h, outside every output row", addr));
        end else begin
          owner_t o;
          o = owner[addr];
          if (k == 0) begin
            b.job = o.job;
            b.sample = o.sample;
          end else if (o.job != b.job || o.sample != b.sample) begin
            fail($sformatf("burst at %012h runs into another row", aw.addr));
          end
          if (written.exists(addr)) begin
            fail($sformatf("job %0d sample %0d beat %0d written twice", o.job, o.sample, o.beat));
          end
          written[addr] = 1'b1;
          if (jobs[o.job].backward && o.row_last) b.row_end = 1'b1;
          jobs[o.job].beats_written++;
          if (w.data != pattern(o.job, o.sample, o.beat)) begin
            fail($sformatf("job %0d sample %0d beat %0d data differs", o.job, o.sample, o.beat));
          end
        end
      end
      b.resp = AXI_RESP_OKAY;
      if ($urandom_range(99) < err_pct) begin
        b.resp = ($urandom_range(5) == 0) ?
            AXI_RESP_EXOKAY : (($urandom_range(1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
        cov_errors_injected++;
      end
      b.due = cycle + longint'($urandom_range(b_delay_max, b_delay_min));
      b.held = b.due - cycle;
      if (b.due < b_last_due) b.due = b_last_due;
      b_last_due = b.due;
      b_queue.push_back(b);
    end
  endtask

  task automatic drive_memory();
    // Channel state of this cycle
    m_axi_wr_awready = $urandom_range(99) < aw_pct;
    m_axi_wr_wready  = $urandom_range(99) < w_pct;
    if (!b_holding) begin
      m_axi_wr_bvalid = 1'b0;
      m_axi_wr_bid = AXI_ID_W'($urandom);
      m_axi_wr_bresp = 2'($urandom);
      stray_sent = 1'b0;
      if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        m_axi_wr_bvalid = 1'b1;
        m_axi_wr_bid = '0;
        m_axi_wr_bresp = b_queue[0].resp;
      end else if ($urandom_range(999) == 0 && (aw_waiting == 0 || $urandom_range(1) == 0)) begin
        // Stray response: an unused ID, or ID 0 with nothing waiting
        m_axi_wr_bvalid = 1'b1;
        m_axi_wr_bid = (aw_waiting == 0 && $urandom_range(1) == 0) ? '0 :
            AXI_ID_W'(1 + $urandom_range(126));
        m_axi_wr_bresp = AXI_RESP_OKAY;
        stray_sent = 1'b1;
      end
    end

    // Handshakes at the end of this cycle
    if (m_axi_wr_awvalid && m_axi_wr_awready) begin
      aw_t aw;
      aw.addr = longint'(m_axi_wr_awaddr);
      aw.len  = int'(m_axi_wr_awlen);
      if (aw.len != 15 && (aw.addr + longint'(aw.len + 1) * 64) % 4096 == 0) cov_page_splits++;
      if (owner.exists(aw.addr)) begin
        owner_t o;
        o = owner[aw.addr];
        jobs[o.job].bursts_seen++;
        if (jobs[o.job].backward && (aw.addr + longint'(aw.len + 1) * 64) % 4096 == 0 &&
            o.beat + aw.len + 1 < jobs[o.job].rows[o.sample].beats)
          cov_grad_splits++;
      end
      aw_queue.push_back(aw);
    end
    if (m_axi_wr_wvalid && !m_axi_wr_wready) cov_w_stalls++;
    cov_w_run = (m_axi_wr_wvalid && m_axi_wr_wready) ? cov_w_run + 1 : 0;
    // Jobs are written in ring order, so the count of W beats names the job
    if (m_axi_wr_wvalid && m_axi_wr_wready && w_count < w_backward.size() && w_backward[w_count]) begin
      cov_grad_run++;
    end else begin
      cov_grad_run = 0;
    end
    if (m_axi_wr_wvalid && m_axi_wr_wready) w_count++;
    if (cov_grad_run > cov_grad_run_max) cov_grad_run_max = cov_grad_run;
    if (cov_w_run > cov_w_run_max) cov_w_run_max = cov_w_run;
    if (m_axi_wr_wvalid && m_axi_wr_wready) begin
      w_t w;
      w.data = m_axi_wr_wdata;
      w.last = m_axi_wr_wlast;
      if (aw_queue.size() == 0) cov_w_first++;
      w_queue.push_back(w);
    end
    stray_sent_q = 1'b0;
    b_holding = m_axi_wr_bvalid && !m_axi_wr_bready;
    if (m_axi_wr_bvalid && m_axi_wr_bready) begin
      if (stray_sent) begin
        strays_sent++;
        stray_sent_q = 1'b1;
      end else begin
        b_t b;
        b = b_queue.pop_front();
        aw_waiting--;
        if (b.job >= 0) begin
          job_c j;
          j = jobs[b.job];
          j.bursts_done++;
          j.last_b_stamp = cmd_ow_cycle;
          if (b.resp != AXI_RESP_OKAY && !j.failed) begin
            j.failed = 1'b1;
            j.fail_sample = j.backward ? j.rows[b.sample].sample : b.sample;
            j.fail_feature = j.backward ? j.rows[b.sample].feature : 0;
          end
          if (b.row_end) begin
            if (b.sample != j.rows_done) begin
              fail($sformatf("job %0d row %0d answered before row %0d", j.index, b.sample,
                             j.rows_done));
            end
            j.rows_done++;
            row_done_due = 1'b1;
            if (b.held >= 200) cov_grad_done_held++;
          end
        end
      end
    end
    if (m_axi_wr_awvalid && m_axi_wr_awready) begin
      aw_waiting++;
      if (aw_waiting > cov_max_waiting) cov_max_waiting = aw_waiting;
    end
    complete_bursts();
  endtask

  // Job ends against the expected status
  task automatic check_end();
    job_c j;
    jend_t expect_end;
    bit sample_error;
    if (!ow_cmd_end_valid) return;
    cov_ends++;
    if (end_order.size() == 0) begin
      fail("job end with no job in flight");
      return;
    end
    j = jobs[end_order.pop_front()];
    slot_busy[j.slot] = 1'b0;

    expect_end = '0;
    expect_end.job = JOB_W'(j.slot);
    if (j.rejected) begin
      expect_end.errs = err_bit(j.err);
      expect_end.first_err = j.err;
    end else if (j.backward) begin
      expect_end.errs = j.gend.errs;
      expect_end.poisoned = j.gend.poisoned;
      if (j.gend.errs != '0) begin
        expect_end.first_err = j.gend.first_err;
        expect_end.first_sample = j.gend.first_sample;
        expect_end.first_feature = j.gend.first_feature;
      end
      if (j.failed) begin
        expect_end.errs |= err_bit(ERR_WR);
        if (j.gend.errs == '0) begin
          expect_end.first_err = ERR_WR;
          expect_end.first_sample = SAMPLE_W'(j.fail_sample);
          expect_end.first_feature = FEAT_W'(j.fail_feature);
          cov_grad_wr_first++;
        end
      end
      if (j.beats_written != j.total_beats || j.bursts_done != j.bursts_seen ||
          j.rows_done != j.rows.size()) begin
        fail($sformatf(
             "backward job %0d ended with %0d of %0d beats written, %0d of %0d responses, %0d of %0d rows answered",
             j.index,
             j.beats_written,
             j.total_beats,
             j.bursts_done,
             j.bursts_seen,
             j.rows_done,
             j.rows.size()
             ));
      end
      if (j.bursts_seen != j.bursts_min) begin
        fail($sformatf(
             "job %0d written in %0d bursts, expected %0d", j.index, j.bursts_seen, j.bursts_min));
      end
      cov_grad_rows += j.rows.size();
      expect_end.end_stamp = j.last_b_stamp;
    end else begin
      sample_error = 1'b0;
      foreach (j.stat[s]) begin
        expect_end.errs |= j.stat[s].errs;
        expect_end.poisoned += 32'(j.stat[s].poisoned);
        if (!sample_error && j.stat[s].errs != '0) begin
          sample_error = 1'b1;
          expect_end.first_err = j.stat[s].first_err;
          expect_end.first_sample = SAMPLE_W'(s);
          expect_end.first_feature = j.stat[s].first_feature;
        end
      end
      if (j.failed) begin
        expect_end.errs |= err_bit(ERR_WR);
        if (!sample_error) begin
          expect_end.first_err = ERR_WR;
          expect_end.first_sample = SAMPLE_W'(j.fail_sample);
          cov_wr_first++;
        end
      end

      // Every byte of the job is written and answered before its end
      if (j.beats_written != j.batch * j.beats || j.bursts_done != j.bursts_seen) begin
        fail($sformatf(
             "job %0d ended with %0d of %0d beats written, %0d of %0d responses",
             j.index,
             j.beats_written,
             j.batch * j.beats,
             j.bursts_done,
             j.bursts_seen
             ));
      end
      if (j.bursts_seen != j.bursts_min) begin
        fail($sformatf(
             "job %0d written in %0d bursts, expected %0d", j.index, j.bursts_seen, j.bursts_min));
      end
      expect_end.end_stamp = j.last_b_stamp;
    end

    // A job without writes ends after the responses of every earlier burst
    if (j.rejected) begin
      logic [STAMP_W-1:0] earliest;
      earliest = j.accepted_stamp;
      for (int k = 0; k < j.index; k++) begin
        if (!jobs[k].rejected && jobs[k].last_b_stamp > earliest) earliest = jobs[k].last_b_stamp;
        if (!jobs[k].rejected && jobs[k].bursts_done != jobs[k].bursts_seen) begin
          fail($sformatf("rejected job %0d ended before the responses of job %0d", j.index, k));
        end
      end
      if (earliest != j.accepted_stamp) cov_rejected_waited++;
      if (ow_cmd_end.end_stamp < earliest || ow_cmd_end.end_stamp >= cmd_ow_cycle) begin
        fail($sformatf(
             "rejected job %0d end stamp %0d outside %0d to %0d",
             j.index,
             ow_cmd_end.end_stamp,
             earliest,
             cmd_ow_cycle - 1
             ));
      end
      expect_end.end_stamp = ow_cmd_end.end_stamp;
    end

    if (ow_cmd_end != expect_end) begin
      fail($sformatf(
           "job %0d end: slot %0d errs %02h first %0d sample %0d feature %0d poisoned %0d stamp %0d, expected slot %0d errs %02h first %0d sample %0d feature %0d poisoned %0d stamp %0d",
           j.index,
           ow_cmd_end.job,
           ow_cmd_end.errs,
           ow_cmd_end.first_err,
           ow_cmd_end.first_sample,
           ow_cmd_end.first_feature,
           ow_cmd_end.poisoned,
           ow_cmd_end.end_stamp,
           expect_end.job,
           expect_end.errs,
           expect_end.first_err,
           expect_end.first_sample,
           expect_end.first_feature,
           expect_end.poisoned,
           expect_end.end_stamp
           ));
    end
  endtask

  // Stall and response phases
  task automatic next_phase();
    phase++;
    phase_kind = $urandom_range(4);
    case (phase_kind)
      0: begin
        aw_pct = 100;
        w_pct = 100;
        b_delay_min = 1;
        b_delay_max = 4;
      end
      1: begin
        aw_pct = 30 + $urandom_range(60);
        w_pct = 30 + $urandom_range(60);
        b_delay_min = 1;
        b_delay_max = 40;
      end
      2: begin
        aw_pct = 100;
        w_pct = 100;
        b_delay_min = 200;
        b_delay_max = 400;
      end
      3: begin
        aw_pct = 2;
        w_pct = 90;
        b_delay_min = 0;
        b_delay_max = 10;
      end
      default: begin
        aw_pct = 90;
        w_pct = 10;
        b_delay_min = 0;
        b_delay_max = 100;
      end
    endcase
    err_pct = ($urandom_range(3) == 0) ? 25 : 2;
  endtask

  int drain;

  always @(negedge clk) begin
    if (!dut_rst_n) begin
      cycle = 0;
      cmd_ow_job_valid = 1'b0;
      flat_ow_sample_valid = 1'b0;
      flat_ow_rd_valid = 1'b0;
      grad_ow_beat_valid = 1'b0;
      grad_ow_end_valid = 1'b0;
      m_axi_wr_awready = 1'b0;
      m_axi_wr_wready = 1'b0;
      m_axi_wr_bvalid = 1'b0;
      m_axi_wr_bid = '0;
      m_axi_wr_bresp = '0;
      cmd_ow_cycle = CYCLE_BASE;
      if (ow_cmd_job_ready || ow_flat_sample_ready || m_axi_wr_awvalid || m_axi_wr_wvalid ||
          m_axi_wr_bready || ow_flat_rd_valid || ow_cmd_end_valid || ow_grad_beat_ready ||
          ow_grad_end_ready || ow_grad_row_done) begin
        fail("valid or ready output during reset");
      end
    end else begin
      cycle++;
      cmd_ow_cycle = CYCLE_BASE + STAMP_W'(cycle);
      if (cycle % PHASE_CYCLES == 0) next_phase();

      // Stray responses are flagged in the next cycle
      if (ow_cmd_stray) strays_seen++;
      if (ow_cmd_stray != stray_sent_q) begin
        fail($sformatf("cycle %0d: stray flag %0d, expected %0d", cycle, ow_cmd_stray, stray_sent_q
             ));
      end

      // A row is answered in the cycle after the response of its last burst
      if (ow_grad_row_done != row_done_due) begin
        fail($sformatf("cycle %0d: row done %0d, expected %0d", cycle, ow_grad_row_done,
                       row_done_due));
      end
      row_done_due = 1'b0;

      check_end();
      check_flat();
      drive_memory();
      drive_grad();
      drive_jobs();

      if (next_job == JOBS && end_order.size() == 0 && responses.size() == 0) drain++;
      if (drain == DRAIN_CYCLES || errors > MAX_ERRORS || cycle > TIMEOUT_CYCLES) begin
        finish();
      end
    end
  end

  task automatic finish();
    int missing;
    int rejected;
    int failed;
    if (cycle > TIMEOUT_CYCLES) fail("time-out");
    missing  = 0;
    rejected = 0;
    failed   = 0;
    foreach (owner[addr]) if (!written.exists(addr)) missing++;
    if (missing != 0) fail($sformatf("%0d output beats never written", missing));
    if (cov_ends != JOBS) fail($sformatf("%0d of %0d jobs ended", cov_ends, JOBS));
    foreach (jobs[k]) begin
      if (jobs[k].rejected) rejected++;
      if (jobs[k].failed) failed++;
    end
    $display("ow: %0d jobs (%0d rejected, %0d with write errors), %0d beats in %0d cycles", JOBS,
             rejected, failed, owner.size(), cycle);
    $display("ow: %0d bursts most waiting, %0d page splits, %0d W beats ahead of AW",
             cov_max_waiting, cov_page_splits, cov_w_first);
    $display("ow: %0d error responses injected, %0d stray responses sent, %0d W stall cycles",
             cov_errors_injected, strays_sent, cov_w_stalls);
    $display("ow: %0d jobs with WR_ERR as first error, %0d rejected jobs held behind responses",
             cov_wr_first, cov_rejected_waited);
    $display("ow: %0d W beats in the longest unbroken run", cov_w_run_max);
    $display("ow: %0d backward rows, %0d split at 4 KB, %0d answered after a response held 200 cycles",
             cov_grad_rows, cov_grad_splits, cov_grad_done_held);
    $display("ow: %0d backward jobs with WR_ERR as first error, %0d W beats in the longest backward run",
             cov_grad_wr_first, cov_grad_run_max);
    if (cov_max_waiting != WR_OUTSTANDING || cov_page_splits == 0 || cov_w_first == 0 ||
        strays_sent == 0 || failed == 0 || cov_wr_first == 0 || cov_rejected_waited == 0 ||
        cov_w_run_max < 64 || cov_grad_splits == 0 || cov_grad_wr_first == 0 ||
        cov_grad_done_held == 0 ||
        cov_grad_run_max < 128) begin
      fail("a coverage goal above was never reached");
    end
    if (strays_seen != strays_sent)
      fail($sformatf("%0d strays flagged, %0d sent", strays_seen, strays_sent));
    if (errors == 0) $display("PASS ow");
    else $display("FAIL ow: %0d errors", errors);
    $finish;
  endtask

  initial begin
    make_jobs();
    next_phase();
    $display("ow: %0d jobs, FLAT_RD_LAT %0d", JOBS, FLAT_RD_LAT);

    // Asynchronous reset from a known level, released between edges
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    #2 rst_n = 1'b1;
  end

endmodule
