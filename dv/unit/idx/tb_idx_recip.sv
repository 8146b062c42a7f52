// Bag reciprocal unit testbench

module tb_idx_recip;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic        start_valid;
  logic        start_ready;
  logic [31:0] start_len;
  logic        done_valid;
  logic        done_ready;
  logic [31:0] done_recip;

  fsh_idx_recip u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_len  (start_len),
      .done_valid (done_valid),
      .done_ready (done_ready),
      .done_recip (done_recip)
  );

  initial begin
    string path;
    string line;
    int fd;
    int count;
    int errors;
    int stall;
    longint latency_max;
    longint started;
    longint done_at;
    logic [31:0] len;
    logic [31:0] expected;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL idx_recip: +vectors= missing");
    if (!$value$plusargs("stall=%d", stall)) stall = 30;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL idx_recip: cannot open %s", path);

    count = 0;
    errors = 0;
    latency_max = 0;
    done_at = 0;
    start_valid = 1'b0;
    done_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while ($fgets(
        line, fd
    )) begin
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %h", len, expected) != 2)
        $fatal(1, "FAIL idx_recip: bad line %s", line);

      // Start one division and wait for its result with random stalls
      start_valid <= 1'b1;
      start_len   <= len;
      do @(posedge clk); while (!start_ready);
      start_valid <= 1'b0;
      started = $time;
      done_ready <= 1'b0;
      do begin
        done_ready <= ($urandom_range(99) >= stall);
        @(posedge clk);
        if (done_valid && (done_at < started)) done_at = $time;
      end while (!(done_valid && done_ready));
      if ((done_at - started) / 2 > latency_max) latency_max = (done_at - started) / 2;
      if (done_recip !== expected) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR idx_recip: L %0d gives %h, expected %h", len, done_recip, expected);
        end
      end
      done_ready <= 1'b0;
      count++;
      if (count % 2000 == 0) $display("idx_recip: %0d lengths checked", count);
    end
    $fclose(fd);

    $display("idx_recip: %0d lengths, longest division %0d cycles from start to result", count,
             latency_max);
    if (count == 0) errors++;
    if (errors == 0) $display("PASS idx_recip");
    else $display("FAIL idx_recip: %0d errors", errors);
    $finish;
  end

endmodule
