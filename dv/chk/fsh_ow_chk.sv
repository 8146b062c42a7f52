// Output writer checker

module fsh_ow_chk
  import fsh_pkg::*;
#(
    parameter int W_DEPTH = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    cmd_ow_job_valid,
    input logic                                    ow_cmd_job_ready,
    input job_t                                    cmd_ow_job,
    input logic                                    flat_ow_sample_valid,
    input logic                                    ow_flat_sample_ready,
    input osample_t                                flat_ow_sample,
    input logic                                    ow_flat_rd_valid,
    input logic                                    flat_ow_rd_valid,
    input logic                                    ow_flat_free_valid,
    input logic                                    m_axi_wr_awvalid,
    input logic                                    m_axi_wr_wvalid,
    input logic                                    m_axi_wr_bvalid,
    input logic                                    m_axi_wr_bready,
    input logic     [                AXI_ID_W-1:0] m_axi_wr_bid,
    input logic                                    ow_cmd_end_valid,
    input jend_t                                   ow_cmd_end,
    input logic                                    ow_cmd_stray,
    input logic     [                   JOB_W-1:0] job_id_q,
    input logic                                    row_setup,
    input logic                                    rd_bf16_q,
    input logic     [$clog2(WR_OUTSTANDING+1)-1:0] aw_wait_q,
    input logic     [$clog2(WR_OUTSTANDING+1)-1:0] info_level,
    input logic     [       $clog2(W_DEPTH+1)-1:0] w_reserved_q,
    input logic     [       $clog2(W_DEPTH+1)-1:0] w_level,
    input logic                                    w_push_ready,
    input logic                                    burst_fire,
    input logic                                    page_cut,
    input logic                                    end_push,
    input logic                                    job_rejected_q,
    input logic                                    grad_ow_beat_valid,
    input logic                                    ow_grad_beat_ready,
    input gwbeat_t                                 grad_ow_beat,
    input logic                                    grad_ow_end_valid,
    input logic                                    ow_grad_end_ready,
    input gend_t                                   grad_ow_end,
    input logic                                    ow_grad_row_done,
    input logic                                    row_grad,
    input logic                                    grad_row_idle,
    input logic                                    grad_burst_valid,
    input logic     [                  ADDR_W-1:0] grad_burst_addr,
    input logic     [    $clog2(WR_BURST_MAX)-1:0] grad_burst_len,
    input logic                                    grad_w_valid
);

  localparam int INFLIGHT_W = $clog2(FLAT_RD_LAT + 2) + 1;

  // Skip the first edge, which can come before any reset edge in simulation
  // verilator lint_off PROCASSINIT
  bit edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) edge_seen <= 1'b1;

  // Shadow state: reads in flight, job order, sample numbers
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [JOB_W-1:0] job_order_q[$];
  logic [SAMPLE_W-1:0] next_sample_q;
  logic order_known;
  logic [JOB_W-1:0] order_head;

  always_comb begin
    order_known = job_order_q.size() != 0;
    order_head  = order_known ? job_order_q[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      next_sample_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(ow_flat_rd_valid) - INFLIGHT_W'(flat_ow_rd_valid);
      if (row_setup) begin
        next_sample_q <= '0;
      end else if (flat_ow_sample_valid && ow_flat_sample_ready) begin
        next_sample_q <= next_sample_q + SAMPLE_W'(1);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_order_q.delete();
    end else begin
      if (ow_cmd_end_valid && job_order_q.size() != 0) void'(job_order_q.pop_front());
      if (cmd_ow_job_valid && ow_cmd_job_ready) job_order_q.push_back(cmd_ow_job.job);
    end
  end

  // Quiet outputs during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |-> !ow_cmd_job_ready
      && !ow_flat_sample_ready && !ow_flat_rd_valid && !ow_flat_free_valid && !m_axi_wr_awvalid
      && !m_axi_wr_wvalid && !m_axi_wr_bready && !ow_cmd_end_valid && !ow_cmd_stray)
  else $error("fsh_ow_chk: valid or ready set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Inputs held until taken
  a_job_hold :
  assert property (cmd_ow_job_valid && !ow_cmd_job_ready |=> cmd_ow_job_valid && $stable(
      cmd_ow_job
  ))
  else $error("fsh_ow_chk: job token changed while stalled");

  a_sample_hold :
  assert property (flat_ow_sample_valid && !ow_flat_sample_ready |=> flat_ow_sample_valid
      && $stable(
      flat_ow_sample
  ))
  else $error("fsh_ow_chk: sample changed while stalled");

  // Samples of the current job, in order
  a_sample_order :
  assert property (flat_ow_sample_valid && ow_flat_sample_ready |->
      flat_ow_sample.sample.meta.job == job_id_q
      && flat_ow_sample.sample.meta.sample == next_sample_q)
  else
    $error(
        "fsh_ow_chk: sample %0d of job slot %0d taken, expected sample %0d of slot %0d",
        flat_ow_sample.sample.meta.sample,
        flat_ow_sample.sample.meta.job,
        next_sample_q,
        job_id_q
    );

  // At most WR_OUTSTANDING bursts waiting, each with its response record
  a_outstanding :
  assert property (aw_wait_q <= ($clog2(
      WR_OUTSTANDING + 1
  ))'(WR_OUTSTANDING) && aw_wait_q <= info_level)
  else $error("fsh_ow_chk: %0d bursts waiting with %0d response records", aw_wait_q, info_level);

  // Every read has a reserved place in the W buffer
  a_w_credit :
  assert property (32'(w_reserved_q) == 32'(w_level) + 32'(inflight_q) + 32'(ow_flat_rd_valid)
      && w_reserved_q <= ($clog2(
      W_DEPTH + 1
  ))'(W_DEPTH))
  else
    $error(
        "fsh_ow_chk: %0d places reserved, %0d beats buffered, %0d in flight",
        w_reserved_q,
        w_level,
        inflight_q
    );

  a_w_room :
  assert property (flat_ow_rd_valid |-> w_push_ready)
  else $error("fsh_ow_chk: read response with the W buffer full");

  // Read port timing of the flatten unit
  a_rd_bf16_gap :
  assert property (ow_flat_rd_valid && rd_bf16_q |=> !ow_flat_rd_valid)
  else $error("fsh_ow_chk: read in the cycle after a BF16 read");

  a_rd_response :
  assert property (flat_ow_rd_valid |-> $past(ow_flat_rd_valid, FLAT_RD_LAT))
  else $error("fsh_ow_chk: read response with no request FLAT_RD_LAT cycles before");

  // Job ends in the order of the job tokens
  a_end_order :
  assert property (ow_cmd_end_valid |-> order_known && ow_cmd_end.job == order_head)
  else $error("fsh_ow_chk: end of job slot %0d out of order", ow_cmd_end.job);

  // Responses with nothing waiting are dropped and flagged
  a_stray :
  assert property (ow_cmd_stray == $past(
      m_axi_wr_bvalid && m_axi_wr_bready && (m_axi_wr_bid != '0 || aw_wait_q == '0)
  ))
  else $error("fsh_ow_chk: stray flag does not match the response");

  // Backward rows: inputs held, whole rows, status after the last row
  a_grad_beat_hold :
  assert property (grad_ow_beat_valid && !ow_grad_beat_ready |=> grad_ow_beat_valid && $stable(
      grad_ow_beat
  ))
  else $error("fsh_ow_chk: row beat changed while stalled");

  a_grad_end_hold :
  assert property (grad_ow_end_valid && !ow_grad_end_ready |=> grad_ow_end_valid && $stable(
      grad_ow_end
  ))
  else $error("fsh_ow_chk: backward job status changed while stalled");

  a_grad_end_after_rows :
  assert property (grad_ow_end_valid |-> !grad_ow_beat_valid)
  else $error("fsh_ow_chk: backward job status offered beside a row beat");

  a_grad_first :
  assert property (grad_ow_beat_valid && ow_grad_beat_ready |->
      grad_ow_beat.first == grad_row_idle &&
      (!grad_ow_beat.first || (grad_ow_beat.beats != '0 &&
       int'(grad_ow_beat.beats) <= WR_BURST_MAX && grad_ow_beat.addr[BEAT_OFFSET_W-1:0] == '0)))
  else $error("fsh_ow_chk: row beat out of place, or a row of %0d beats", grad_ow_beat.beats);

  a_grad_only_backward :
  assert property ((ow_grad_beat_ready || ow_grad_end_ready) |-> row_grad)
  else $error("fsh_ow_chk: row beats taken outside a backward job");

  // A row burst stays within 16 beats and its 4 KB page
  a_grad_burst :
  assert property (grad_burst_valid |->
      int'(grad_burst_addr[11:BEAT_OFFSET_W]) + int'(grad_burst_len) < PAGE_BEATS &&
      grad_burst_addr[BEAT_OFFSET_W-1:0] == '0)
  else
    $error(
        "fsh_ow_chk: row burst at %012h of %0d beats crosses 4 KB",
        grad_burst_addr,
        int'(grad_burst_len) + 1
    );

  // The W buffer takes beats from one source at a time
  a_grad_w_alone :
  assert property (grad_w_valid |-> !flat_ow_rd_valid && w_push_ready)
  else $error("fsh_ow_chk: row beat pushed beside a flatten read, or into a full W buffer");

  // Rows are answered no more often than they were taken
  int grad_rows_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_rows_open_q <= 0;
    end else begin
      grad_rows_open_q <= grad_rows_open_q +
          int'(grad_ow_beat_valid && ow_grad_beat_ready && grad_ow_beat.first) -
          int'(ow_grad_row_done);
    end
  end

  a_grad_row_done :
  assert property (ow_grad_row_done |-> grad_rows_open_q > 0)
  else $error("fsh_ow_chk: row answered with no row open");

  // Cover points
  // A row's first burst is cut short only at a page end
  c_ow_grad_split :
  cover property (grad_burst_valid && grad_row_idle &&
      int'(grad_ow_beat.beats) > int'(grad_burst_len) + 1);

  c_ow_grad_end :
  cover property (grad_ow_end_valid && ow_grad_end_ready);

  c_ow_page_split :
  cover property (burst_fire && page_cut);

  c_ow_b_wait_max :
  cover property (int'(aw_wait_q) == WR_OUTSTANDING);

  c_ow_reject_behind_b :
  cover property (end_push && job_rejected_q && aw_wait_q != '0);

  c_ow_stray :
  cover property (ow_cmd_stray);

endmodule

bind fsh_ow fsh_ow_chk #(
    .W_DEPTH(W_DEPTH)
) u_fsh_ow_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_ow_job_valid    (cmd_ow_job_valid),
    .ow_cmd_job_ready    (ow_cmd_job_ready),
    .cmd_ow_job          (cmd_ow_job),
    .flat_ow_sample_valid(flat_ow_sample_valid),
    .ow_flat_sample_ready(ow_flat_sample_ready),
    .flat_ow_sample      (flat_ow_sample),
    .ow_flat_rd_valid    (ow_flat_rd_valid),
    .flat_ow_rd_valid    (flat_ow_rd_valid),
    .ow_flat_free_valid  (ow_flat_free_valid),
    .m_axi_wr_awvalid    (m_axi_wr_awvalid),
    .m_axi_wr_wvalid     (m_axi_wr_wvalid),
    .m_axi_wr_bvalid     (m_axi_wr_bvalid),
    .m_axi_wr_bready     (m_axi_wr_bready),
    .m_axi_wr_bid        (m_axi_wr_bid),
    .ow_cmd_end_valid    (ow_cmd_end_valid),
    .ow_cmd_end          (ow_cmd_end),
    .ow_cmd_stray        (ow_cmd_stray),
    .job_id_q            (job_id_q),
    .row_setup           (row_state_q == ROW_SETUP),
    .rd_bf16_q           (rd_bf16_q),
    .aw_wait_q           (aw_wait_q),
    .info_level          (info_level),
    .w_reserved_q        (w_reserved_q),
    .w_level             (w_level),
    .w_push_ready        (w_push_ready),
    .burst_fire          (burst_fire),
    .page_cut            (int'(page_left) < WR_BURST_MAX && int'(page_left) < int'(burst_left_q)),
    .end_push            (end_push),
    .job_rejected_q      (job_rejected_q),
    .grad_ow_beat_valid  (grad_ow_beat_valid),
    .ow_grad_beat_ready  (ow_grad_beat_ready),
    .grad_ow_beat        (grad_ow_beat),
    .grad_ow_end_valid   (grad_ow_end_valid),
    .ow_grad_end_ready   (ow_grad_end_ready),
    .grad_ow_end         (grad_ow_end),
    .ow_grad_row_done    (ow_grad_row_done),
    .row_grad            (row_state_q == ROW_GRAD),
    .grad_row_idle       (grad_row_idle),
    .grad_burst_valid    (grad_burst_valid),
    .grad_burst_addr     (grad_burst_addr),
    .grad_burst_len      (grad_burst_len),
    .grad_w_valid        (grad_w_valid)
);
