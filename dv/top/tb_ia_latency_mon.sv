// Interaction latency monitor

module tb_ia_latency_mon
  import fsh_pkg::*;
  import fsh_spec_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N
) (
    input logic  clk,
    input logic  rst_n,
    input logic  pool_spad_valid,
    input logic  spad_pool_ready,
    input pvec_t pool_spad_vec,
    input logic  spad_ia_start_valid,
    input logic  buffer_row_write
);

  localparam int SPEC_K = spec_latency_k(ARRAY_N);

  fsh_spec_k_check #(
      .ARRAY_N(ARRAY_N),
      .NAME   ("tb_ia_latency_mon")
  ) u_spec_k_check ();

  typedef struct {
    longint     start;
    longint     due;
    longint     quiet_until;
    int         features;
    int         dim;
    int         job;
    int sample;
  } start_t;

  start_t pending[$];
  int unsigned chunks_written[int];
  longint cycle;
  int samples_checked;
  int start_token_offsets;

  function automatic int tiles(int features);
    int blocks;
    int count;
    blocks = (features + ARRAY_N - 1) / ARRAY_N;
    count  = blocks * (blocks + 1) / 2;
    if (features % ARRAY_N == 1) count--;
    return count;
  endfunction

  function automatic longint latency(int features, int dim);
    return longint'(tiles(features)) * dim + (features - 2) % ARRAY_N + SPEC_K;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      chunks_written.delete();
    end else begin
      cycle++;

      // Count pooled-vector chunks until the sample is complete
      if (pool_spad_valid && spad_pool_ready) begin
        int key;
        int features;
        int dim;
        key = {int'(pool_spad_vec.meta.job), 16'(pool_spad_vec.meta.sample)};
        features = int'(pool_spad_vec.meta.last_feature) + 1;
        dim = int'(dim_value(pool_spad_vec.meta.dim));
        chunks_written[key] = chunks_written.exists(key) ? chunks_written[key] + 1 : 1;
        if (chunks_written[key] == features * ((dim + 63) / 64)) begin
          start_t entry;
          entry.start = cycle;
          entry.due = cycle + latency(features, dim);
          // The next sample's first tile takes at least DIM_STEP cycles, whatever its job
          entry.quiet_until = entry.due + DIM_STEP - (features - 2) % ARRAY_N - 1;
          entry.features = features;
          entry.dim = dim;
          entry.job = int'(pool_spad_vec.meta.job);
          entry.sample = int'(pool_spad_vec.meta.sample);
          pending.push_back(entry);
          chunks_written.delete(key);
          if (!spad_ia_start_valid) start_token_offsets++;
        end
      end

      // The last output-buffer write lands exactly at the formula
      if (pending.size() != 0) begin
        if (cycle == pending[0].due && !buffer_row_write)
          report_error($sformatf(
                       "interaction latency: job slot %0d sample %0d F %0d D %0d has no output-buffer write %0d cycles after its last pooled vector",
                       pending[0].job,
                       pending[0].sample,
                       pending[0].features,
                       pending[0].dim,
                       pending[0].due - pending[0].start
                       ));

        // The next sample cannot write before its first tile ends
        if (cycle > pending[0].due && cycle <= pending[0].quiet_until && buffer_row_write)
          report_error($sformatf(
                       "interaction latency: job slot %0d sample %0d F %0d D %0d still writing %0d cycles after the formula",
                       pending[0].job,
                       pending[0].sample,
                       pending[0].features,
                       pending[0].dim,
                       cycle - pending[0].due
                       ));
        if (cycle >= pending[0].quiet_until) begin
          void'(pending.pop_front());
          samples_checked++;
        end
      end
    end
  end

  final begin
    $display("top: interaction latency checked on %0d samples (specification K %0d)",
             samples_checked, SPEC_K);
    if (start_token_offsets != 0)
      $display(
          "top: note: %0d sample start tokens were not in the cycle of the completing write",
          start_token_offsets
      );
  end

endmodule
