// Random run of the proof harnesses

module tb_fml_out;
  import fsh_pkg::*;

  parameter int ARRAY_N = 2;
  parameter int D_MAX = 16;
  parameter int F_MAX = 6;
  parameter int CYCLES = 40000;
  parameter int PHASE_CYCLES = 1500;

  localparam int CHUNK_BITS = 64 * 16;
  localparam bit PROOF_SIZE = ARRAY_N == 2 && D_MAX == DIM_STEP && F_MAX == 6;
  localparam int INSTANCES = PROOF_SIZE ? 3 : 1;

  typedef struct packed {
    logic                  start;
    logic [FEAT_W-1:0]     last_feature;
    logic [DIM_W-1:0]      dim;
    logic                  dense_first;
    logic                  out_bf16;
    sstat_t                stat;
    logic [CHUNK_BITS-1:0] rd_data;
    logic [ARRAY_N-1:0]    rd_ue;
    logic [ARRAY_N*32-1:0] row_data;
    logic [FEAT_W-1:0]     row_feature;
    logic [FEAT_W-1:0]     row_col;
    logic [ARRAY_N-1:0]    row_mask;
    logic [7:0]            dense_index;
    logic [15:0]           dense_data;
    sample_t               flat_start;
    sstat_t                done;
    logic                  take;
    logic                  read;
    logic                  free;
  } choice_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  choice_t choice[INSTANCES];

  always #5 clk = ~clk;

  // Chain of the array, the buffer and the writer stand-in
  fml_out_top #(
      .ARRAY_N (ARRAY_N),
      .D_MAX   (D_MAX),
      .F_MAX   (F_MAX),
      .IA_MODEL(1'b0)
  ) u_chain (
      .clk             (clk),
      .rst_n           (rst_n),
      .any_start       (choice[0].start),
      .any_last_feature(choice[0].last_feature),
      .any_dim         (choice[0].dim),
      .any_dense_first (choice[0].dense_first),
      .any_out_bf16    (choice[0].out_bf16),
      .any_stat        (choice[0].stat),
      .any_rd_data     (choice[0].rd_data),
      .any_rd_ue       (choice[0].rd_ue),
      .any_row_data    (choice[0].row_data),
      .any_row_feature (choice[0].row_feature),
      .any_row_col     (choice[0].row_col),
      .any_row_mask    (choice[0].row_mask),
      .any_dense_index (choice[0].dense_index),
      .any_dense_data  (choice[0].dense_data),
      .any_flat_start  (choice[0].flat_start),
      .any_done        (choice[0].done),
      .any_take        (choice[0].take),
      .any_read        (choice[0].read),
      .any_free        (choice[0].free)
  );

  // The two proof harnesses with their strengthening invariants
  if (PROOF_SIZE) begin : g_proof
    fml_ia_top #(
        .ARRAY_N(ARRAY_N),
        .D_MAX  (D_MAX),
        .F_MAX  (F_MAX)
    ) u_ia (
        .clk             (clk),
        .rst_n           (rst_n),
        .any_start       (choice[1].start),
        .any_last_feature(choice[1].last_feature),
        .any_dim         (choice[1].dim),
        .any_dense_first (choice[1].dense_first),
        .any_out_bf16    (choice[1].out_bf16),
        .any_stat        (choice[1].stat),
        .any_rd_data     (choice[1].rd_data),
        .any_rd_ue       (choice[1].rd_ue)
    );

    fml_out_top #(
        .ARRAY_N (ARRAY_N),
        .D_MAX   (D_MAX),
        .F_MAX   (F_MAX),
        .IA_MODEL(1'b1)
    ) u_out (
        .clk             (clk),
        .rst_n           (rst_n),
        .any_start       (choice[2].start),
        .any_last_feature(choice[2].last_feature),
        .any_dim         (choice[2].dim),
        .any_dense_first (choice[2].dense_first),
        .any_out_bf16    (choice[2].out_bf16),
        .any_stat        (choice[2].stat),
        .any_rd_data     (choice[2].rd_data),
        .any_rd_ue       (choice[2].rd_ue),
        .any_row_data    (choice[2].row_data),
        .any_row_feature (choice[2].row_feature),
        .any_row_col     (choice[2].row_col),
        .any_row_mask    (choice[2].row_mask),
        .any_dense_index (choice[2].dense_index),
        .any_dense_data  (choice[2].dense_data),
        .any_flat_start  (choice[2].flat_start),
        .any_done        (choice[2].done),
        .any_take        (choice[2].take),
        .any_read        (choice[2].read),
        .any_free        (choice[2].free)
    );
  end

  // Draw the free choices, with rates that change from phase to phase
  int start_rate;
  int take_rate;
  int read_rate;
  int free_rate;

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic choice_t draw();
    choice_t value;
    value.start = chance(start_rate);
    value.last_feature = FEAT_W'($urandom_range(F_MAX - 1, 1));
    value.dim = DIM_W'($urandom_range(D_MAX / DIM_STEP - 1));
    value.dense_first = chance(50);
    value.out_bf16 = chance(50);
    value.stat = sstat_t'($urandom);
    for (int word = 0; word < CHUNK_BITS / 32; word++) value.rd_data[32*word+:32] = $urandom;
    value.rd_ue = ARRAY_N'($urandom);
    for (int lane = 0; lane < ARRAY_N; lane++) value.row_data[32*lane+:32] = $urandom;
    value.row_feature = FEAT_W'($urandom);
    value.row_col = FEAT_W'($urandom);
    value.row_mask = ARRAY_N'($urandom);
    value.dense_index = 8'($urandom);
    value.dense_data = 16'($urandom);
    value.flat_start = sample_t'({$urandom, $urandom});
    value.done = sstat_t'($urandom);
    value.take = chance(take_rate);
    value.read = chance(read_rate);
    value.free = chance(free_rate);
    return value;
  endfunction

  // Coverage of the chain
  int samples[F_MAX+1];
  int handed;
  int dense_rows;
  int bf16_rows;
  int gate_starts;
  int slot_waits;
  int handover_stalls;
  logic gate_was_open;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_chain.flat_ow_sample_valid && u_chain.ow_flat_sample_ready) begin
        samples[int'(u_chain.flat_ow_sample.sample.meta.last_feature)+1]++;
        handed++;
        if (u_chain.flat_ow_sample.sample.meta.dense_first) dense_rows++;
        if (u_chain.flat_ow_sample.sample.meta.out_bf16) bf16_rows++;
      end
      if (u_chain.flat_ow_sample_valid && !u_chain.ow_flat_sample_ready) handover_stalls++;
      if (u_chain.spad_ia_start_valid && !gate_was_open) gate_starts++;
      if (u_chain.ia_spad_start_ready && !u_chain.flat_spad_slot_free) slot_waits++;
      gate_was_open <= u_chain.ia_spad_start_ready;
    end else begin
      gate_was_open <= 1'b0;
    end
  end

  initial begin
    int rates[3] = '{100, 40, 4};
    int failures;

    if ($test$plusargs("help")) $finish;
    $display("fml_out: N %0d, D_MAX %0d, F_MAX %0d, %0d cycles, %0d harnesses", ARRAY_N, D_MAX,
             F_MAX, CYCLES, INSTANCES);
    start_rate = 100;
    take_rate  = 100;
    read_rate  = 100;
    free_rate  = 100;
    for (int index = 0; index < INSTANCES; index++) choice[index] = draw();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        start_rate = rates[$urandom_range(2)];
        take_rate  = rates[$urandom_range(2)];
        read_rate  = rates[$urandom_range(2)];
        free_rate  = rates[$urandom_range(2)];
        if (cycle % (10 * PHASE_CYCLES) == 0) begin
          $display("fml_out: cycle %0d, %0d rows handed over", cycle, handed);
        end
      end
      @(negedge clk);
      for (int index = 0; index < INSTANCES; index++) choice[index] = draw();
    end

    // Every F, both layouts and formats, and every kind of wait
    failures = 0;
    for (int features = 2; features <= F_MAX; features++) begin
      if (samples[features] == 0) begin
        $display("ERROR fml_out: no sample with F = %0d", features);
        failures++;
      end
    end
    if (dense_rows == 0 || bf16_rows == 0 || gate_starts == 0 || slot_waits == 0 ||
        handover_stalls == 0) begin
      $display(
          "ERROR fml_out: coverage dense %0d, BF16 %0d, starts at the gate %0d, slot waits %0d, hand-over stalls %0d",
          dense_rows, bf16_rows, gate_starts, slot_waits, handover_stalls);
      failures++;
    end
    for (int features = 2; features <= F_MAX; features++) begin
      $display("fml_out: F %0d, %0d samples", features, samples[features]);
    end
    $display("fml_out: %0d starts at the gate, %0d slot waits, %0d hand-over stalls", gate_starts,
             slot_waits, handover_stalls);
    if (failures == 0) $display("PASS fml_out");
    else $display("FAIL fml_out");
    $finish;
  end

endmodule
