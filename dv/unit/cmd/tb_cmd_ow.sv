// Output writer stand-in

module tb_cmd_ow
  import fsh_pkg::*;
  import tb_cmd_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                job_valid,
    output logic                job_ready,
    input  job_t                job,
    output logic                end_valid,
    output jend_t               end_token,
    input  logic  [STAMP_W-1:0] cycle
);

  job_c running[$];
  bit end_last_cycle = 0;
  u64_t end_at[$];
  u64_t last_end_at = 0;

  // Take job tokens in ring order
  always @(posedge clk) begin
    if (!rst_n) begin
      running.delete();
      end_at.delete();
      last_end_at = 0;
    end else if (job_valid && job_ready) begin
      job_c exp;
      u64_t at;
      if (ow_q.size() == 0) begin
        fail("output writer job token with no job expected");
      end else begin
        exp = ow_q.pop_front();
        check(job.job == JOB_W'(exp.slot), $sformatf(
              "output writer job %0d in slot %0d, expected slot %0d", exp.id, job.job, exp.slot));
        check(job.rejected == exp.rejected, $sformatf(
              "job %0d rejected %0d, expected %0d", exp.id, job.rejected, exp.rejected));
        check(job.err == exp.err, $sformatf(
              "job %0d error %0d, expected %0d", exp.id, job.err, exp.err));
        if (!exp.rejected) begin
          check(token_diff(job, exp) == "", $sformatf(
                "output writer job %0d token: %s differs", exp.id, token_diff(job, exp)));

          // Every table line of an accepted job was read once
          foreach (exp.entries[t]) begin
            u64_t l;
            l = u64_t'(exp.desc.table_addr >> 6) + u64_t'(t);
            check(tbl_reads.exists(l) && tbl_reads[l] == 1, $sformatf(
                  "job %0d table %0d not read exactly once", exp.id, t + 1));
          end
        end
        at = tb_cycle + u64_t'($urandom_range(ow_end_max, ow_end_min));
        if (at < last_end_at) at = last_end_at;
        last_end_at = at;
        running.push_back(exp);
        end_at.push_back(at);
      end
    end
  end

  // An accepted backward job ends only after the index fetch and the gradient unit took it
  function automatic bit end_allowed(job_c j);
    return !j.backward || j.rejected || (j.idx_taken && j.grad_taken);
  endfunction

  // Return job ends in order
  always @(negedge clk) begin
    end_last_cycle = end_valid;
    end_valid <= 1'b0;
    if (!rst_n) begin
      job_ready <= 1'b0;
    end else begin
      job_ready <= ($urandom_range(99) < ow_ready_pct);
      if ((running.size() > 0) && (end_at[0] <= tb_cycle) && end_allowed(running[0])) begin
        job_c  exp;
        jend_t e;
        exp = running.pop_front();
        void'(end_at.pop_front());
        e.job = JOB_W'(exp.slot);
        if (exp.rejected) begin
          e.errs = err_bit(exp.err);
          e.first_err = exp.err;
          e.first_sample = '0;
          e.first_feature = '0;
          e.poisoned = '0;
        end else begin
          e.first_err = err_e'($urandom_range(7, 0));
          e.errs = ERR_KINDS'($urandom) | err_bit(e.first_err);
          if (e.first_err == ERR_NONE) e.errs = '0;
          e.first_sample = SAMPLE_W'($urandom);
          e.first_feature = FEAT_W'($urandom);
          e.poisoned = $urandom_range(3) == 0 ? '0 : $urandom;
        end
        e.end_stamp = cycle;
        exp.cq_errs = CQ_ERR_KINDS'(e.errs);
        exp.cq_first_err = CQ_ERR_W'(e.first_err);
        exp.cq_first_sample = e.first_sample;
        exp.cq_first_feature = e.first_feature;
        exp.cq_poisoned = e.poisoned;
        exp.cq_end_stamp = e.end_stamp;
        exp.cq_end_open = 0;
        last_end_stamp = e.end_stamp;
        last_ow_end_cycle = tb_cycle;
        cq_q.push_back(exp);
        ended_count++;
        if (exp.backward) backward_in_flight = 0;
        if (end_last_cycle) cov_end_back_to_back++;
        end_valid <= 1'b1;
        end_token <= e;
      end
    end
  end

endmodule
