// Control read responder, issuer stand-in and fetch monitor

module tb_cmd_creq
  import fsh_pkg::*;
  import tb_cmd_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   creq_valid,
    output logic   creq_ready,
    input  creq_t  creq,
    output logic   resp_valid,
    output cresp_t resp,

    // Address handshakes on port 0
    output logic                  ar_valid,
    output logic [CTRL_TAG_W-1:0] ar_tag
);

  typedef struct {
    logic [CTRL_TAG_W-1:0] tag;
    int                    beats;
    int                    sent;
    u64_t                  ready_at;
    logic [511:0]          data[CTRL_MAX_BEATS];
    bit                    err[CTRL_MAX_BEATS];
    bit                    table_read;
  } req_s;

  req_s reqs[$];
  req_s ar_wait[$];
  job_c ar_job[$];
  int table_busy;

  always @(posedge clk) begin
    ar_valid <= 1'b0;
    if (!rst_n) begin
      reqs.delete();
      ar_wait.delete();
      ar_job.delete();
    end

    // Accept the oldest waiting address and report it in the next cycle
    if (rst_n && (ar_wait.size() > 0) && ($urandom_range(99) < ar_ready_pct)) begin
      req_s r;
      job_c job;
      r = ar_wait.pop_front();
      job = ar_job.pop_front();
      r.ready_at = tb_cycle + u64_t'($urandom_range(resp_max_lat, resp_min_lat));
      reqs.push_back(r);
      if (job != null) job.start_stamp = tb_cycle;
      ar_valid <= 1'b1;
      ar_tag   <= r.tag;
    end

    // Accept a request and check it against the ring and the table arrays
    if (rst_n && creq_valid && creq_ready) begin
      job_c desc_job;
      req_s r;
      u64_t line;
      line = u64_t'(creq.addr) >> 6;
      check(creq.addr[5:0] == 0, $sformatf("control read %h not 64-byte aligned", creq.addr));
      check(int'(creq.len) < CTRL_MAX_BEATS, $sformatf(
            "control read of %0d beats", int'(creq.len) + 1));
      check((line % 64) + u64_t'(creq.len) < 64, $sformatf(
            "control read %h of %0d beats crosses 4 KB", creq.addr, int'(creq.len) + 1));
      r.tag = creq.tag;
      r.table_read = !hot_running &&
          !((line >= ring_first_line) && (line < ring_first_line + u64_t'(ring_lines)));
      r.beats = int'(creq.len) + 1;
      r.sent = 0;
      for (int b = 0; b < r.beats && b < CTRL_MAX_BEATS; b++) begin
        u64_t l;
        l = line + u64_t'(b);
        r.data[b] = mem.exists(l) ? mem[l] : '0;
        r.err[b] = mem_err.exists(l);
      end
      table_busy = 0;
      foreach (reqs[i]) if (reqs[i].table_read) table_busy++;
      foreach (ar_wait[i]) if (ar_wait[i].table_read) table_busy++;
      desc_job = null;

      if (hot_running) begin
        // Fill engine read passed through unchanged
        hot_reads_seen++;
        check(hot_offer_valid && (creq == hot_offer), $sformatf(
              "control read %h tag %0d len %0d while a pin job runs is not the fill engine's",
              creq.addr,
              creq.tag,
              creq.len
              ));
      end else if ((line >= ring_first_line) && (line < ring_first_line + u64_t'(ring_lines))) begin
        // Descriptor read
        job_c job;
        if (table_busy > 0) cov_desc_overlap++;
        check(creq.len == 0, $sformatf("descriptor read of %0d beats", int'(creq.len) + 1));
        check(!barrier_in_flight, $sformatf(
              "descriptor read %h while a pin or unpin job is in flight", creq.addr));
        check(!backward_in_flight, $sformatf(
              "descriptor read %h while a backward job is in flight", creq.addr));
        if (fetch_q.size() == 0) begin
          fail($sformatf("descriptor read %h with no job in the ring", creq.addr));
        end else begin
          job = fetch_q.pop_front();
          check(job.desc_line == line, $sformatf(
                "descriptor read %h, expected ring entry %0d at %h",
                creq.addr,
                job.ring_index,
                job.desc_line << 6
                ));
          desc_job = job;
          job.slot = fetched_count % MAX_JOBS;
          job.ordinal = fetched_count;
          job.fetched = 1;
          if (job.barrier) begin
            if (fetched_count > ended_count) cov_bar_behind++;
            barrier_in_flight = 1;
            if (job.rejected) bar_reject_q.push_back(job);
            else hot_q.push_back(job);
          end else begin
            ow_q.push_back(job);
            if (!job.rejected) idx_q.push_back(job);
            if (job.backward) begin
              if (fetched_count > ended_count) cov_bw_behind++;
              backward_in_flight = 1;
              if (!job.rejected) grad_q.push_back(job);
            end
          end
          fetched_count++;
          check(fetched_count - ended_count <= MAX_JOBS, $sformatf(
                "%0d jobs in flight", fetched_count - ended_count));
          check(fetched_count - popped_count <= CQ_DEPTH, $sformatf(
                "%0d jobs started with %0d popped, completion queue overbooked",
                fetched_count,
                popped_count
                ));
          if (fetched_count - ended_count > max_in_flight)
            max_in_flight = fetched_count - ended_count;
        end
      end else begin
        // Table array read
        if (r.beats == CTRL_MAX_BEATS) cov_full_burst++;
        if (((line + u64_t'(r.beats)) % 64 == 0) && tbl_owner.exists(
                line + u64_t'(r.beats)
            ) && tbl_owner.exists(
                line
            ) && (tbl_owner[line+u64_t'(r.beats)] == tbl_owner[line]))
          cov_split++;
        for (int b = 0; b < r.beats; b++) begin
          u64_t l;
          l = line + u64_t'(b);
          if (!tbl_owner.exists(l)) begin
            fail($sformatf("control read of line %h outside every valid table array", l << 6));
          end else begin
            job_c owner;
            owner = jobs_by_id[tbl_owner[l]];
            if (owner.backward) begin
              check(ended_count == owner.ordinal && tb_cycle >= last_ow_end_cycle + 2, $sformatf(
                    "backward job %0d table line %h read with %0d jobs in flight",
                    owner.id,
                    l << 6,
                    fetched_count - ended_count
                    ));
            end
            tbl_reads[l] = tbl_reads.exists(l) ? tbl_reads[l] + 1 : 1;
            check(tbl_reads[l] == 1, $sformatf("table line %h read %0d times", l << 6, tbl_reads[l]
                  ));
          end
        end
      end
      ar_wait.push_back(r);
      ar_job.push_back(desc_job);
    end
  end

  // Return one beat per cycle, interleaving tags, in order within a tag
  always @(negedge clk) begin
    resp_valid <= 1'b0;
    resp <= cresp_t'(0);
    if (!rst_n) begin
      creq_ready <= 1'b0;
    end else begin
      int eligible[$];
      eligible.delete();
      creq_ready <= ($urandom_range(99) < creq_ready_pct);
      foreach (reqs[i]) begin
        bit older_same_tag;
        older_same_tag = 0;
        for (int j = 0; j < i; j++) if (reqs[j].tag == reqs[i].tag) older_same_tag = 1;
        if (!older_same_tag && (reqs[i].ready_at <= tb_cycle)) eligible.push_back(i);
      end
      if ((eligible.size() > 0) && ($urandom_range(99) >= resp_gap_pct)) begin
        int i;
        int b;
        cresp_t beat;
        i = eligible[$urandom_range(eligible.size()-1)];
        b = reqs[i].sent;
        beat.requester = CREQ_CMD;
        beat.tag = reqs[i].tag;
        beat.data = '0;
        beat.data[511:0] = reqs[i].data[b];
        beat.err = reqs[i].err[b];
        beat.last = (b == reqs[i].beats - 1);
        resp_valid <= 1'b1;
        resp <= beat;
        reqs[i].sent++;
        if (reqs[i].sent == reqs[i].beats) reqs.delete(i);
      end else if ($urandom_range(99) < resp_noise_pct) begin
        // Beats of the other requesters pass by
        cresp_t beat;
        cov_noise++;
        beat.requester = CTRL_REQ_W'($urandom_range(CTRL_REQS - 1, 1));
        beat.tag = CTRL_TAG_W'($urandom);
        beat.data = noise_line();
        beat.err = 1'($urandom);
        beat.last = 1'($urandom);
        resp_valid <= 1'b1;
        resp <= beat;
      end
    end
  end

endmodule
