// Round-robin arbiter test against a pointer model

module tb_rr_arb #(
    parameter int N      = 4,
    parameter int CYCLES = 10000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               rst_n;
  logic [      N-1:0] req;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;

  fsh_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index)
  );

  int pointer;
  int cycle;
  int grants;
  int waits[N];
  int worst_wait;
  int last_grant;
  int sweep_grants;

  function automatic void error(string message);
    errors++;
    if (errors < 10) $display("ERROR rr_arb N=%0d cycle %0d: %s", N, cycle, message);
  endfunction

  // First requester at or after the pointer
  function automatic int model_grant(logic [N-1:0] request);
    for (int step = 0; step < N; step++) begin
      if (request[(pointer+step)%N]) return (pointer + step) % N;
    end
    return -1;
  endfunction

  initial begin
    int expected;
    int mode;
    done = 1'b0;
    errors = 0;
    grants = 0;
    worst_wait = 0;
    sweep_grants = 0;
    pointer = 0;
    last_grant = -1;
    foreach (waits[i]) waits[i] = 0;

    // Hold reset over random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Pick the request pattern of this cycle
      mode = (cycle / 500) % 3;
      if (mode == 0) begin
        req = '1;
        advance = 1'b1;
      end else if (mode == 1) begin
        for (int i = 0; i < N; i++) req[i] = ($urandom_range(99) < 60);
        advance = ($urandom_range(99) < 70);
      end else begin
        for (int i = 0; i < N; i++)
        req[i] = req[i] ? ($urandom_range(99) < 95) : ($urandom_range(99) < 20);
        advance = ($urandom_range(99) < 50);
      end
      if (req == '0) advance = 1'b0;
      #1;

      // Grant against the model
      expected = model_grant(req);
      if (expected < 0) begin
        if (grant != '0) error($sformatf("grant %b without request", grant));
      end else begin
        if (grant != (N'(1) << expected))
          error($sformatf("req %b grant %b, expected requester %0d", req, grant, expected));
        if (int'(grant_index) != expected)
          error($sformatf("grant_index %0d, expected %0d", grant_index, expected));
      end

      // Every steady requester is served within N grants
      if (advance && expected >= 0) begin
        grants++;
        for (int i = 0; i < N; i++) begin
          if (i == expected || !req[i]) begin
            waits[i] = 0;
          end else begin
            waits[i]++;
            if (waits[i] > worst_wait) worst_wait = waits[i];
            if (waits[i] >= N) error($sformatf("requester %0d passed over %0d times", i, waits[i]));
          end
        end
        if (mode == 0) begin
          if (last_grant >= 0 && expected != (last_grant + 1) % N)
            error($sformatf("all requesting, grant %0d after %0d", expected, last_grant));
          sweep_grants++;
        end
        last_grant = expected;
        pointer = (expected + 1) % N;
      end else begin
        for (int i = 0; i < N; i++) if (!req[i]) waits[i] = 0;
      end

      @(posedge clk);
      #1;
    end

    if (sweep_grants == 0 || grants < CYCLES / 4)
      error($sformatf("coverage hole: %0d grants", grants));
    $display("rr_arb N=%0d: %0d cycles, %0d grants, longest wait %0d, %0d errors", N, CYCLES,
             grants, worst_wait, errors);
    done = 1'b1;
  end

endmodule
