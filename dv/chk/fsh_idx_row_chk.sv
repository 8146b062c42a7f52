// Row stage checker

module fsh_idx_row_chk
  import fsh_idx_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [TOKEN_CREDIT_W-1:0] token_credit_q,
    input logic                      bag_rows_sent,
    input logic                      row_valid_q4,
    input logic [               3:0] out_level,
    input logic                      cur_end,
    input logic                      end_fire,
    input logic                      row_valid_q1,
    input logic                      row_dense_q1,
    input logic [  LIST_ENTRY_W-1:0] row_index_q1,
    input logic                      row_index_err_q1,
    input logic                      row_weighted_q1,
    input logic                      row_weight_err_q1,
    input logic [  LIST_ENTRY_W-1:0] row_table_rows
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Token credit never wraps
  a_credit_max :
  assert property (bag_rows_sent |-> token_credit_q != '1)
  else $error("fsh_idx_row_chk: token credit overflow");

  // The output FIFO never overflows
  a_out_room :
  assert property (row_valid_q4 |-> out_level < 4'd8)
  else $error("fsh_idx_row_chk: row pushed into a full FIFO");

  // A job end passes only with nothing left behind it
  a_end_drained :
  assert property (end_fire |-> cur_end && (out_level == '0))
  else $error("fsh_idx_row_chk: job end released with rows pending");

  // Cover points
  logic table_row;

  assign table_row = row_valid_q1 && !row_dense_q1;

  c_idx_index_eq_rows :
  cover property (table_row && !row_index_err_q1 && row_index_q1 == row_table_rows);

  c_idx_index_negative :
  cover property (table_row && !row_index_err_q1 && row_index_q1[LIST_ENTRY_W-1]);

  c_idx_index_rd_err :
  cover property (table_row && row_index_err_q1);

  c_idx_weight_rd_err :
  cover property (table_row && !row_index_err_q1 && row_weighted_q1 && row_weight_err_q1);

endmodule

bind fsh_idx_row fsh_idx_row_chk u_fsh_idx_row_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .token_credit_q   (token_credit_q),
    .bag_rows_sent    (bag_rows_sent),
    .row_valid_q4     (row_valid_q4),
    .out_level        (out_level),
    .cur_end          (cur_end),
    .end_fire         (end_fire),
    .row_valid_q1     (row_valid_q1),
    .row_dense_q1     (row_dense_q1),
    .row_index_q1     (row_index_q1),
    .row_index_err_q1 (row_index_err_q1),
    .row_weighted_q1  (row_weighted_q1),
    .row_weight_err_q1(row_weight_err_q1),
    .row_table_rows   (LIST_ENTRY_W'(row_table_q1.rows))
);
