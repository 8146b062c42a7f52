// Offset fetch

module fsh_idx_off
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs in order
    input  logic               job_valid,
    output logic               job_ready,
    input  logic   [JOB_W-1:0] job_slot,
    input  jinfo_t             job_info [MAX_JOBS],

    // Table RAM write
    input logic               table_we,
    input logic               table_half,
    input logic [TABLE_W-1:0] table_index,
    input logic [ ADDR_W-1:0] table_offset_addr,

    // Control reads
    output logic   creq_valid,
    input  logic   creq_ready,
    output creq_t  creq,
    input  logic   resp_valid,
    input  cresp_t resp,

    // Sample blocks
    output logic  blk_valid,
    input  logic  blk_ready,
    output oblk_t blk,

    // Offset ring
    output logic [OFF_RING_DEPTH-1:0] ring_valid,
    output logic [OFF_RING_DEPTH-1:0] ring_err,
    input  logic                      ring_rd_en,
    input  logic [    OFF_RING_W-1:0] ring_rd_slot,
    input  logic                      ring_head_rd_en,
    input  logic [    OFF_RING_W-1:0] ring_head_slot,
    output logic [    AXI_DATA_W-1:0] ring_rd_data,
    output logic [  LIST_ENTRY_W-1:0] ring_head_data,
    input  logic [               1:0] ring_retire_valid,
    input  logic [    OFF_RING_W-1:0] ring_retire_slot [2],
    input  logic [    OFF_FREE_W-1:0] ring_free_count
);

  localparam int TABLE_RAM_DEPTH = 2 * (2 ** TABLE_W);
  localparam int TABLE_RAM_W = TABLE_W + 1;
  localparam int CREQ_FIFO_DEPTH = 4;
  localparam int CREQ_LEVEL_W = $clog2(CREQ_FIFO_DEPTH + 1);
  localparam int BLK_FIFO_DEPTH = 32;
  localparam int TAG_W = CTRL_TAG_W;

  typedef enum logic [1:0] {
    OFF_IDLE  = 2'd0,
    OFF_ALLOC = 2'd1,
    OFF_ISSUE = 2'd2
  } off_state_e;

  // Job and block walk
  off_state_e                    off_state_q;
  logic       [       JOB_W-1:0] off_job_q;
  logic       [      FEAT_W-1:0] off_tables_q;
  logic       [      FEAT_W-1:0] off_width_q;
  logic                          off_backward_q;
  logic       [     TABLE_W-1:0] off_first_table_q;
  logic                          off_wide_q;
  logic                          off_half_q;
  logic       [    SAMPLE_W-1:0] off_batch_q;
  logic       [     BLOCK_W-1:0] off_blocks_q;
  logic       [     BLOCK_W-1:0] off_sblocks_q;
  logic       [     BLOCK_W-1:0] off_block_q;
  logic       [      FEAT_W-1:0] off_table_q;
  logic       [  OFF_RING_W-1:0] off_base_q;
  logic       [  OFF_RING_W-1:0] off_alloc_ptr_q;
  logic       [  OFF_FREE_W-1:0] off_free_q;
  logic       [  OFF_FREE_W-1:0] off_free_d;

  // Tags
  logic       [   CTRL_TAGS-1:0] off_tag_busy_q;
  logic       [  OFF_RING_W-1:0] off_tag_slot_q      [CTRL_TAGS];
  logic       [       TAG_W-1:0] off_tag_pick;
  logic                          off_tag_free;

  // Issue pipeline
  logic                          off_issue_q1;
  logic       [       TAG_W-1:0] off_issue_tag_q1;
  logic       [     BLOCK_W-1:0] off_issue_block_q1;
  logic       [      ADDR_W-1:0] off_table_addr;
  creq_t                         off_creq_push;
  logic                          off_creq_push_ready;
  logic       [CREQ_LEVEL_W-1:0] off_creq_level;

  // Block descriptors
  oblk_t                         off_blk_push;
  logic                          off_blk_push_ready;

  logic                          job_start;
  logic       [     BLOCK_W-1:0] start_blocks;
  logic       [     BLOCK_W-1:0] start_sblocks;
  logic                          block_has_samples;
  logic                          alloc_fire;
  logic                          issue_fire;
  logic                          issue_last_table;
  logic                          issue_last_block;
  logic                          table_last_block;
  logic                          job_last_table;
  logic                          creq_credit;
  logic       [    SAMPLE_W-1:0] block_first_sample;
  logic       [    SAMPLE_W-1:0] block_rest;
  logic                          resp_mine;
  logic       [  OFF_RING_W-1:0] resp_slot;
  jinfo_t                        start_info;

  // Start a job
  assign start_info = job_info[job_slot];
  assign job_start  = (off_state_q == OFF_IDLE) & job_valid;
  assign job_ready  = job_start;

  // Beat blocks are floor(B/K) + 1 and sample blocks ceil(B/K), K offsets a beat
  always_comb begin
    if (start_info.idx64) begin
      start_blocks  = BLOCK_W'(start_info.batch >> 3) + BLOCK_W'(1);
      start_sblocks = BLOCK_W'((17'(start_info.batch) + 17'd7) >> 3);
    end else begin
      start_blocks  = BLOCK_W'(start_info.batch >> 4) + BLOCK_W'(1);
      start_sblocks = BLOCK_W'((17'(start_info.batch) + 17'd15) >> 4);
    end
  end

  // Describe the sample block of this beat block. A backward job walks its
  // tables one after the other, each as a job of one table.
  assign block_has_samples = (off_block_q < off_sblocks_q);
  assign table_last_block = (off_block_q + BLOCK_W'(1) == off_sblocks_q);
  assign job_last_table = ~off_backward_q | (FEAT_W'(off_first_table_q) + FEAT_W'(1) == off_tables_q);
  assign block_first_sample = off_wide_q ? SAMPLE_W'({off_block_q, 3'b000}) :
      SAMPLE_W'({off_block_q, 4'b0000});
  assign block_rest = off_batch_q - block_first_sample;

  always_comb begin
    off_blk_push.job     = off_job_q;
    off_blk_push.feature = off_backward_q ? FEAT_W'(off_first_table_q) + FEAT_W'(1) : '0;
    off_blk_push.block   = off_block_q;
    off_blk_push.base    = off_alloc_ptr_q;
    if (off_wide_q) begin
      off_blk_push.samples = (block_rest >= SAMPLE_W'(8)) ? BLOCK_SAMPLES_W'(8) :
          BLOCK_SAMPLES_W'(block_rest);
      off_blk_push.straddle = (block_rest >= SAMPLE_W'(8));
    end else begin
      off_blk_push.samples = (block_rest >= SAMPLE_W'(16)) ? BLOCK_SAMPLES_W'(16) :
          BLOCK_SAMPLES_W'(block_rest);
      off_blk_push.straddle = (block_rest >= SAMPLE_W'(16));
    end
    off_blk_push.last = table_last_block & job_last_table;
    off_blk_push.next_extra = table_last_block & (off_blocks_q != off_sblocks_q);
  end

  // Reserve a block of ring entries, one for every table of the block
  assign alloc_fire = (off_state_q == OFF_ALLOC) &
      (off_free_q >= OFF_FREE_W'(off_width_q)) &
      (~block_has_samples | off_blk_push_ready);

  // Pick the lowest free tag
  always_comb begin
    off_tag_pick = '0;
    off_tag_free = 1'b0;
    for (int i = CTRL_TAGS - 1; i >= 0; i--) begin
      if (!off_tag_busy_q[i]) begin
        off_tag_pick = TAG_W'(i);
        off_tag_free = 1'b1;
      end
    end
  end

  // Issue one read a cycle while the request FIFO has room
  assign creq_credit = (off_creq_level + CREQ_LEVEL_W'(off_issue_q1)) <
      CREQ_LEVEL_W'(CREQ_FIFO_DEPTH);
  assign issue_fire = (off_state_q == OFF_ISSUE) & off_tag_free & creq_credit;
  assign issue_last_table = (off_table_q + FEAT_W'(1) == off_width_q);
  assign issue_last_block = (off_block_q + BLOCK_W'(1) == off_blocks_q);

  // Ring entries freed by the walker, always in ring order
  always_comb begin
    off_free_d = off_free_q + ring_free_count;
    if (alloc_fire) begin
      off_free_d = off_free_d - OFF_FREE_W'(off_width_q);
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_state_q     <= OFF_IDLE;
      off_alloc_ptr_q <= '0;
      off_free_q      <= OFF_FREE_W'(OFF_RING_DEPTH);
      off_issue_q1    <= 1'b0;
    end else begin
      off_free_q   <= off_free_d;
      off_issue_q1 <= issue_fire;
      case (off_state_q)
        OFF_IDLE: begin
          if (job_start) begin
            off_state_q <= OFF_ALLOC;
          end
        end
        OFF_ALLOC: begin
          if (alloc_fire) begin
            off_state_q     <= OFF_ISSUE;
            off_alloc_ptr_q <= off_alloc_ptr_q + OFF_RING_W'(off_width_q);
          end
        end
        OFF_ISSUE: begin
          if (issue_fire && issue_last_table) begin
            off_state_q <= (issue_last_block && job_last_table) ? OFF_IDLE : OFF_ALLOC;
          end
        end
        default: begin
          off_state_q <= OFF_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      off_job_q         <= job_slot;
      off_tables_q      <= start_info.last_feature;
      off_width_q       <= start_info.backward ? FEAT_W'(1) : start_info.last_feature;
      off_backward_q    <= start_info.backward;
      off_first_table_q <= '0;
      off_wide_q        <= start_info.idx64;
      off_half_q        <= start_info.table_half;
      off_batch_q       <= start_info.batch;
      off_blocks_q      <= start_blocks;
      off_sblocks_q     <= start_sblocks;
      off_block_q       <= '0;
    end
    if (alloc_fire) begin
      off_base_q  <= off_alloc_ptr_q;
      off_table_q <= '0;
    end
    if (issue_fire) begin
      off_table_q <= off_table_q + FEAT_W'(1);
      if (issue_last_table && issue_last_block) begin
        off_block_q       <= '0;
        off_first_table_q <= off_first_table_q + TABLE_W'(off_backward_q);
      end else if (issue_last_table) begin
        off_block_q <= off_block_q + BLOCK_W'(1);
      end
    end
  end

  // Offset address RAM
  fsh_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(TABLE_RAM_DEPTH)
  ) u_table_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (table_we),
      .wr_addr({table_half, table_index}),
      .wr_data(table_offset_addr),
      .rd_en  (issue_fire),
      .rd_addr(TABLE_RAM_W'({off_half_q, off_table_q[TABLE_W-1:0] | off_first_table_q})),
      .rd_data(off_table_addr)
  );

  // Form the read one cycle after the table RAM
  always_ff @(posedge clk) begin
    if (issue_fire) begin
      off_issue_tag_q1   <= off_tag_pick;
      off_issue_block_q1 <= off_block_q;
    end
  end

  always_comb begin
    off_creq_push.tag  = off_issue_tag_q1;
    off_creq_push.addr = off_table_addr + (ADDR_W'(off_issue_block_q1) << BEAT_OFFSET_W);
    off_creq_push.len  = '0;
  end

  fsh_fifo #(
      .WIDTH($bits(creq_t)),
      .DEPTH(CREQ_FIFO_DEPTH)
  ) u_creq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(off_issue_q1),
      .push_ready(off_creq_push_ready),
      .push_data (off_creq_push),
      .pop_valid (creq_valid),
      .pop_ready (creq_ready),
      .pop_data  (creq),
      .level     (off_creq_level)
  );

  fsh_fifo #(
      .WIDTH($bits(oblk_t)),
      .DEPTH(BLK_FIFO_DEPTH)
  ) u_blk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_fire & block_has_samples),
      .push_ready(off_blk_push_ready),
      .push_data (off_blk_push),
      .pop_valid (blk_valid),
      .pop_ready (blk_ready),
      .pop_data  (blk),
      .level     ()
  );

  // Land offset beats
  assign resp_mine = resp_valid & (resp.requester == CREQ_OFFSETS);
  assign resp_slot = off_tag_slot_q[resp.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_tag_busy_q <= '0;
    end else begin
      for (int i = 0; i < CTRL_TAGS; i++) begin
        if (issue_fire && (off_tag_pick == TAG_W'(i))) begin
          off_tag_busy_q[i] <= 1'b1;
        end else if (resp_mine && resp.last && (resp.tag == TAG_W'(i))) begin
          off_tag_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      off_tag_slot_q[off_tag_pick] <= off_base_q + OFF_RING_W'(off_table_q);
    end
  end

  // Arrival and error flags of every ring entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid <= '0;
    end else begin
      for (int i = 0; i < OFF_RING_DEPTH; i++) begin
        if (resp_mine && (resp_slot == OFF_RING_W'(i))) begin
          ring_valid[i] <= 1'b1;
        end else if ((ring_retire_valid[0] && (ring_retire_slot[0] == OFF_RING_W'(i))) ||
                     (ring_retire_valid[1] && (ring_retire_slot[1] == OFF_RING_W'(i)))) begin
          ring_valid[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_mine) begin
      ring_err[resp_slot] <= resp.err;
    end
  end

  // Ring storage, and a copy of the first entry for the last bag of a block
  fsh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(OFF_RING_DEPTH)
  ) u_ring_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (resp_mine),
      .wr_addr(resp_slot),
      .wr_data(resp.data),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_slot),
      .rd_data(ring_rd_data)
  );

  fsh_ram_1r1w #(
      .WIDTH(LIST_ENTRY_W),
      .DEPTH(OFF_RING_DEPTH)
  ) u_head_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (resp_mine),
      .wr_addr(resp_slot),
      .wr_data(resp.data[LIST_ENTRY_W-1:0]),
      .rd_en  (ring_head_rd_en),
      .rd_addr(ring_head_slot),
      .rd_data(ring_head_data)
  );

endmodule
