// Random run of the reorder buffer proof harnesses

module tb_fml_rob;
  import fsh_pkg::*;

  parameter int CYCLES = 30000;
  parameter int PHASE_CYCLES = 1500;

  localparam int P = 2;
  localparam int IDS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Free choices of both harnesses
  logic any_bag;
  logic [1:0] any_rows;
  logic [2:0] any_fmt;
  logic [1:0] any_mode;
  logic any_bag_poison;
  logic any_row;
  logic [11:4] any_row_addr;
  logic any_row_poison;
  logic [ROW_BEATS_W-1:0] any_row_beats;
  logic any_pipe_en;
  logic any_grant;
  logic any_write;
  logic any_entry_free;
  logic any_direct;
  logic [11:6] any_direct_addr;
  logic [ROW_BEATS_W-1:0] any_direct_beats;
  logic [RD_PORT_W-1:0] any_direct_port;
  logic [GRAD_TAG_W-1:0] any_direct_tag;
  logic [ROB_BEAT_W-1:0] any_direct_beat;
  logic [P-1:0] any_arready;
  logic [P-1:0] any_beat;
  logic [P-1:0][$clog2(IDS)-1:0] any_beat_id;
  logic [P-1:0][1:0] any_rresp;

  // Issuer and reorder buffer with the memory stand-in
  fml_rob_top #(
      .NUM_RD_PORTS(P),
      .IDS_PER_PORT(IDS)
  ) u_rob (
      .clk           (clk),
      .rst_n         (rst_n),
      .any_bag       (any_bag),
      .any_rows      (any_rows),
      .any_fmt       (any_fmt),
      .any_mode      (any_mode),
      .any_bag_poison(any_bag_poison),
      .any_row       (any_row),
      .any_row_addr  (any_row_addr),
      .any_row_poison(any_row_poison),
      .any_pipe_en   (any_pipe_en),
      .any_grant     (any_grant),
      .any_write     (any_write),
      .any_arready   (any_arready),
      .any_beat      (any_beat),
      .any_beat_id   (any_beat_id),
      .any_rresp     (any_rresp)
  );

  // ID proof harness with its own checker
  fml_id_top #(
      .NUM_RD_PORTS(P),
      .IDS_PER_PORT(IDS)
  ) u_id (
      .clk           (clk),
      .rst_n         (rst_n),
      .any_row       (any_row),
      .any_row_addr  (any_row_addr),
      .any_row_beats (any_row_beats),
      .any_row_poison(any_row_poison),
      .any_direct    (any_direct),
      .any_direct_addr(any_direct_addr),
      .any_direct_beats(any_direct_beats),
      .any_direct_port(any_direct_port),
      .any_direct_tag(any_direct_tag),
      .any_direct_beat(any_direct_beat),
      .any_entry_free(any_entry_free),
      .any_arready   (any_arready),
      .any_beat      (any_beat),
      .any_beat_id   (any_beat_id),
      .any_rresp     (any_rresp)
  );

  // Coverage of the chain
  int rows;
  int second_rows;
  int id_waits;
  int splits;
  int direct_bursts;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_rob.rob_deq_valid && u_rob.pool_pipe_en && !u_rob.rob_deq_piece.ctl.empty) rows++;
      if (u_rob.rob_deq_valid && u_rob.pool_pipe_en && !u_rob.rob_deq_piece.ctl.empty &&
          !u_rob.rob_deq_piece.ctl.first_row) begin
        second_rows++;
      end
      if (u_rob.u_issue.id_credit_q[0] == '0) id_waits++;
      if (u_rob.u_issue.row_alloc && u_rob.u_issue.row_split && u_rob.u_issue.row_data) splits++;
      for (int port = 0; port < P; port++) begin
        if (u_id.u_issue.issue_rob_burst_valid[port] && u_id.u_issue.issue_rob_burst[port].direct)
          direct_bursts++;
      end
    end
  end

  int rates[3] = '{100, 50, 10};
  int beat_rate;

  initial begin
    $display("fml_rob: %0d cycles", CYCLES);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        beat_rate = rates[$urandom_range(2)];
        if (cycle % (10 * PHASE_CYCLES) == 0) begin
          $display("fml_rob: cycle %0d, %0d rows released", cycle, rows);
        end
      end
      any_bag = $urandom_range(1);
      any_rows = 2'($urandom);
      any_fmt = 3'($urandom);
      any_mode = 2'($urandom);
      any_bag_poison = $urandom_range(7) == 0;
      any_row = $urandom_range(3) != 0;
      any_row_addr = 8'($urandom);
      any_row_poison = $urandom_range(7) == 0;
      any_row_beats = ROW_BEATS_W'($urandom_range(ROW_BEATS_MAX, 1));
      any_pipe_en = $urandom_range(3) != 0;
      any_grant = $urandom_range(1);
      any_write = $urandom_range(1);
      any_entry_free = $urandom_range(3) == 0;
      any_direct = $urandom_range(3) == 0;
      any_direct_addr = 6'($urandom);
      any_direct_beats = ROW_BEATS_W'($urandom_range(GRAD_ROW_BEATS_MAX, 1));
      any_direct_port = RD_PORT_W'($urandom);
      any_direct_tag = GRAD_TAG_W'($urandom);
      any_direct_beat = ROB_BEAT_W'($urandom);
      any_arready = P'($urandom);
      for (int port = 0; port < P; port++) any_beat[port] = $urandom_range(99) < beat_rate;
      for (int port = 0; port < P; port++) any_beat_id[port] = $clog2(IDS)'($urandom);
      any_rresp = $urandom_range(15) == 0 ? (2 * P)'($urandom) : '0;
      @(negedge clk);
    end
    $display(
        "fml_rob: %0d rows released, %0d after the first of their bag, %0d row splits, %0d cycles out of IDs, %0d direct bursts in the ID harness",
        rows, second_rows, splits, id_waits, direct_bursts);
    if (rows != 0 && second_rows != 0 && splits != 0 && id_waits != 0 && direct_bursts != 0)
      $display("PASS fml_rob");
    else $display("FAIL fml_rob: coverage");
    $finish;
  end

endmodule
