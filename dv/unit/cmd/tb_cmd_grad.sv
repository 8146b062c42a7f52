// Gradient unit stand-in

module tb_cmd_grad
  import fsh_pkg::*;
  import tb_cmd_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 job_valid,
    output logic                                                 job_ready,
    input  job_t                                                 job,
    output logic         [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] count,
    input  logic         [GRAD_COUNTERS-1:0]                     count_clear,
    input  logic                                                 inject_arm,
    input  grad_inject_t                                         inject,
    output logic                                                 inject_done
);

  localparam int HISTORY = 64;

  // Counters with their values per cycle, for the register reads
  logic [GRAD_COUNTER_W-1:0] counter             [GRAD_COUNTERS];
  logic [GRAD_COUNTER_W-1:0] history             [GRAD_COUNTERS] [HISTORY];
  bit                        count_increment = 0;
  int                        clear_pulses        [GRAD_COUNTERS];
  u64_t                      last_clear_cycle    [GRAD_COUNTERS];
  bit                        done_pulse = 0;
  int                        jobs_taken = 0;

  always_comb begin
    for (int c = 0; c < GRAD_COUNTERS; c++) count[c] = counter[c];
  end

  assign inject_done = done_pulse;

  // Take backward jobs, each only when it is the one job in flight
  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      job_c exp;
      jobs_taken++;
      if (grad_q.size() == 0) begin
        fail("gradient unit job token with no accepted backward job expected");
      end else begin
        exp = grad_q.pop_front();
        exp.grad_taken = 1;
        check(job.job == JOB_W'(exp.slot), $sformatf(
              "gradient unit job %0d in slot %0d, expected slot %0d", exp.id, job.job, exp.slot));
        check(!job.rejected && (job.err == ERR_NONE), $sformatf(
              "gradient unit job %0d marked rejected", exp.id));
        check(token_diff(job, exp) == "", $sformatf(
              "gradient unit job %0d token: %s differs", exp.id, token_diff(job, exp)));
        check(fetched_count - ended_count == 1, $sformatf(
              "backward job %0d sent to the gradient unit with %0d jobs in flight",
              exp.id,
              fetched_count - ended_count
              ));
        cov_bw_jobs++;
      end
    end
  end

  always @(negedge clk) begin
    job_ready <= rst_n && ($urandom_range(99) < grad_ready_pct);
  end

  // Count at the clock edge, a clear wins over an increment. The history keeps
  // the value that a register read accepted in each cycle samples.
  always @(posedge clk) begin
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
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

endmodule
