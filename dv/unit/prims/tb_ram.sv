// RAM wrapper tests against array models

module tb_ram #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    parameter bit DIRECT_SELECT = 1'b0,
    parameter int CYCLES = 10000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RESET_CYCLES = 3;
  localparam int MID_RESET_CYCLE = (CYCLES + DEPTH) / 2;
  localparam int LATE_RESET_CYCLE = 3 * (CYCLES + DEPTH) / 4;
  localparam int SWEEP_CYCLE = LATE_RESET_CYCLE + RESET_CYCLES + 2;

  logic rst_n;

  logic              sp_en;
  logic              sp_we;
  logic [ADDR_W-1:0] sp_addr;
  logic [ WIDTH-1:0] sp_wdata;
  logic [ WIDTH-1:0] sp_rdata;

  logic              tp_wr_en;
  logic [ADDR_W-1:0] tp_wr_addr;
  logic [ WIDTH-1:0] tp_wr_data;
  logic              tp_rd_en;
  logic [ADDR_W-1:0] tp_rd_addr;
  logic [ WIDTH-1:0] tp_rd_data;

  fsh_ram_sp #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .DIRECT_SELECT(DIRECT_SELECT)
  ) u_sp (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  fsh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tp (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data)
  );

  logic [WIDTH-1:0] sp_model[DEPTH];
  logic sp_known[DEPTH];
  logic [WIDTH-1:0] tp_model[DEPTH];
  logic [WIDTH-1:0] sp_expected;
  logic [WIDTH-1:0] tp_expected;
  int cycle;
  int sp_reads;
  int tp_reads;
  int sp_holds;
  int tp_holds;
  int sp_read_after_write;
  int sp_pairs[2][2][2];
  int tp_read_after_write;
  int tp_same_cycle;
  int sp_undefined_reads;
  int sp_sweep_reads;

  // Random words, with whole-word ones and zeros to show that every bit is written
  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value = '0;
    int pick = $urandom_range(9);
    if (pick == 0) return '1;
    if (pick == 1) return '0;
    for (int i = 0; i < WIDTH; i += 32) value = {value[WIDTH-1:0], $urandom};
    return value[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors < 10) $display("ERROR ram W=%0d D=%0d cycle %0d: %s", WIDTH, DEPTH, cycle, message);
  endfunction

  initial begin
    logic sp_checked;
    logic tp_checked;
    logic sp_wrote;
    logic tp_wrote;
    logic [ADDR_W-1:0] sp_last_addr;
    logic [ADDR_W-1:0] tp_last_addr;
    logic [ADDR_W-1:0] sp_dropped_addr;
    logic [ADDR_W-1:0] sp_first_addr;
    logic sp_prev_en;
    logic sp_prev_we;
    logic [ADDR_W-1:0] sp_prev_addr;
    int pick;
    done = 1'b0;
    errors = 0;
    sp_reads = 0;
    tp_reads = 0;
    sp_holds = 0;
    tp_holds = 0;
    sp_read_after_write = 0;
    sp_pairs = '{default: 0};
    sp_prev_en = 1'b0;
    sp_prev_we = 1'b0;
    sp_prev_addr = '0;
    tp_read_after_write = 0;
    tp_same_cycle = 0;
    sp_undefined_reads = 0;
    sp_sweep_reads = 0;
    sp_dropped_addr = '0;
    sp_first_addr = '0;
    foreach (sp_known[i]) sp_known[i] = 1'b0;
    sp_checked = 1'b0;
    tp_checked = 1'b0;
    sp_wrote = 1'b0;
    tp_wrote = 1'b0;
    sp_last_addr = '0;
    tp_last_addr = '0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    tp_wr_en = 1'b0;
    tp_wr_addr = '0;
    tp_wr_data = '0;
    tp_rd_en = 1'b0;
    tp_rd_addr = '0;

    // Hold the wrappers in reset with their ports idle
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES + DEPTH; cycle++) begin
      // Fill every word first, then mix reads and writes
      if (cycle < DEPTH) begin
        sp_en = 1'b1;
        sp_we = 1'b1;
        sp_addr = ADDR_W'(cycle);
        tp_wr_en = 1'b1;
        tp_wr_addr = ADDR_W'(cycle);
        tp_rd_en = 1'b0;
      end else begin
        sp_en = ($urandom_range(99) < 70);
        sp_we = ($urandom_range(99) < 40);
        pick = $urandom_range(99);
        if (pick < 20) sp_addr = sp_last_addr;
        else if (pick < 40) sp_addr = sp_prev_addr;
        else sp_addr = random_addr();
        tp_wr_en = ($urandom_range(99) < 50);
        tp_wr_addr = random_addr();
        tp_rd_en = ($urandom_range(99) < 60);
        tp_rd_addr = random_addr();
        if ($urandom_range(99) < 20) tp_rd_addr = tp_wr_addr;
        else if ($urandom_range(99) < 25) tp_rd_addr = tp_last_addr;
      end
      sp_wdata   = random_data();
      tp_wr_data = random_data();

      // Reset in mid-traffic, after one idle cycle, because the macro
      // mapping drops a write made in the cycle before the reset. The
      // contents survive, the read data is undefined until the next read,
      // and the first cycle after the reset takes a read and a write.
      if (cycle == MID_RESET_CYCLE - 1) begin
        sp_en = 1'b0;
        tp_wr_en = 1'b0;
        tp_rd_en = 1'b0;
      end else if (cycle == MID_RESET_CYCLE) begin
        sp_en = 1'b0;
        tp_wr_en = 1'b0;
        tp_rd_en = 1'b0;
        rst_n = 1'b0;
        sp_checked = 1'b0;
        tp_checked = 1'b0;
      end else if (cycle == MID_RESET_CYCLE + RESET_CYCLES) begin
        rst_n = 1'b1;
        sp_en = 1'b1;
        sp_we = 1'b0;
        tp_wr_en = 1'b1;
        tp_rd_en = 1'b1;
      end else if (!rst_n) begin
        sp_en = 1'b0;
        tp_wr_en = 1'b0;
        tp_rd_en = 1'b0;
      end

      // Reset again between the edges of a single-port write. That write
      // leaves its word undefined in the macro mapping, and the write of the
      // cycle before must survive. The 1R1W port stays idle, because it
      // drops both cycles' writes.
      if (cycle == LATE_RESET_CYCLE - 1) begin
        sp_en = 1'b1;
        sp_we = 1'b1;
        tp_wr_en = 1'b0;
        tp_rd_en = 1'b0;
      end else if (cycle == LATE_RESET_CYCLE) begin
        sp_en = 1'b1;
        sp_we = 1'b1;
        if (DEPTH > 1)
          sp_addr = ADDR_W'((int'(sp_last_addr) + 1 + $urandom_range(DEPTH - 2)) % DEPTH);
        sp_dropped_addr = sp_addr;
        tp_wr_en = 1'b0;
        tp_rd_en = 1'b0;
      end

      // Write in the first cycle after the reset, read that word back, then
      // read every word
      if (cycle == LATE_RESET_CYCLE + RESET_CYCLES) begin
        rst_n = 1'b1;
        sp_en = 1'b1;
        sp_we = 1'b1;
        if (DEPTH > 1)
          sp_addr = ADDR_W'((int'(sp_dropped_addr) + 1 + $urandom_range(DEPTH - 2)) % DEPTH);
        sp_first_addr = sp_addr;
        tp_wr_en = 1'b1;
        tp_rd_en = 1'b1;
      end else if (cycle == LATE_RESET_CYCLE + RESET_CYCLES + 1) begin
        sp_en = 1'b1;
        sp_we = 1'b0;
        sp_addr = sp_first_addr;
      end else if (cycle >= SWEEP_CYCLE && cycle < SWEEP_CYCLE + DEPTH) begin
        sp_en = 1'b1;
        sp_we = 1'b0;
        sp_addr = ADDR_W'(cycle - SWEEP_CYCLE);
      end

      // Read data holds until the clock edge
      #1;
      if (sp_checked && sp_rdata != sp_expected)
        error($sformatf("sp rdata %h before the edge, expected %h", sp_rdata, sp_expected));
      if (tp_checked && tp_rd_data != tp_expected)
        error($sformatf("1r1w rd_data %h before the edge, expected %h", tp_rd_data, tp_expected));

      // Assert the reset after the falling edge
      if (cycle == LATE_RESET_CYCLE) begin
        @(negedge clk);
        #1;
        rst_n = 1'b0;
        sp_checked = 1'b0;
        tp_checked = 1'b0;
        if (clk !== 1'b0) error("reset not between the falling and the rising edge");
      end

      // Model the edge
      @(posedge clk);
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = (cycle != LATE_RESET_CYCLE);
      end else if (sp_en) begin
        sp_reads++;
        sp_checked = sp_known[sp_addr];
        if (sp_checked) sp_expected = sp_model[sp_addr];
        else sp_undefined_reads++;
        if (sp_checked && cycle >= SWEEP_CYCLE && cycle < SWEEP_CYCLE + DEPTH) sp_sweep_reads++;
        if (sp_wrote && sp_addr == sp_last_addr) sp_read_after_write++;
      end else if (sp_checked) begin
        sp_holds++;
      end
      if (tp_rd_en) begin
        tp_expected = tp_model[tp_rd_addr];
        tp_reads++;
        tp_checked = 1'b1;
        if (tp_wr_en && tp_wr_addr == tp_rd_addr) tp_same_cycle++;
        if (tp_wrote && tp_rd_addr == tp_last_addr) tp_read_after_write++;
      end else if (tp_checked) begin
        tp_holds++;
      end
      if (tp_wr_en) tp_model[tp_wr_addr] = tp_wr_data;
      if (sp_en && sp_prev_en) sp_pairs[sp_prev_we][sp_we][sp_addr == sp_prev_addr]++;
      sp_prev_en = sp_en;
      sp_prev_we = sp_we;
      sp_prev_addr = sp_addr;
      sp_wrote = sp_en && sp_we;
      tp_wrote = tp_wr_en;
      if (sp_wrote) sp_last_addr = sp_addr;
      if (tp_wrote) tp_last_addr = tp_wr_addr;
      #1;

      // Read data arrives one cycle after the read, or holds
      if (sp_checked && sp_rdata != sp_expected)
        error($sformatf("sp rdata %h, expected %h", sp_rdata, sp_expected));
      if (tp_checked && tp_rd_data != tp_expected)
        error($sformatf("1r1w rd_data %h, expected %h", tp_rd_data, tp_expected));
    end

    if (sp_reads == 0 || tp_reads == 0 || sp_holds == 0 || tp_holds == 0 ||
        sp_read_after_write == 0 || tp_read_after_write == 0 || tp_same_cycle == 0)
      error("coverage hole");

    // Require every pair of back-to-back requests, to one word and to two
    foreach (sp_pairs[first, second, same]) begin
      if (sp_pairs[first][second][same] == 0 && (same != 0 || DEPTH > 1))
        error($sformatf("no sp %s after a %s to %s word", (second != 0) ? "write" : "read",
                        (first != 0) ? "write" : "read", (same != 0) ? "the same" : "another"));
    end

    if (sp_sweep_reads != DEPTH - ((DEPTH > 1) ? 1 : 0) || (DEPTH > 1 && sp_undefined_reads == 0))
      error($sformatf("read-back after the reset between the edges checked %0d words",
                      sp_sweep_reads));
    $display("ram W=%0d D=%0d: sp %0d reads, %0d after a write", WIDTH, DEPTH, sp_reads,
             sp_read_after_write);
    $display("ram W=%0d D=%0d: sp back to back on one word RR %0d RW %0d WR %0d WW %0d", WIDTH,
             DEPTH, sp_pairs[0][0][1], sp_pairs[0][1][1], sp_pairs[1][0][1], sp_pairs[1][1][1]);
    $display("ram W=%0d D=%0d: sp back to back on two words RR %0d RW %0d WR %0d WW %0d", WIDTH,
             DEPTH, sp_pairs[0][0][0], sp_pairs[0][1][0], sp_pairs[1][0][0], sp_pairs[1][1][0]);
    $display("ram W=%0d D=%0d: sp reset in a write to word %0d, %0d words read back", WIDTH,
             DEPTH, sp_dropped_addr, sp_sweep_reads);
    $display("ram W=%0d D=%0d: 1r1w %0d reads, %0d after a write, %0d in the write cycle", WIDTH,
             DEPTH, tp_reads, tp_read_after_write, tp_same_cycle);
    $display("ram W=%0d D=%0d: %0d errors", WIDTH, DEPTH, errors);
    done = 1'b1;
  end

endmodule
