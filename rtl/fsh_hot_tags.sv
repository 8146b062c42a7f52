// Hot-row cache tag store

module fsh_hot_tags
  import fsh_pkg::*;
  import fsh_secded_pkg::*;
#(
    parameter int HOT_SETS = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS = DEFAULT_HOT_WAYS,
    localparam int SET_W = $clog2(HOT_SETS),
    localparam int WAY_W = (HOT_WAYS > 1) ? $clog2(HOT_WAYS) : 1,
    localparam int SIDE_W = SECDED_DATA_W + SECDED_CHECK_W,
    localparam int ENTRY_CNT_W = $clog2(HOT_SETS * HOT_WAYS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Set read, results held until the next read
    input  logic                                rd_en,
    input  logic                                rd_side_en,
    input  logic     [   SET_W-1:0]             rd_set,
    output hot_tag_t [HOT_WAYS-1:0]             rd_tag,
    output logic     [HOT_WAYS-1:0]             rd_parity_ok,
    output logic     [HOT_WAYS-1:0]             rd_valid,
    output logic     [HOT_WAYS-1:0]             rd_busy,
    output logic     [HOT_WAYS-1:0][SIDE_W-1:0] rd_side,

    // Tag and side writes
    input logic                    tag_wr_en,
    input logic     [   SET_W-1:0] tag_wr_set,
    input logic     [   WAY_W-1:0] tag_wr_way,
    input hot_tag_t                tag_wr_tag,
    input logic                    side_wr_en,
    input logic     [   SET_W-1:0] side_wr_set,
    input logic     [   WAY_W-1:0] side_wr_way,
    input logic     [HOT_SB_W-1:0] side_wr_data,

    // Valid and busy updates
    input  logic                   alloc_en,
    input  logic [      SET_W-1:0] alloc_set,
    input  logic [      WAY_W-1:0] alloc_way,
    input  logic                   done_en,
    input  logic                   done_ok,
    input  logic [      SET_W-1:0] done_set,
    input  logic [      WAY_W-1:0] done_way,
    input  logic                   unpin_en,
    input  logic [      SET_W-1:0] unpin_set,
    input  logic [   HOT_WAYS-1:0] unpin_ways,
    input  logic                   free_failed,
    input  logic                   clear_all,
    output logic [ENTRY_CNT_W-1:0] entries,

    // Error injection, tag or side target. The data codeword field is not used.
    input  logic        inject_arm,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hot_inject_t inject,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        inject_done
);

  localparam int TAG_W = $bits(hot_tag_t);

  if (HOT_SETS < 2 || HOT_SETS != (1 << SET_W)) begin : g_sets_check
    $error("fsh_hot_tags: HOT_SETS %0d must be a power of two of at least 2", HOT_SETS);
  end

  if (HOT_WAYS < 2 || HOT_WAYS != (1 << WAY_W)) begin : g_ways_check
    $error("fsh_hot_tags: HOT_WAYS %0d must be a power of two of at least 2", HOT_WAYS);
  end

  // Write words

  logic tag_inject;
  logic side_inject;
  logic [TAG_W-1:0] tag_flip;
  logic [SIDE_W-1:0] side_flip;
  logic [SECDED_CHECK_W-1:0] side_check;
  hot_tag_t tag_wr_word;
  logic [SIDE_W-1:0] side_wr_word;

  assign tag_inject  = tag_wr_en && inject_arm && (inject.target == HOT_INJ_TAG);
  assign side_inject = side_wr_en && inject_arm && (inject.target == HOT_INJ_SIDE);
  assign inject_done = tag_inject || side_inject;

  // Positions beyond the item shift out and flip nothing
  always_comb begin
    tag_flip  = TAG_W'(1) << inject.bit0;
    side_flip = SIDE_W'(1) << inject.bit0;
    if (inject.two) begin
      tag_flip |= TAG_W'(1) << inject.bit1;
      side_flip |= SIDE_W'(1) << inject.bit1;
    end
  end

  // Set the parity so that the whole entry XORs to zero
  always_comb begin
    tag_wr_word = tag_wr_tag;
    tag_wr_word.parity = ^tag_wr_tag[TAG_W-2:0];
    if (tag_inject) begin
      tag_wr_word = tag_wr_word ^ tag_flip;
    end
  end

  fsh_secded_enc u_side_enc (
      .data (side_wr_data),
      .check(side_check)
  );

  assign side_wr_word = {side_check, side_wr_data} ^ (side_inject ? side_flip : '0);

  // Tag and side RAMs

  for (genvar way = 0; way < HOT_WAYS; way++) begin : g_way
    logic tag_wr_here;
    logic side_wr_here;
    logic [TAG_W-1:0] tag_rdata;

    assign tag_wr_here  = tag_wr_en && (tag_wr_way == WAY_W'(way));
    assign side_wr_here = side_wr_en && (side_wr_way == WAY_W'(way));

    // A write wins over a read of the same cycle. The checker flags it.
    fsh_ram_sp #(
        .WIDTH(TAG_W),
        .DEPTH(HOT_SETS)
    ) u_tag_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (tag_wr_here || rd_en),
        .we   (tag_wr_here),
        .addr (tag_wr_here ? tag_wr_set : rd_set),
        .wdata(tag_wr_word),
        .rdata(tag_rdata)
    );

    fsh_ram_sp #(
        .WIDTH(SIDE_W),
        .DEPTH(HOT_SETS)
    ) u_side_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (side_wr_here || (rd_en && rd_side_en)),
        .we   (side_wr_here),
        .addr (side_wr_here ? side_wr_set : rd_set),
        .wdata(side_wr_word),
        .rdata(rd_side[way])
    );

    assign rd_tag[way] = tag_rdata;
    assign rd_parity_ok[way] = !(^tag_rdata);
  end : g_way

  // Valid and busy flops

  logic [HOT_SETS-1:0][HOT_WAYS-1:0] valid_q;
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] busy_q;
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] valid_d;
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] busy_d;

  // Apply the updates bit by bit, an unpin wins over a completion
  always_comb begin
    for (int set = 0; set < HOT_SETS; set++) begin
      for (int way = 0; way < HOT_WAYS; way++) begin
        valid_d[set][way] = valid_q[set][way];
        busy_d[set][way]  = busy_q[set][way] && !free_failed;
        if (alloc_en && alloc_set == SET_W'(set) && alloc_way == WAY_W'(way)) begin
          busy_d[set][way] = 1'b1;
        end
        if (done_en && done_ok && done_set == SET_W'(set) && done_way == WAY_W'(way)) begin
          busy_d[set][way]  = 1'b0;
          valid_d[set][way] = 1'b1;
        end
        if (unpin_en && unpin_set == SET_W'(set) && unpin_ways[way]) begin
          valid_d[set][way] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      busy_q  <= '0;
    end else if (clear_all) begin
      valid_q <= '0;
      busy_q  <= '0;
    end else begin
      valid_q <= valid_d;
      busy_q  <= busy_d;
    end
  end

  // Sample the bits of the set read
  logic [HOT_WAYS-1:0] rd_valid_q;
  logic [HOT_WAYS-1:0] rd_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
      rd_busy_q  <= '0;
    end else if (rd_en) begin
      rd_valid_q <= valid_q[rd_set];
      rd_busy_q  <= busy_q[rd_set];
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_busy  = rd_busy_q;

  // Valid entry count

  logic entry_added;
  logic [HOT_WAYS-1:0] entry_dropped;
  logic [ENTRY_CNT_W-1:0] entries_d;
  logic [ENTRY_CNT_W-1:0] entries_q;

  // Count only bits that change, so a repeated unpin or completion is harmless
  assign entry_added = done_en && done_ok && !valid_q[done_set][done_way] &&
      !(unpin_en && unpin_set == done_set && unpin_ways[done_way]);
  assign entry_dropped = unpin_en ? (unpin_ways & valid_q[unpin_set]) : '0;

  always_comb begin
    entries_d = entries_q + ENTRY_CNT_W'(entry_added);
    for (int way = 0; way < HOT_WAYS; way++) begin
      entries_d -= ENTRY_CNT_W'(entry_dropped[way]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
    end else if (clear_all) begin
      entries_q <= '0;
    end else begin
      entries_q <= entries_d;
    end
  end

  assign entries = entries_q;

endmodule
