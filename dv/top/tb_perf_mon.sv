// Gather and overlap measurements

module tb_perf_mon
  import fsh_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  piece_valid,
    input fmt_e                                  piece_fmt,
    input logic                                  piece_empty,
    input int unsigned                           row_entries,
    input logic                                  alloc_valid,
    input rob_alloc_t                            alloc,
    input logic [NUM_RD_PORTS-1:0]               burst_valid,
    input rob_burst_t [NUM_RD_PORTS-1:0]         burst,
    input logic [NUM_RD_PORTS-1:0]               rvalid,
    input logic [NUM_RD_PORTS-1:0]               rready,
    input logic [NUM_RD_PORTS-1:0][AXI_ID_W-1:0] rid,
    input logic [NUM_RD_PORTS-1:0]               rlast
);

  // The middle of a run, away from its start and drain
  localparam real WINDOW_LOW = 0.1;
  localparam real WINDOW_HIGH = 0.9;
  localparam int MIN_EVENTS = 100;
  localparam int WARMUP_SAMPLES = 2;

  longint piece_cycles[$];
  longint piece_bytes [$];
  longint piece_entries[$];
  longint piece_allocs[$];
  longint beat_cycles [$];
  longint beats_total;
  longint bytes_total;
  int unsigned row_entries_peak;
  longint row_entries_total;
  longint allocs_total;
  longint row_table_full_cycles;

  // Missed rows from allocation to the last beat of their last burst
  longint miss_alloc_cycle[ROB_ENTRIES];
  int miss_bursts_left[ROB_ENTRIES];
  int id_entry[NUM_RD_PORTS][int];
  longint miss_rows;
  longint miss_cycles_total;
  longint miss_cycles_max;

  // Source bytes a piece brings into the pooling unit
  function automatic int bytes_of(fmt_e fmt);
    case (fmt)
      FMT_FP32, FMT_FP16, FMT_BF16: return 128;
      FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return 64;
      default: return 32;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && measure_kind == "gather") begin
      row_entries_total += row_entries;
      if (alloc_valid) allocs_total++;
      if (piece_valid && !piece_empty) begin
        bytes_total += bytes_of(piece_fmt);
        piece_cycles.push_back(tb_cycle);
        piece_bytes.push_back(bytes_total);
        piece_entries.push_back(row_entries_total);
        piece_allocs.push_back(allocs_total);
      end
      if (row_entries > row_entries_peak) row_entries_peak = row_entries;
      if (row_entries >= ROB_ENTRIES) row_table_full_cycles++;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (rvalid[p] && rready[p] && !rid[p][6]) begin
          beats_total++;
          beat_cycles.push_back(tb_cycle);
        end
      end
      track_misses();
    end
  end

  // Follow each missed row by its entry, then by the IDs of its bursts
  function automatic void track_misses();
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      int entry;
      if (!(rvalid[p] && rready[p] && rlast[p] && !rid[p][6]) || !id_entry[p].exists(int'(rid[p])))
        continue;
      entry = id_entry[p][int'(rid[p])];
      id_entry[p].delete(int'(rid[p]));
      if (miss_bursts_left[entry] == 0) continue;
      miss_bursts_left[entry]--;
      if (miss_bursts_left[entry] == 0) begin
        longint cycles;
        cycles = tb_cycle - miss_alloc_cycle[entry];
        miss_rows++;
        miss_cycles_total += cycles;
        if (cycles > miss_cycles_max) miss_cycles_max = cycles;
      end
    end
    for (int p = 0; p < NUM_RD_PORTS; p++)
      if (burst_valid[p] && !burst[p].ctl) id_entry[p][int'(burst[p].id)] = int'(burst[p].entry);
    if (alloc_valid && !alloc.hot && !alloc.poison) begin
      miss_alloc_cycle[alloc.entry] = tb_cycle;
      miss_bursts_left[alloc.entry] = int'(alloc.bursts);
    end
  endfunction

  // Growth a cycle of a running total over the middle of a list of events
  function automatic real window_mean(ref longint cycles[$], ref longint totals[$]);
    int low;
    int high;
    low  = int'($floor(cycles.size() * WINDOW_LOW));
    high = int'($floor(cycles.size() * WINDOW_HIGH));
    if (cycles[high] == cycles[low]) return 0.0;
    return real'(totals[high] - totals[low]) / real'(cycles[high] - cycles[low]);
  endfunction

  // Fraction of 128 bytes a cycle over the middle of a list of events
  function automatic real rate(ref longint cycles[$], ref longint amounts[$], input real unit);
    return window_mean(cycles, amounts) * unit / 128.0;
  endfunction

  task automatic report_gather();
    longint beat_counts[$];
    real pool_rate;
    real port_rate;
    real entries_mean;
    real alloc_rate;
    if (beat_cycles.size() < MIN_EVENTS) begin
      report_error($sformatf("gather: only %0d row beats seen", beat_cycles.size()));
      return;
    end
    for (int k = 0; k < beat_cycles.size(); k++) beat_counts.push_back(k + 1);
    port_rate = rate(beat_cycles, beat_counts, real'(BEAT_BYTES));
    $display("measure: gather at the read ports %.3f of 128 bytes a cycle over %0d row beats",
             port_rate, beats_total);
`ifdef FSH_PERF_NETS
    if (piece_cycles.size() < MIN_EVENTS) begin
      report_error($sformatf("gather: only %0d pieces reached the pooling unit", piece_cycles.size()
                   ));
      return;
    end
    pool_rate = rate(piece_cycles, piece_bytes, 1.0);

    // A target of zero asks for the figure alone
    if (measure_value == 0.0)
      $display("measure: gather into the pooling unit %.3f of 128 bytes a cycle (no target), %0d pieces",
               pool_rate, piece_cycles.size());
    else
      $display(
          "measure: gather into the pooling unit %.3f of 128 bytes a cycle (target %.2f), %0d pieces",
          pool_rate, measure_value, piece_cycles.size());
    $display("measure: row table peak occupancy %0d of %0d entries, full in %0d cycles",
             row_entries_peak, ROB_ENTRIES, row_table_full_cycles);

    // Little's law gives the cycles an entry is held from the mean occupancy and allocation rate
    entries_mean = window_mean(piece_cycles, piece_entries);
    alloc_rate   = window_mean(piece_cycles, piece_allocs);
    $display("measure: row table mean occupancy %.1f entries at %.3f allocations a cycle, %.1f cycles an entry",
             entries_mean, alloc_rate, alloc_rate == 0.0 ? 0.0 : entries_mean / alloc_rate);
    $display("measure: row bursts %0d issued, %0d predicted by the model", bursts_seen_total,
             bursts_expect_total);
    if (miss_rows != 0)
      $display("measure: missed rows arrive %.1f cycles after allocation on average, %0d at most, over %0d rows",
               real'(miss_cycles_total) / real'(miss_rows), miss_cycles_max, miss_rows);
    if (pool_rate < measure_value)
      report_error(
          $sformatf(
          "gather: %.3f of 128 bytes a cycle misses the target of %.2f", pool_rate, measure_value));
`else
    report_error("gather: the pooling input is not visible, build with FSH_PERF_NETS");
`endif
  endtask

  // Steady-state cycles per sample from the last output beat of every sample
  task automatic report_overlap();
    longint done[$];
    real per_sample;
    if (jobs.size() != 1) begin
      report_error("overlap: the measurement takes one job");
      return;
    end
    for (int s = 0; s < int'(jobs[0].batch); s++) begin
      longint last;
      last = -1;
      for (int b = 0; b < int'(jobs[0].pitch) / BEAT_BYTES; b++) begin
        addr_t addr;
        addr = jobs[0].out_addr + addr_t'(s) * jobs[0].pitch + addr_t'(b) * BEAT_BYTES;
        if (!written_cycle.exists(addr)) begin
          report_error($sformatf("overlap: sample %0d beat %0d never written", s, b));
          return;
        end
        if (written_cycle[addr] > last) last = written_cycle[addr];
      end
      done.push_back(last);
    end
    done.sort();
    if (done.size() < WARMUP_SAMPLES + 3) begin
      report_error($sformatf("overlap: %0d samples are too few", done.size()));
      return;
    end
    per_sample = real'(done[$] - done[WARMUP_SAMPLES]) / real'(done.size() - 1 - WARMUP_SAMPLES);
    $display("measure: overlap %.1f cycles per sample against a bound of %.1f (%.3f, limit %.2f)",
             per_sample, measure_value, per_sample / measure_value, measure_tolerance);
    if (per_sample > measure_value * measure_tolerance)
      report_error($sformatf(
                   "overlap: %.1f cycles per sample is more than %.2f times %.1f",
                   per_sample,
                   measure_tolerance,
                   measure_value
                   ));
  endtask

  task automatic report();
    case (measure_kind)
      "": ;
      "gather": report_gather();
      "overlap": report_overlap();
      default: report_error($sformatf("unknown measurement %s", measure_kind));
    endcase
  endtask

endmodule
