// Scratchpad checker

module fsh_spad_chk
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX = DEFAULT_D_MAX,
    parameter int F_MAX = DEFAULT_F_MAX,
    parameter int CHUNK_IDX_W = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pool_spad_valid,
    input logic                    spad_pool_ready,
    input pvec_t                   pool_spad_vec,
    input logic  [   SERIAL_W-1:0] spad_rob_granted,
    input logic  [   SERIAL_W-1:0] spad_rob_written,
    input logic                    spad_ia_start_valid,
    input logic                    ia_spad_start_ready,
    input logic                    flat_spad_slot_free,
    input logic                    ia_spad_rd_valid,
    input logic                    ia_spad_rd_slot,
    input logic  [     FEAT_W-1:0] ia_spad_rd_feature,
    input logic  [CHUNK_IDX_W-1:0] ia_spad_rd_chunk,
    input logic  [    ARRAY_N-1:0] ia_spad_rd_mask,
    input logic                    spad_ia_rd_valid,
    input logic  [    ARRAY_N-1:0] spad_ia_rd_ue,
    input logic                    ia_spad_release,
    input logic                    ia_spad_release_slot,
    input logic                    cmd_spad_inject_arm,
    input logic                    spad_cmd_inject_done,
    input logic  [           31:0] spad_cmd_ecc_corrected,
    input logic  [           31:0] spad_cmd_ecc_uncorrected,
    input logic  [            1:0] cmd_spad_ecc_clear,
    input logic                    wr_valid_s1,
    input logic                    wr_slot_s1,
    input logic  [1:0][F_MAX-1:0]  slot_poison_q
);

  localparam int SLOTS = 2;
  localparam int FEAT_CHUNKS = (D_MAX + POOL_LANES - 1) / POOL_LANES;
  localparam int GROUP_CHUNKS = (D_MAX * ARRAY_N + POOL_LANES - 1) / POOL_LANES;
  localparam int CHUNK_MAX = 1 << CHUNK_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic wr_accept;
  logic wr_slot;
  logic [SERIAL_W-1:0] wr_owned_age;
  logic [SERIAL_W-1:0] wr_open_age;
  logic [SLOTS-1:0] started_q;
  logic release_next_q;
  logic [SLOTS-1:0][F_MAX-1:0] vec_done_q;
  logic [CHUNK_W-1:0] next_chunk_q[SLOTS][F_MAX];

  assign wr_accept = pool_spad_valid && spad_pool_ready;
  assign wr_slot = pool_spad_vec.meta.serial[0];
  assign wr_owned_age = spad_rob_granted - pool_spad_vec.meta.serial;
  assign wr_open_age = pool_spad_vec.meta.serial - spad_rob_written;

  // Shadow which slots hold a started sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      release_next_q <= 1'b0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (spad_ia_start_valid && wr_slot == 1'(slot)) begin
          started_q[slot] <= 1'b1;
        end else if (ia_spad_release && ia_spad_release_slot == 1'(slot)) begin
          started_q[slot] <= 1'b0;
        end
      end
      if (ia_spad_release) begin
        release_next_q <= !release_next_q;
      end
    end
  end

  // Shadow the chunks written of every vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_done_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int feature = 0; feature < F_MAX; feature++) begin
          next_chunk_q[slot][feature] <= '0;
        end
      end
    end else if (wr_accept && int'(pool_spad_vec.feature) < F_MAX) begin
      if (spad_ia_start_valid) begin
        vec_done_q[wr_slot] <= '0;
        for (int feature = 0; feature < F_MAX; feature++) begin
          next_chunk_q[wr_slot][feature] <= '0;
        end
      end else if (pool_spad_vec.last_chunk) begin
        vec_done_q[wr_slot][pool_spad_vec.feature]   <= 1'b1;
        next_chunk_q[wr_slot][pool_spad_vec.feature] <= '0;
      end else begin
        next_chunk_q[wr_slot][pool_spad_vec.feature] <= pool_spad_vec.chunk + CHUNK_W'(1);
      end
    end
  end

  // Hold a refused vector unchanged
  a_vec_hold :
  assert property (pool_spad_valid && !spad_pool_ready |=> pool_spad_valid && $stable(
      pool_spad_vec
  ))
  else $error("fsh_spad_chk: pooled vector changed while held");

  // Write only into a slot the sample owns
  a_wr_owned :
  assert property (wr_accept |-> wr_owned_age inside {SERIAL_W'(1), SERIAL_W'(2)} &&
      wr_open_age inside {SERIAL_W'(0), SERIAL_W'(1)})
  else
    $error(
        "fsh_spad_chk: write of serial %0d outside the owned slots (granted %0d, written %0d)",
        pool_spad_vec.meta.serial,
        spad_rob_granted,
        spad_rob_written
    );

  // Never write the slot being read
  a_wr_not_started :
  assert property (wr_accept |-> !started_q[wr_slot])
  else $error("fsh_spad_chk: write into slot %0d while it is read", wr_slot);

  a_ram_no_collision :
  assert property (!(wr_valid_s1 && ia_spad_rd_valid && ia_spad_rd_slot == wr_slot_s1))
  else $error("fsh_spad_chk: read and write meet in slot %0d", wr_slot_s1);

  // Vector fields within the build
  a_wr_fields :
  assert property (pool_spad_valid |-> int'(pool_spad_vec.feature) < F_MAX &&
      pool_spad_vec.feature <= pool_spad_vec.meta.last_feature &&
      pool_spad_vec.meta.last_feature != '0 &&
      int'(pool_spad_vec.chunk) < FEAT_CHUNKS)
  else
    $error(
        "fsh_spad_chk: vector feature %0d chunk %0d outside the build",
        pool_spad_vec.feature,
        pool_spad_vec.chunk
    );

  // Chunks of a vector in order, every vector once per sample
  a_wr_chunk_order :
  assert property (wr_accept && int'(pool_spad_vec.feature) < F_MAX |->
      pool_spad_vec.chunk == next_chunk_q[wr_slot][pool_spad_vec.feature] &&
      !vec_done_q[wr_slot][pool_spad_vec.feature])
  else
    $error(
        "fsh_spad_chk: chunk %0d of feature %0d out of order or repeated",
        pool_spad_vec.chunk,
        pool_spad_vec.feature
    );

  // Start only through the open gate
  a_start_gate :
  assert property (spad_ia_start_valid |-> ia_spad_start_ready && flat_spad_slot_free && wr_accept)
  else $error("fsh_spad_chk: sample started with the gate closed");

  // Read only a started slot and only features of the build
  a_rd_started :
  assert property (ia_spad_rd_valid |-> started_q[ia_spad_rd_slot])
  else $error("fsh_spad_chk: read of slot %0d with no started sample", ia_spad_rd_slot);

  a_rd_group :
  assert property (ia_spad_rd_valid |-> int'(ia_spad_rd_feature) % ARRAY_N == 0 &&
      int'(ia_spad_rd_chunk) < GROUP_CHUNKS)
  else $error("fsh_spad_chk: read of feature %0d chunk %0d", ia_spad_rd_feature, ia_spad_rd_chunk);

  for (genvar lane = 0; lane < ARRAY_N; lane++) begin : g_lane
    a_rd_lane_range :
    assert property (ia_spad_rd_valid && ia_spad_rd_mask[lane] |->
        int'(ia_spad_rd_feature) + lane < F_MAX)
    else $error("fsh_spad_chk: read lane %0d beyond F_MAX", lane);
  end

  a_ue_read_lanes :
  assert property (spad_ia_rd_valid |-> (spad_ia_rd_ue & ~$past(
      ia_spad_rd_mask, SPAD_RD_LAT
  )) == '0)
  else $error("fsh_spad_chk: uncorrectable flag on an unread lane");

  // Release slots in start order
  a_release :
  assert property (ia_spad_release |-> started_q[ia_spad_release_slot] &&
      ia_spad_release_slot == release_next_q)
  else $error("fsh_spad_chk: release of slot %0d out of order", ia_spad_release_slot);

  // Written never passes granted
  a_counts :
  assert property (SERIAL_W'(spad_rob_granted - spad_rob_written) <= SERIAL_W'(SLOTS))
  else
    $error("fsh_spad_chk: granted %0d and written %0d apart", spad_rob_granted, spad_rob_written);

  // Flip once per arm
  a_inject_done :
  assert property (spad_cmd_inject_done |-> cmd_spad_inject_arm && wr_accept)
  else $error("fsh_spad_chk: injection done without an armed write");

  // Counters only grow or clear
  a_ecc_corrected :
  assert property ($past(
      cmd_spad_ecc_clear[0]
  ) || spad_cmd_ecc_corrected >= $past(
      spad_cmd_ecc_corrected
  ))
  else $error("fsh_spad_chk: corrected count went down");

  a_ecc_uncorrected :
  assert property ($past(
      cmd_spad_ecc_clear[1]
  ) || spad_cmd_ecc_uncorrected >= $past(
      spad_cmd_ecc_uncorrected
  ))
  else $error("fsh_spad_chk: uncorrected count went down");

  // Cover points
  logic [JOB_W-1:0] start_job_q;
  logic start_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q <= 1'b0;
    end else if (spad_ia_start_valid) begin
      start_seen_q <= 1'b1;
      start_job_q  <= pool_spad_vec.meta.job;
    end
  end

  c_spad_both_slots_busy :
  cover property (wr_accept && started_q[!wr_slot]);

  // Leave no vector's poison flag behind when its sample starts
  a_poison_cleared :
  assert property (spad_ia_start_valid && int'(pool_spad_vec.feature) < F_MAX |->
      (slot_poison_q[wr_slot] & ~(F_MAX'(1) << pool_spad_vec.feature)) == '0)
  else $error("fsh_spad_chk: poison flag left in slot %0d at sample start", wr_slot);

  c_spad_gate_held_flat :
  cover property (pool_spad_valid && !spad_pool_ready && !flat_spad_slot_free);

  c_spad_gate_held_ia :
  cover property (pool_spad_valid && !spad_pool_ready && flat_spad_slot_free && !ia_spad_start_ready);

  c_spad_start_next_job :
  cover property (spad_ia_start_valid && start_seen_q && pool_spad_vec.meta.job != start_job_q);

  c_spad_ecc_ue :
  cover property (spad_ia_rd_valid && spad_ia_rd_ue != '0);

endmodule

bind fsh_spad fsh_spad_chk #(
    .ARRAY_N    (ARRAY_N),
    .D_MAX      (D_MAX),
    .F_MAX      (F_MAX),
    .CHUNK_IDX_W(CHUNK_IDX_W)
) u_fsh_spad_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pool_spad_valid         (pool_spad_valid),
    .spad_pool_ready         (spad_pool_ready),
    .pool_spad_vec           (pool_spad_vec),
    .spad_rob_granted        (spad_rob_granted),
    .spad_rob_written        (spad_rob_written),
    .spad_ia_start_valid     (spad_ia_start_valid),
    .ia_spad_start_ready     (ia_spad_start_ready),
    .flat_spad_slot_free     (flat_spad_slot_free),
    .ia_spad_rd_valid        (ia_spad_rd_valid),
    .ia_spad_rd_slot         (ia_spad_rd_slot),
    .ia_spad_rd_feature      (ia_spad_rd_feature),
    .ia_spad_rd_chunk        (ia_spad_rd_chunk),
    .ia_spad_rd_mask         (ia_spad_rd_mask),
    .spad_ia_rd_valid        (spad_ia_rd_valid),
    .spad_ia_rd_ue           (spad_ia_rd_ue),
    .ia_spad_release         (ia_spad_release),
    .ia_spad_release_slot    (ia_spad_release_slot),
    .cmd_spad_inject_arm     (cmd_spad_inject_arm),
    .spad_cmd_inject_done    (spad_cmd_inject_done),
    .spad_cmd_ecc_corrected  (spad_cmd_ecc_corrected),
    .spad_cmd_ecc_uncorrected(spad_cmd_ecc_uncorrected),
    .cmd_spad_ecc_clear      (cmd_spad_ecc_clear),
    .wr_valid_s1             (wr_valid_s1),
    .wr_slot_s1              (wr_ctl_s1.slot),
    .slot_poison_q           (slot_poison_q)
);
