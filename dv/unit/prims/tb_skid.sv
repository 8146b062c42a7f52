// Skid buffer test against a queue model

module tb_skid #(
    parameter int WIDTH  = 8,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int PHASE_CYCLES = 400;

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  fsh_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  int in_percent;
  int out_percent;
  int cycle;
  int armed;
  int transfers;
  int seen_two;
  int seen_both;
  int phase_transfers;
  int stream_phases;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value = '0;
    for (int i = 0; i < WIDTH; i += 32) value = {value[WIDTH-1:0], $urandom};
    return value[WIDTH-1:0];
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors < 10) $display("ERROR skid W=%0d cycle %0d: %s", WIDTH, cycle, message);
  endfunction

  // Pick the stall mix of the next phase
  function automatic void pick_phase(int phase);
    case (phase % 5)
      0: begin
        in_percent  = 50;
        out_percent = 50;
      end
      1: begin
        in_percent  = 100;
        out_percent = 100;
      end
      2: begin
        in_percent  = 90;
        out_percent = 30;
      end
      3: begin
        in_percent  = 30;
        out_percent = 90;
      end
      default: begin
        in_percent  = $urandom_range(100);
        out_percent = $urandom_range(100);
      end
    endcase
  endfunction

  initial begin
    logic in_fire;
    logic out_fire;
    done = 1'b0;
    errors = 0;
    transfers = 0;
    seen_two = 0;
    seen_both = 0;
    stream_phases = 0;
    armed = 0;
    cycle = 0;

    // Hold reset over random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    pick_phase(0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      in_fire  = 1'b0;
      out_fire = 1'b0;

      if (!rst_n) begin
        model.delete();
        armed = 0;
      end else begin
        // Outputs against the model
        if (model.size() > 2) error($sformatf("%0d entries held", model.size()));
        if (out_valid != (model.size() != 0))
          error($sformatf("out_valid %0b with %0d entries", out_valid, model.size()));
        if (in_ready != (armed != 0 && model.size() < 2))
          error($sformatf("in_ready %0b with %0d entries", in_ready, model.size()));
        if (out_valid && model.size() != 0 && out_data != model[0])
          error($sformatf("out_data %h, expected %h", out_data, model[0]));

        // Advance the model
        in_fire  = in_valid && in_ready;
        out_fire = out_valid && out_ready;
        if (out_fire && model.size() != 0) begin
          void'(model.pop_front());
          transfers++;
          phase_transfers++;
        end
        if (in_fire) model.push_back(in_data);
        if (model.size() == 2) seen_two++;
        if (in_fire && out_fire) seen_both++;
        armed = 1;
      end

      // Full-rate phase must move one entry a cycle
      if (cycle % PHASE_CYCLES == 0) begin
        if (cycle != 0 && in_percent == 100 && out_percent == 100) begin
          stream_phases++;
          if (phase_transfers < PHASE_CYCLES - 8) begin
            error($sformatf("only %0d transfers in a full-rate phase", phase_transfers));
          end
        end
        pick_phase(cycle / PHASE_CYCLES);
        phase_transfers = 0;
      end

      // Reset once in the middle
      if (cycle == CYCLES / 2) rst_n <= 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n <= 1'b1;

      // Keep a stalled offer, otherwise draw a new one
      if (!(rst_n && in_valid && !in_fire)) begin
        in_valid <= ($urandom_range(99) < in_percent);
        in_data  <= random_data();
      end
      out_ready <= ($urandom_range(99) < out_percent);
    end

    if (seen_two == 0 || seen_both == 0 || stream_phases == 0) begin
      error($sformatf(
            "coverage hole: two entries %0d, in and out %0d, full-rate phases %0d",
            seen_two,
            seen_both,
            stream_phases
            ));
    end
    $display("skid W=%0d: %0d cycles, %0d transfers, two entries %0d, %0d errors", WIDTH, CYCLES,
             transfers, seen_two, errors);
    done = 1'b1;
  end

endmodule
