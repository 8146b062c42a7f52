// FIFO test against a queue model

module tb_fifo #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 400;

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [LEVEL_W-1:0] level;

  fsh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .level     (level)
  );

  logic [WIDTH-1:0] model[$];
  int push_percent;
  int pop_percent;
  int cycle;
  int armed;
  int pushes;
  int pops;
  int seen_full;
  int seen_both;
  int seen_push_blocked;
  int seen_pop_idle;
  int phase_pops;
  int stream_phases;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value = '0;
    for (int i = 0; i < WIDTH; i += 32) value = {value[WIDTH-1:0], $urandom};
    return value[WIDTH-1:0];
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors < 10) $display("ERROR fifo W=%0d D=%0d cycle %0d: %s", WIDTH, DEPTH, cycle, message);
  endfunction

  // Pick the stall mix of the next phase
  function automatic void pick_phase(int phase);
    case (phase % 6)
      0: begin
        push_percent = 50;
        pop_percent  = 50;
      end
      1: begin
        push_percent = 90;
        pop_percent  = 20;
      end
      2: begin
        push_percent = 100;
        pop_percent  = 100;
      end
      3: begin
        push_percent = 20;
        pop_percent  = 90;
      end
      4: begin
        push_percent = 100;
        pop_percent  = 0;
      end
      default: begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
    endcase
  endfunction

  initial begin
    logic push_fire;
    logic pop_fire;
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    seen_full = 0;
    seen_both = 0;
    seen_push_blocked = 0;
    seen_pop_idle = 0;
    stream_phases = 0;
    armed = 0;
    cycle = 0;

    // Hold reset over random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    pick_phase(0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      if (!rst_n) begin
        model.delete();
        armed = 0;
      end else begin
        // Outputs against the model
        if (level != LEVEL_W'(model.size()))
          error($sformatf("level %0d, model %0d", level, model.size()));
        if (pop_valid != (model.size() != 0))
          error($sformatf("pop_valid %0b with %0d entries", pop_valid, model.size()));
        if (push_ready != (armed != 0 && model.size() < DEPTH))
          error($sformatf("push_ready %0b with %0d entries", push_ready, model.size()));
        if (pop_valid && model.size() != 0 && pop_data != model[0])
          error($sformatf("pop_data %h, expected %h", pop_data, model[0]));

        // Advance the model
        push_fire = push_valid && push_ready;
        pop_fire  = pop_valid && pop_ready;
        if (pop_fire && model.size() != 0) begin
          void'(model.pop_front());
          pops++;
          phase_pops++;
        end
        if (push_fire) begin
          model.push_back(push_data);
          pushes++;
        end
        if (model.size() == DEPTH) seen_full++;
        if (push_fire && pop_fire) seen_both++;
        if (push_valid && !push_ready && armed != 0) seen_push_blocked++;
        if (pop_ready && !pop_valid) seen_pop_idle++;
        armed = 1;
      end

      // Full-rate phase must move one entry a cycle, half that at depth 1
      if (cycle % PHASE_CYCLES == 0) begin
        if (cycle != 0 && push_percent == 100 && pop_percent == 100) begin
          stream_phases++;
          if (phase_pops < ((DEPTH > 1) ? PHASE_CYCLES - 8 : PHASE_CYCLES / 2 - 8)) begin
            error($sformatf("only %0d pops in a full-rate phase", phase_pops));
          end
        end
        pick_phase(cycle / PHASE_CYCLES);
        phase_pops = 0;
      end

      // Reset once in the middle
      if (cycle == CYCLES / 2) rst_n <= 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n <= 1'b1;

      // Drive the next cycle
      push_valid <= ($urandom_range(99) < push_percent);
      push_data  <= random_data();
      pop_ready  <= ($urandom_range(99) < pop_percent);
    end

    if (seen_full == 0 || (DEPTH > 1 && seen_both == 0) || seen_push_blocked == 0 || seen_pop_idle == 0 || stream_phases == 0) begin
      error($sformatf(
            "coverage hole: full %0d, push and pop %0d, blocked %0d, idle %0d, full-rate phases %0d",
            seen_full,
            seen_both,
            seen_push_blocked,
            seen_pop_idle,
            stream_phases
            ));
    end
    $display("fifo W=%0d D=%0d: %0d cycles, %0d pushes, %0d pops, full %0d, %0d errors", WIDTH,
             DEPTH, CYCLES, pushes, pops, seen_full, errors);
    done = 1'b1;
  end

endmodule
