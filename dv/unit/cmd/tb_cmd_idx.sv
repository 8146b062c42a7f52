// Index fetch stand-in

module tb_cmd_idx
  import fsh_pkg::*;
  import tb_cmd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 job_valid,
    output logic                 job_ready,
    input  job_t                 job,
    input  logic                 table_we,
    input  logic                 table_half,
    input  logic   [TABLE_W-1:0] table_index,
    input  table_t               table_entry,
    output logic   [        1:0] half_free
);

  localparam int ENTRIES = 1 << TABLE_W;

  table_t       tables         [2] [ENTRIES];
  bit           written        [2] [ENTRIES];
  logic   [1:0] half_free_q;
  u64_t         free_at        [2];
  u64_t         hold_until = 0;
  int           jobs_taken = 0;

  assign half_free = rst_n ? half_free_q : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_free_q <= 2'b11;
      hold_until = 0;
      foreach (written[h, i]) written[h][i] = 0;
    end else begin
      // Table RAM writes
      if (table_we) begin
        check(half_free_q[table_half], $sformatf(
              "table write to half %0d while it is not free", table_half));
        tables[table_half][table_index] = table_entry;
        cov_half[table_half]++;
        written[table_half][table_index] = 1;
      end

      // Job tokens
      if (job_valid && job_ready) begin
        job_c exp;
        jobs_taken++;
        if (idx_q.size() == 0) begin
          fail("index fetch job token with no accepted job expected");
        end else begin
          exp = idx_q.pop_front();
          exp.idx_taken = 1;
          check(job.job == JOB_W'(exp.slot), $sformatf(
                "index fetch job %0d in slot %0d, expected slot %0d", exp.id, job.job, exp.slot));
          check(!job.rejected && (job.err == ERR_NONE), $sformatf(
                "index fetch job %0d marked rejected", exp.id));
          check(token_diff(job, exp) == "", $sformatf(
                "index fetch job %0d token: %s differs", exp.id, token_diff(job, exp)));
          if (exp.backward) begin
            check(fetched_count - ended_count == 1, $sformatf(
                  "backward job %0d sent to the index fetch with %0d jobs in flight",
                  exp.id,
                  fetched_count - ended_count
                  ));
          end
          check(half_free_q[job.table_half], $sformatf(
                "job %0d handed over half %0d that is not free", exp.id, job.table_half));
          foreach (exp.entries[t]) begin
            check(written[job.table_half][t], $sformatf(
                  "job %0d table %0d not written before the job token", exp.id, t + 1));
            check(tables[job.table_half][t] == table_of(exp.entries[t]), $sformatf(
                  "job %0d table %0d entry differs", exp.id, t + 1));
          end
        end
        for (int i = 0; i < ENTRIES; i++) written[job.table_half][i] = 0;
        half_free_q[job.table_half] <= 1'b0;
        hold_until = tb_cycle + u64_t'($urandom_range(idx_hold_max, 0));
        free_at[job.table_half] = tb_cycle + u64_t'($urandom_range(idx_free_max, idx_free_min));
      end

      // Free halves after the job has run
      for (int h = 0; h < 2; h++) begin
        if (!half_free_q[h] && (tb_cycle >= free_at[h]) &&
            !(job_valid && job_ready && (job.table_half == 1'(h)))) begin
          half_free_q[h] <= 1'b1;
        end
      end
    end
  end

  always @(negedge clk) begin
    // Take the next job only after the current one has run for a while
    job_ready <= rst_n && (tb_cycle >= hold_until) && ($urandom_range(99) < idx_ready_pct);
  end

endmodule
