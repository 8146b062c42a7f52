// Hot-row cache fill engine checker

module fsh_hot_fill_chk
  import fsh_pkg::*;
#(
    parameter int HOT_BEATS = DEFAULT_HOT_BEATS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_valid,
    input logic                   job_ready,
    input logic                   active,
    input logic                   end_valid,
    input logic                   creq_valid,
    input logic                   creq_ready,
    input creq_t                  creq,
    input logic                   resp_take,
    input logic  [CTRL_TAG_W-1:0] resp_tag,
    input logic                   resp_last,
    input logic                   tag_rd_en,
    input logic                   tag_wr_en,
    input logic                   side_wr_en,
    input logic                   alloc_en,
    input logic                   unpin_en,
    input logic                   clear_all,
    input logic                   data_wr_en,
    input logic  [HOT_BEAT_W-1:0] data_wr_beat,
    input logic  [  HOT_BEAT_W:0] fill
);

  localparam int TAGS = 2 ** CTRL_TAG_W;
  localparam int PAGE_LINES = 4096 / BEAT_BYTES;
  localparam int PAGE_LINE_W = $clog2(PAGE_LINES);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Track outstanding tags from the interface alone
  logic [TAGS-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (creq_valid && creq_ready && (creq.tag == CTRL_TAG_W'(t))) begin
          outstanding_q[t] <= 1'b1;
        end else if (resp_take && resp_last && (resp_tag == CTRL_TAG_W'(t))) begin
          outstanding_q[t] <= 1'b0;
        end
      end
    end
  end

  // Fill pointer
  a_fill_max :
  assert property (int'(fill) <= HOT_BEATS)
  else $error("fsh_hot_fill_chk: fill %0d past %0d beats", fill, HOT_BEATS);

  a_fill_even :
  assert property (!fill[0])
  else $error("fsh_hot_fill_chk: odd fill %0d", fill);

  // Control reads
  a_tag_reissued :
  assert property (creq_valid && creq_ready |-> !outstanding_q[creq.tag])
  else $error("fsh_hot_fill_chk: tag %0d issued while outstanding", creq.tag);

  a_resp_outstanding :
  assert property (resp_take |-> outstanding_q[resp_tag])
  else $error("fsh_hot_fill_chk: beat for tag %0d with no read outstanding", resp_tag);

  a_creq_stable :
  assert property (creq_valid && !creq_ready |=> creq_valid && $stable(creq))
  else $error("fsh_hot_fill_chk: control read changed before it was taken");

  a_creq_shape :
  assert property (creq_valid |-> (creq.len < AXI_LEN_W'(CTRL_MAX_BEATS)) &&
      (creq.addr[BEAT_OFFSET_W-1:0] == '0) &&
      (int'(creq.addr[BEAT_OFFSET_W+:PAGE_LINE_W]) + int'(creq.len) < PAGE_LINES))
  else $error("fsh_hot_fill_chk: control read at %h of %0d beats", creq.addr, creq.len + 1);

  // Job boundaries
  a_job_while_idle :
  assert property (job_valid && job_ready |-> !active)
  else $error("fsh_hot_fill_chk: job accepted while one runs");

  a_end_drained :
  assert property (end_valid |-> active && (outstanding_q == '0))
  else $error("fsh_hot_fill_chk: job ended with reads %b outstanding", outstanding_q);

  a_updates_active :
  assert property (tag_rd_en || tag_wr_en || side_wr_en || alloc_en || unpin_en || clear_all ||
                   data_wr_en |-> active)
  else $error("fsh_hot_fill_chk: cache update outside a job");

  // Single-port tag and side RAMs
  a_tag_read_alone :
  assert property (tag_rd_en |-> !tag_wr_en && !side_wr_en)
  else $error("fsh_hot_fill_chk: tag read in a cycle with a tag or side write");

  // Data writes stay below the fill pointer
  a_data_below_fill :
  assert property (data_wr_en |-> int'(data_wr_beat) < int'(fill))
  else $error("fsh_hot_fill_chk: beat %0d written at or past fill %0d", data_wr_beat, fill);

endmodule

bind fsh_hot_fill fsh_hot_fill_chk #(
    .HOT_BEATS(HOT_BEATS)
) u_fsh_hot_fill_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_valid),
    .job_ready   (job_ready),
    .active      (active),
    .end_valid   (end_valid),
    .creq_valid  (creq_valid),
    .creq_ready  (creq_ready),
    .creq        (creq),
    .resp_take   (resp_take),
    .resp_tag    (resp.tag),
    .resp_last   (resp.last),
    .tag_rd_en   (tag_rd_en),
    .tag_wr_en   (tag_wr_en),
    .side_wr_en  (side_wr_en),
    .alloc_en    (alloc_en),
    .unpin_en    (unpin_en),
    .clear_all   (clear_all),
    .data_wr_en  (data_wr_en),
    .data_wr_beat(data_wr_beat),
    .fill        (fill)
);
