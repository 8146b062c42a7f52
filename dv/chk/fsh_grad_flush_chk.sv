// Gradient flush engine checker

module fsh_grad_flush_chk
  import fsh_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_start,
    input logic                    close_valid,
    input logic                    close_half,
    input logic    [GRAD_WORD_W:0] close_entries,
    input logic                    close_push_ready,
    input logic                    walk_push,
    input logic                    walk_push_ready,
    input logic    [          1:0] half_free,
    input logic                    list_rd_en,
    input logic                    list_rd_half,
    input logic                    acc_rd_en,
    input logic                    acc_rd_half,
    input logic                    row_rd_valid,
    input logic                    row_rd_ready,
    input drd_t                    row_rd,
    input logic                    grad_ow_beat_valid,
    input logic                    ow_grad_beat_ready,
    input gwbeat_t                 grad_ow_beat,
    input logic                    grad_ow_end_valid,
    input logic                    ow_grad_end_ready,
    input gend_t                   grad_ow_end,
    input logic                    write_en,
    input logic                    retire_en
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes hold until taken
  a_row_rd_hold :
  assert property (row_rd_valid && !row_rd_ready |=> row_rd_valid && $stable(row_rd))
  else $error("fsh_grad_flush_chk: row read changed while stalled");

  a_beat_hold :
  assert property (grad_ow_beat_valid && !ow_grad_beat_ready |=> grad_ow_beat_valid && $stable(
      grad_ow_beat
  ))
  else $error("fsh_grad_flush_chk: row beat changed while stalled");

  a_end_hold :
  assert property (grad_ow_end_valid && !ow_grad_end_ready |=> grad_ow_end_valid && $stable(
      grad_ow_end
  ))
  else $error("fsh_grad_flush_chk: job status changed while stalled");

  a_row_rd_tag :
  assert property (row_rd_valid |-> row_rd.tag[GRAD_TAG_ROW] && (row_rd.beats != '0) &&
      (row_rd.addr[BEAT_OFFSET_W-1:0] == '0))
  else
    $error(
        "fsh_grad_flush_chk: row read %h of %0d beats without the row tag",
        row_rd.addr,
        row_rd.beats
    );

  // Queues never refuse
  a_close_room :
  assert property (close_valid |-> close_push_ready)
  else $error("fsh_grad_flush_chk: group closed with two groups waiting");

  a_walk_room :
  assert property (walk_push |-> walk_push_ready)
  else $error("fsh_grad_flush_chk: entry read into a full queue");

  // A half handed back to collect is never read again
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_free_unread :
    assert property (half_free[h] |-> !(list_rd_en && (list_rd_half == 1'(h))) &&
        !(acc_rd_en && (acc_rd_half == 1'(h))))
    else $error("fsh_grad_flush_chk: half %0d read after it was freed", h);

    a_close_free :
    assert property (close_valid && (close_half == 1'(h)) && (close_entries != '0) |-> half_free[h])
    else $error("fsh_grad_flush_chk: half %0d closed while its last group is flushing", h);
  end : g_half

  // Every closed entry is written or dropped exactly once before the status
  logic [31:0] closed_q;
  logic [31:0] decided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q  <= '0;
      decided_q <= '0;
    end else if (job_start) begin
      closed_q  <= '0;
      decided_q <= '0;
    end else begin
      closed_q  <= closed_q + (close_valid ? 32'(close_entries) : '0);
      decided_q <= decided_q + 32'(write_en) + 32'(retire_en);
    end
  end

  a_decided_bound :
  assert property (decided_q <= closed_q)
  else $error("fsh_grad_flush_chk: %0d rows decided of %0d entries", decided_q, closed_q);

  a_end_all_decided :
  assert property (grad_ow_end_valid |-> (decided_q == closed_q) && !grad_ow_beat_valid)
  else $error("fsh_grad_flush_chk: status with %0d of %0d rows decided", decided_q, closed_q);

endmodule

bind fsh_grad_flush fsh_grad_flush_chk u_fsh_grad_flush_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_start         (job_start),
    .close_valid       (close_valid),
    .close_half        (close_half),
    .close_entries     (close_entries),
    .close_push_ready  (close_push_ready),
    .walk_push         (list_valid_q[GRAD_LIST_RD_LAT]),
    .walk_push_ready   (walk_push_ready),
    .half_free         (half_free),
    .list_rd_en        (list_rd_en),
    .list_rd_half      (list_rd_half),
    .acc_rd_en         (acc_rd_en),
    .acc_rd_half       (acc_rd_half),
    .row_rd_valid      (row_rd_valid),
    .row_rd_ready      (row_rd_ready),
    .row_rd            (row_rd),
    .grad_ow_beat_valid(grad_ow_beat_valid),
    .ow_grad_beat_ready(ow_grad_beat_ready),
    .grad_ow_beat      (grad_ow_beat),
    .grad_ow_end_valid (grad_ow_end_valid),
    .ow_grad_end_ready (ow_grad_end_ready),
    .grad_ow_end       (grad_ow_end),
    .write_en          (write_en),
    .retire_en         (retire_en)
);
