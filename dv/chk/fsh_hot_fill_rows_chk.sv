// Hot-row cache fill row tracker checker

module fsh_hot_fill_rows_chk
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        alloc_valid,
    input logic                        alloc_ready,
    input logic                        resp_take,
    input tag_entry_t                  resp_entry,
    input logic       [ ROW_SLOTS-1:0] slot_idle,
    input logic       [ ROW_SLOTS-1:0] slot_pad_q,
    input logic                        data_wr_en,
    input logic       [HOT_BEAT_W-1:0] data_wr_beat,
    input logic       [HOT_BEAT_W-1:0] data_wr_first,
    input logic       [ ROW_CNT_W-1:0] data_wr_beats
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Row allocation
  a_alloc_ready :
  assert property (alloc_valid |-> alloc_ready)
  else $error("fsh_hot_fill_rows_chk: row allocated without a free slot or with a row issuing");

  // Row beats
  a_resp_slot_busy :
  assert property (resp_take && resp_entry.row |-> !slot_idle[resp_entry.slot])
  else $error("fsh_hot_fill_rows_chk: row beat for idle slot %0d", resp_entry.slot);

  a_pad_slot_busy :
  assert property ((slot_pad_q & slot_idle) == '0)
  else $error("fsh_hot_fill_rows_chk: pad pending in idle slots %b", slot_pad_q & slot_idle);

  // Data writes stay inside their row's beats
  a_data_in_row :
  assert property (data_wr_en |-> (data_wr_beat >= data_wr_first) &&
      (int'(data_wr_beat) < int'(data_wr_first) + int'(data_wr_beats)))
  else
    $error(
        "fsh_hot_fill_rows_chk: beat %0d written outside row at %0d of %0d beats",
        data_wr_beat,
        data_wr_first,
        data_wr_beats
    );

endmodule

bind fsh_hot_fill_rows fsh_hot_fill_rows_chk u_fsh_hot_fill_rows_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (alloc_valid),
    .alloc_ready  (alloc_ready),
    .resp_take    (resp_take),
    .resp_entry   (resp_entry),
    .slot_idle    (slot_idle),
    .slot_pad_q   (slot_pad_q),
    .data_wr_en   (data_wr_en),
    .data_wr_beat (data_wr_beat),
    .data_wr_first(slot_q[data_wr_slot_q].first),
    .data_wr_beats(slot_q[data_wr_slot_q].beats)
);
