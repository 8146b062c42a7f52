// Hot-row cache stand-in

module tb_cmd_hot
  import fsh_pkg::*;
  import tb_cmd_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          job_valid,
    output logic                                          job_ready,
    input  hotjob_t                                       job,
    output logic                                          end_valid,
    output hotend_t                                       end_token,
    output logic                                          creq_valid,
    input  logic                                          creq_ready,
    output creq_t                                         creq,
    input  logic                                          resp_valid,
    input  cresp_t                                        resp,
    input  logic    [     STAMP_W-1:0]                    cycle,
    output logic    [HOT_COUNTERS-1:0][HOT_COUNTER_W-1:0] count,
    input  logic    [HOT_COUNTERS-1:0]                    count_clear
);

  localparam int HISTORY = 64;

  // Running job
  job_c                        current;
  hotjob_t                     current_job;
  creq_t                       reads               [              $];
  int                          beats_due           [2 ** CTRL_TAG_W];
  int                          reads_left;
  u64_t                        end_at;
  bit                          end_planned;
  bit                          offer_pending;

  // Counters with their values per cycle, for the register reads
  logic    [HOT_COUNTER_W-1:0] counter             [   HOT_COUNTERS];
  logic    [HOT_COUNTER_W-1:0] history             [   HOT_COUNTERS] [HISTORY];
  bit                          count_increment = 0;
  int                          clear_pulses        [   HOT_COUNTERS];
  u64_t                        last_clear_cycle    [   HOT_COUNTERS];

  always_comb begin
    for (int c = 0; c < HOT_COUNTERS; c++) count[c] = counter[c];
  end

  // Split the list into reads of at most 16 beats that stay inside 4 KB
  function automatic void plan_reads(hotjob_t j);
    u64_t line;
    int   lines;
    reads.delete();
    if (j.kind == HOT_JOB_UNPIN_ALL) return;
    line  = u64_t'(j.list_addr) >> 6;
    lines = (int'(j.count) * HOT_LIST_ENTRY_BYTES + 63) / 64;
    if (lines > hot_max_lines) lines = $urandom_range(hot_max_lines, 1);
    while (lines > 0) begin
      creq_t r;
      int beats;
      beats = $urandom_range((lines < CTRL_MAX_BEATS) ? lines : CTRL_MAX_BEATS, 1);
      if (int'(line % 64) + beats > 64) beats = 64 - int'(line % 64);
      r.tag  = CTRL_TAG_W'($urandom);
      r.addr = ADDR_W'(line << 6);
      r.len  = AXI_LEN_W'(beats - 1);
      reads.push_back(r);
      line += u64_t'(beats);
      lines -= beats;
    end
  endfunction

  function automatic hotend_t random_end(hotjob_t j);
    hotend_t e;
    int entries = (j.count == 0) ? 1 : int'(j.count);
    e.first_err = CQ_ERR_W'($urandom_range(CQ_ERR_KINDS, 0));
    if (e.first_err == 0) begin
      e.errs = '0;
      e.first_entry = '0;
      e.failed = '0;
    end else begin
      e.errs = CQ_ERR_KINDS'($urandom) | (CQ_ERR_KINDS'(1) << (e.first_err - 1));
      e.first_entry = SAMPLE_W'($urandom_range(entries - 1, 0));
      e.failed = (SAMPLE_W + 1)'($urandom_range(entries, 1));
    end
    return e;
  endfunction

  // Take jobs and count read beats at the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      reads.delete();
      foreach (beats_due[t]) beats_due[t] = 0;
      reads_left = 0;
      end_planned = 0;
      offer_pending = 0;
      hot_running = 0;
    end else begin
      if (job_valid && job_ready) begin
        check(current == null, "pin or unpin job handed over while one runs");
        if (hot_q.size() == 0) begin
          fail("pin or unpin job handed over with none expected");
        end else begin
          current = hot_q.pop_front();
          current_job = job;
          check(job.kind == hot_job_e'(current.desc.kind - 1), $sformatf(
                "job %0d kind %0d, expected descriptor kind %0d",
                current.id,
                job.kind,
                current.desc.kind
                ));
          check(job.count == current.desc.batch, $sformatf(
                "job %0d count %0d, expected %0d", current.id, job.count, current.desc.batch));
          if (current.desc.kind != 3) begin
            check(job.list_addr == current.desc.table_addr[47:0], $sformatf(
                  "job %0d list address %h, expected %h",
                  current.id,
                  job.list_addr,
                  current.desc.table_addr
                  ));
          end
          check(
              fetched_count - ended_count == 1, $sformatf(
              "job %0d handed over with %0d jobs in flight", current.id, fetched_count - ended_count
              ));
          check((ended_count == 0) || (tb_cycle >= last_ow_end_cycle + 2), $sformatf(
                "job %0d handed over at cycle %0d before the entry of the job ended at %0d",
                current.id,
                tb_cycle,
                last_ow_end_cycle
                ));
          cov_hot_jobs[job.kind]++;
          plan_reads(job);
          reads_left = reads.size();
          hot_running = 1;
          hot_reads_taken = 0;
          hot_reads_seen = 0;
        end
      end

      // Reads accepted through the command processor
      if (creq_valid && creq_ready) begin
        creq_t r;
        r = reads.pop_front();
        offer_pending = 0;
        beats_due[r.tag] += int'(r.len) + 1;
        hot_reads_taken++;
        cov_hot_reads++;
      end
      if (creq_valid && !creq_ready) cov_hot_creq_stall++;

      // Beats from the shared response bus
      if (resp_valid && (resp.requester == CREQ_CMD) && hot_running) begin
        if (beats_due[resp.tag] == 0) begin
          fail($sformatf("fill engine beat for tag %0d with none due", resp.tag));
        end else begin
          beats_due[resp.tag]--;
          if (resp.last) reads_left--;
        end
      end
    end
  end

  // Count at the clock edge, a clear wins over an increment. The history keeps
  // the value that a register read accepted in each cycle samples.
  always @(posedge clk) begin
    for (int c = 0; c < HOT_COUNTERS; c++) begin
      history[c][tb_cycle%HISTORY] = counter[c];
      if (!rst_n) begin
        counter[c] <= '0;
      end else if (count_clear[c]) begin
        clear_pulses[c]++;
        last_clear_cycle[c] = tb_cycle;
        counter[c] <= '0;
      end else if (count_increment && counter[c] != '1) begin
        counter[c] <= counter[c] + 1'b1;
      end
    end
  end

  // Offer reads and return the job end after the last beat
  always @(negedge clk) begin
    end_valid <= 1'b0;
    if (!rst_n) begin
      job_ready  <= 1'b0;
      creq_valid <= 1'b0;
      hot_offer_valid = 0;
    end else begin
      job_ready <= ($urandom_range(99) < hot_ready_pct);
      if (current != null && reads.size() > 0 && (offer_pending || ($urandom_range(
              99
          ) < hot_creq_pct))) begin
        creq_valid <= 1'b1;
        creq <= reads[0];
        offer_pending = 1;
        hot_offer_valid = 1;
        hot_offer = reads[0];
      end else begin
        creq_valid <= 1'b0;
        hot_offer_valid = 0;
      end

      if (current != null && reads.size() == 0 && reads_left == 0) begin
        if (!end_planned) begin
          end_at = tb_cycle + u64_t'($urandom_range(hot_end_max, hot_end_min));
          end_planned = 1;
        end else if (tb_cycle >= end_at) begin
          hotend_t e;
          check(hot_reads_taken == hot_reads_seen, $sformatf(
                "job %0d: fill engine saw %0d reads taken, the issuer %0d",
                current.id,
                hot_reads_taken,
                hot_reads_seen
                ));
          e = random_end(current_job);
          current.cq_errs = e.errs;
          current.cq_first_err = e.first_err;
          current.cq_first_sample = e.first_entry;
          current.cq_first_feature = '0;
          current.cq_poisoned = 32'(e.failed);
          current.cq_end_stamp = cycle;
          current.cq_end_open = 0;
          last_end_stamp = cycle;
          cq_q.push_back(current);
          ended_count++;
          barrier_in_flight = 0;
          hot_running = 0;
          current = null;
          end_planned = 0;
          end_valid <= 1'b1;
          end_token <= e;
        end
      end
    end
  end

  // A rejected pin or unpin job completes once every earlier job has
  always @(posedge clk) begin
    if (rst_n && bar_reject_q.size() > 0 && ended_count == bar_reject_q[0].ordinal) begin
      job_c j;
      j = bar_reject_q.pop_front();
      j.cq_errs = CQ_ERR_KINDS'(err_bit(ERR_DESC_INVALID));
      j.cq_first_err = CQ_ERR_W'(ERR_DESC_INVALID);
      j.cq_first_sample = '0;
      j.cq_first_feature = '0;
      j.cq_poisoned = '0;
      j.cq_end_stamp = last_end_stamp;
      j.cq_end_open = 1;
      cq_q.push_back(j);
      ended_count++;
      barrier_in_flight = 0;
      cov_bar_rejected++;
    end
  end

endmodule
