// Flatten unit checker

module fsh_flat_chk
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  spad_ia_start_valid,
    input logic                                  flat_spad_slot_free,
    input logic                                  ia_flat_start_valid,
    input sample_t                               ia_flat_start,
    input logic                                  ia_flat_row_valid,
    input logic     [ARRAY_N-1:0]                ia_flat_row_mask,
    input logic                                  ia_flat_dense_valid,
    input logic                                  ia_flat_done_valid,
    input logic                                  flat_ow_sample_valid,
    input logic                                  ow_flat_sample_ready,
    input osample_t                              flat_ow_sample,
    input logic                                  ow_flat_rd_valid,
    input logic                                  ow_flat_rd_slot,
    input logic                                  flat_ow_rd_valid,
    input logic                                  ow_flat_free_valid,
    input logic                                  ow_flat_free_slot,
    input logic     [        1:0]                slot_busy_q,
    input logic                                  row_slot_q,
    input logic                                  stream_next_q,
    input smeta_t                                start_meta,
    input logic                                  rd_bf16,
    input logic     [        1:0]                dense_first,
    input logic                                  dense_slot,
    input logic     [        1:0][OUT_LANES-1:0] ram_we_q,
    input logic     [        1:0][OUT_LANES-1:0] ram_dense_q,
    input logic     [        1:0][OUT_LANES-1:0] ram_row_wr,
    input logic     [        1:0][OUT_LANES-1:0] ram_dense_wr,
    input logic     [        1:0][OUT_LANES-1:0] ram_rd_first,
    input logic     [        1:0][OUT_LANES-1:0] ram_rd_second,
    input logic                                  done_valid_s2,
    input logic                                  handoff_push_ready
);

  localparam int SLOTS = 2;

  // Skip the first edge, which can come before any reset edge in simulation
  // verilator lint_off PROCASSINIT
  bit edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) edge_seen <= 1'b1;

  // Shadow slot states: reserved, handed to the writer, next in order
  logic [SLOTS-1:0] reserved_q;
  logic [SLOTS-1:0] handed_q;
  logic handoff_next_q;
  logic reserve_next_q;
  logic sample_fire;

  assign sample_fire = flat_ow_sample_valid && ow_flat_sample_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      handed_q <= '0;
      handoff_next_q <= 1'b0;
      reserve_next_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (spad_ia_start_valid && reserve_next_q == 1'(slot)) begin
          reserved_q[slot] <= 1'b1;
        end else if (ow_flat_free_valid && ow_flat_free_slot == 1'(slot)) begin
          reserved_q[slot] <= 1'b0;
        end
        if (sample_fire && flat_ow_sample.slot == 1'(slot)) begin
          handed_q[slot] <= 1'b1;
        end else if (ow_flat_free_valid && ow_flat_free_slot == 1'(slot)) begin
          handed_q[slot] <= 1'b0;
        end
      end
      if (sample_fire) handoff_next_q <= !handoff_next_q;
      if (spad_ia_start_valid) reserve_next_q <= !reserve_next_q;
    end
  end

  // Quiet outputs during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
      edge_seen && !rst_n |-> !flat_spad_slot_free && !flat_ow_sample_valid && !flat_ow_rd_valid)
  else $error("fsh_flat_chk: valid or slot free set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reservation and free
  a_reserve_free :
  assert property (spad_ia_start_valid |-> flat_spad_slot_free && !reserved_q[reserve_next_q])
  else $error("fsh_flat_chk: sample started without a free output slot");

  a_busy_shadow :
  assert property (slot_busy_q == reserved_q)
  else $error("fsh_flat_chk: slot busy bits %b, expected %b", slot_busy_q, reserved_q);

  a_free_handed :
  assert property (ow_flat_free_valid |-> handed_q[ow_flat_free_slot])
  else $error("fsh_flat_chk: slot %0d freed before it was handed over", ow_flat_free_slot);

  // Streams go to a reserved slot that is still filling
  a_start_meta :
  assert property (ia_flat_start_valid |-> reserved_q[stream_next_q] && !handed_q[stream_next_q]
      && ia_flat_start.meta == start_meta)
  else $error("fsh_flat_chk: streaming sample does not match the slot reserved for it");

  a_row_owned :
  assert property (ia_flat_row_valid || ia_flat_done_valid |-> reserved_q[row_slot_q]
      && !handed_q[row_slot_q])
  else $error("fsh_flat_chk: tile row for slot %0d, which is not filling", row_slot_q);

  a_dense_owned :
  assert property (ia_flat_dense_valid && dense_first[dense_slot] |-> reserved_q[dense_slot]
      && !handed_q[dense_slot])
  else $error("fsh_flat_chk: dense element for slot %0d, which is not filling", dense_slot);

  // One access per RAM and cycle
  a_dense_row_lane :
  assert property ((ram_row_wr & ram_dense_wr) == '0)
  else $error("fsh_flat_chk: dense and row write to one lane in one cycle");

  a_read_write_lane :
  assert property (((ram_row_wr | ram_dense_wr) & (ram_rd_first | ram_rd_second)) == '0)
  else $error("fsh_flat_chk: read and write to one lane in one cycle");

  a_read_pair_lane :
  assert property ((ram_rd_first & ram_rd_second) == '0)
  else $error("fsh_flat_chk: read request right after a BF16 read");

  // Row writes land exactly FLAT_WR_DELAY cycles after the row
  a_wr_delay :
  assert property (ia_flat_row_valid |-> ##FLAT_WR_DELAY $countones(
      ram_we_q[$past(row_slot_q, FLAT_WR_DELAY)] & ~ram_dense_q[$past(row_slot_q, FLAT_WR_DELAY)]
  ) == $countones(
      $past(ia_flat_row_mask, FLAT_WR_DELAY)
  ))
  else $error("fsh_flat_chk: row write count differs from the row mask");

  a_wr_only_rows :
  assert property ((ram_we_q & ~ram_dense_q) != '0 |-> $past(ia_flat_row_valid, FLAT_WR_DELAY))
  else $error("fsh_flat_chk: row write with no tile row FLAT_WR_DELAY cycles before");

  // Reads only from a handed-over slot, fixed latency
  a_rd_handed :
  assert property (ow_flat_rd_valid |-> handed_q[ow_flat_rd_slot])
  else $error("fsh_flat_chk: read of slot %0d, which is not handed over", ow_flat_rd_slot);

  a_rd_bf16_gap :
  assert property (ow_flat_rd_valid && rd_bf16 |=> !ow_flat_rd_valid)
  else $error("fsh_flat_chk: read request in the cycle after a BF16 read");

  a_rd_latency :
  assert property (ow_flat_rd_valid |-> ##FLAT_RD_LAT flat_ow_rd_valid)
  else $error("fsh_flat_chk: read response not FLAT_RD_LAT cycles after the request");

  a_rd_response :
  assert property (flat_ow_rd_valid |-> $past(ow_flat_rd_valid, FLAT_RD_LAT))
  else $error("fsh_flat_chk: read response with no request");

  // Hand-over in slot order, held while stalled
  a_handoff_room :
  assert property (done_valid_s2 |-> handoff_push_ready)
  else $error("fsh_flat_chk: finished sample with the hand-over queue full");

  a_handoff_order :
  assert property (flat_ow_sample_valid |-> flat_ow_sample.slot == handoff_next_q
      && reserved_q[flat_ow_sample.slot] && !handed_q[flat_ow_sample.slot])
  else $error("fsh_flat_chk: hand-over of slot %0d out of order", flat_ow_sample.slot);

  a_handoff_hold :
  assert property (flat_ow_sample_valid && !ow_flat_sample_ready |=> flat_ow_sample_valid
      && $stable(
      flat_ow_sample
  ))
  else $error("fsh_flat_chk: hand-over changed while stalled");

  // Cover points
  c_flat_both_slots_busy :
  cover property (slot_busy_q == 2'b11);

endmodule

bind fsh_flat fsh_flat_chk #(
    .ARRAY_N(ARRAY_N)
) u_fsh_flat_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .spad_ia_start_valid (spad_ia_start_valid),
    .flat_spad_slot_free (flat_spad_slot_free),
    .ia_flat_start_valid (ia_flat_start_valid),
    .ia_flat_start       (ia_flat_start),
    .ia_flat_row_valid   (ia_flat_row_valid),
    .ia_flat_row_mask    (ia_flat_row_mask),
    .ia_flat_dense_valid (ia_flat_dense_valid),
    .ia_flat_done_valid  (ia_flat_done_valid),
    .flat_ow_sample_valid(flat_ow_sample_valid),
    .ow_flat_sample_ready(ow_flat_sample_ready),
    .flat_ow_sample      (flat_ow_sample),
    .ow_flat_rd_valid    (ow_flat_rd_valid),
    .ow_flat_rd_slot     (ow_flat_rd_slot),
    .flat_ow_rd_valid    (flat_ow_rd_valid),
    .ow_flat_free_valid  (ow_flat_free_valid),
    .ow_flat_free_slot   (ow_flat_free_slot),
    .slot_busy_q         (slot_busy_q),
    .row_slot_q          (row_slot_q),
    .stream_next_q       (stream_next_q),
    .start_meta          (slot_meta_q[stream_next_q]),
    .rd_bf16             (rd_bf16),
    .dense_first         ({slot_meta_q[1].dense_first, slot_meta_q[0].dense_first}),
    .dense_slot          (dense_slot),
    .ram_we_q            (ram_we_q),
    .ram_dense_q         (ram_dense_q),
    .ram_row_wr          (ram_row_wr),
    .ram_dense_wr        (ram_dense_wr),
    .ram_rd_first        (ram_rd_first),
    .ram_rd_second       (ram_rd_second),
    .done_valid_s2       (done_valid_s2),
    .handoff_push_ready  (handoff_push_ready)
);
