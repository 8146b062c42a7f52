// Reorder buffer release checks

module fml_rob_chk
  import fsh_pkg::*;
#(
    parameter int BAGS = 4
) (
    input logic clk,
    input logic rst_n,

    // Bag tokens and row requests in request order. The index fetch stand-in
    // tags every row with its request number in the weight field.
    input logic    idx_rob_bag_valid,
    input logic    rob_idx_bag_ready,
    input bag_t    idx_rob_bag,
    input logic    idx_issue_row_valid,
    input logic    issue_idx_row_ready,
    input rowreq_t idx_issue_row,

    // Pieces leaving the release register
    input logic rob_deq_valid,
    input rel_t rob_deq_piece,
    input logic pool_pipe_en
);

  localparam int TAG_W = 32;

  typedef struct packed {
    logic                        valid;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]           feature;
    fmt_e                        fmt;
    logic [TAG_W-1:0]            first_tag;
    logic [7:0]                  rows;
    logic [7:0]                  next;
  } bag_rec_t;

  // Bags between their token and their last piece
  bag_rec_t bags_q[BAGS];
  logic [TAG_W-1:0] rows_asked_q;
  logic [TAG_W-1:0] rows_bagged_q;
  logic bag_in;
  logic row_in;
  logic take;
  logic [BAGS-1:0] hit;
  logic [BAGS-1:0] free;
  bag_rec_t owner;
  int slot_in;

  assign bag_in = idx_rob_bag_valid && rob_idx_bag_ready;
  assign row_in = idx_issue_row_valid && issue_idx_row_ready;
  assign take   = rob_deq_valid && pool_pipe_en;

  always_comb begin
    owner   = '0;
    slot_in = BAGS;
    for (int slot = BAGS - 1; slot >= 0; slot--) begin
      hit[slot] = bags_q[slot].valid && bags_q[slot].sample == rob_deq_piece.ctl.meta.sample &&
          bags_q[slot].feature == rob_deq_piece.ctl.feature;
      free[slot] = !bags_q[slot].valid;
      if (free[slot]) slot_in = slot;
    end
    for (int slot = 0; slot < BAGS; slot++) begin
      if (hit[slot]) owner = bags_q[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < BAGS; slot++) bags_q[slot].valid <= 1'b0;
      rows_asked_q  <= '0;
      rows_bagged_q <= '0;
    end else begin
      if (row_in) rows_asked_q <= rows_asked_q + TAG_W'(1);
      for (int slot = 0; slot < BAGS; slot++) begin
        if (take && hit[slot] && rob_deq_piece.last_piece) begin
          bags_q[slot].next <= bags_q[slot].next + 8'd1;
          if (bags_q[slot].rows == '0 || bags_q[slot].next + 8'd1 == bags_q[slot].rows) begin
            bags_q[slot].valid <= 1'b0;
          end
        end
      end
      if (bag_in) begin
        rows_bagged_q <= rows_bagged_q + TAG_W'(idx_rob_bag.rows);
        for (int slot = 0; slot < BAGS; slot++) begin
          if (slot == slot_in) begin
            bags_q[slot] <= '{
                valid: 1'b1,
                sample : idx_rob_bag.meta.sample,
                feature: idx_rob_bag.feature,
                fmt: idx_rob_bag.fmt,
                first_tag: rows_bagged_q,
                rows: 8'(idx_rob_bag.rows),
                next: '0
            };
          end
        end
      end
    end
  end

  // Every piece is of an open bag, its rows once each and in index-list order
  always_comb begin : immediate
    if (rst_n) begin
      if (row_in) begin
        a_rob_tag : assert (idx_issue_row.weight == rows_asked_q);
      end
      if (bag_in) begin
        a_rob_room : assert (slot_in < BAGS);
      end
      if (take) begin
        a_rob_bag :
        assert (hit != '0 && (hit & (hit - 1'b1)) == '0 && rob_deq_piece.ctl.fmt == owner.fmt &&
                rob_deq_piece.ctl.empty == (owner.rows == '0));
        if (owner.rows != '0) begin
          a_rob_row_order :
          assert (rob_deq_piece.ctl.weight == owner.first_tag + TAG_W'(owner.next) &&
                  rob_deq_piece.ctl.first_row == (owner.next == '0) &&
                  rob_deq_piece.ctl.last_row == (owner.next + 8'd1 == owner.rows));
        end
      end
    end
  end

`ifndef FORMAL
  // Same properties in concurrent form for simulation
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every piece is of an open bag, its rows once each and in index-list order
  a_rob_tag :
  assert property (row_in |-> idx_issue_row.weight == rows_asked_q)
  else $error("fml_rob_chk: row request tag %0d, expected %0d", idx_issue_row.weight, rows_asked_q);

  a_rob_room :
  assert property (bag_in |-> slot_in < BAGS)
  else $error("fml_rob_chk: more than %0d bags open", BAGS);

  a_rob_bag :
  assert property (take |->
      hit != '0 && (hit & (hit - 1'b1)) == '0 && rob_deq_piece.ctl.fmt == owner.fmt &&
      rob_deq_piece.ctl.empty == (owner.rows == '0))
  else
    $error(
        "fml_rob_chk: piece of sample %0d feature %0d matches no open bag",
        rob_deq_piece.ctl.meta.sample,
        rob_deq_piece.ctl.feature
    );

  a_rob_row_order :
  assert property (take && owner.rows != '0 |->
      rob_deq_piece.ctl.weight == owner.first_tag + TAG_W'(owner.next) &&
      rob_deq_piece.ctl.first_row == (owner.next == '0) &&
      rob_deq_piece.ctl.last_row == (owner.next + 8'd1 == owner.rows))
  else
    $error(
        "fml_rob_chk: row %0d released, expected row %0d of the bag",
        rob_deq_piece.ctl.weight,
        owner.first_tag + TAG_W'(owner.next)
    );
`endif

endmodule
