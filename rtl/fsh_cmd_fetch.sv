// Descriptor and table array fetch

module fsh_cmd_fetch
  import fsh_pkg::*;
#(
    parameter  int D_MAX      = DEFAULT_D_MAX,
    parameter  int F_MAX      = DEFAULT_F_MAX,
    localparam int RING_IDX_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Ring control
    input  logic                            regs_fetch_enable,
    input  logic [ADDR_W-BEAT_OFFSET_W-1:0] regs_fetch_ring_line,
    input  logic [          RING_IDX_W-1:0] regs_fetch_ring_size,
    input  logic [          RING_IDX_W-1:0] regs_fetch_ring_tail,
    input  logic                            regs_fetch_ring_clear,
    output logic [          RING_IDX_W-1:0] fetch_regs_ring_head,

    // Job accounting
    input  logic                 cq_fetch_room,
    output logic                 fetch_cq_launch,
    output logic                 fetch_cq_start_valid,
    output logic [    JOB_W-1:0] fetch_cq_start_job,
    output logic                 fetch_cq_tag_valid,
    output logic [    JOB_W-1:0] fetch_cq_tag_job,
    output logic [JOB_TAG_W-1:0] fetch_cq_tag,

    // Pin and unpin jobs waiting at the loader
    output logic                fetch_cq_barrier_valid,
    output logic                fetch_cq_barrier_rejected,
    output logic    [JOB_W-1:0] fetch_cq_barrier_job,
    output hotjob_t             fetch_cq_barrier,
    input  logic                cq_fetch_barrier_done,

    // Backward jobs wait for the earlier jobs to complete
    input logic cq_fetch_alone,
    input logic cq_fetch_last_end,

    // Control reads
    output logic   cmd_issue_creq_valid,
    input  logic   issue_cmd_creq_ready,
    output creq_t  cmd_issue_creq,
    input  logic   rob_ctl_resp_valid,
    // Beats are counted, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  cresp_t rob_ctl_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accepted control read addresses, tag bit 3 is always zero
    input logic                  issue_cmd_ar_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTRL_TAG_W-1:0] issue_cmd_ar_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Index fetch
    output logic                 cmd_idx_job_valid,
    input  logic                 idx_cmd_job_ready,
    output job_t                 cmd_idx_job,
    output logic                 cmd_idx_table_we,
    output logic                 cmd_idx_table_half,
    output logic   [TABLE_W-1:0] cmd_idx_table_index,
    output table_t               cmd_idx_table,
    input  logic   [        1:0] idx_cmd_half_free,

    // Output writer
    output logic cmd_ow_job_valid,
    input  logic ow_cmd_job_ready,
    output job_t cmd_ow_job,

    // Gradient unit
    output logic cmd_grad_job_valid,
    input  logic grad_cmd_job_ready,
    output job_t cmd_grad_job
);

  localparam int LINE_W = ADDR_W - BEAT_OFFSET_W;
  localparam int PAGE_LINES = 4096 / BEAT_BYTES;
  localparam int PAGE_LINE_W = $clog2(PAGE_LINES);
  localparam int COUNT_W = $clog2(PAGE_LINES) + 1;
  localparam int DIM_SHIFT = $clog2(DIM_STEP);
  localparam int IDX_TOKENS = 2;
  localparam int GRAD_TOKENS = 2;
  localparam int GRAD_LEVEL_W = $clog2(GRAD_TOKENS + 1);

  // Control read tag kinds
  localparam logic TAG_DESC = 1'b0;
  localparam logic TAG_TABLE = 1'b1;

  // Descriptor flags byte
  typedef struct packed {
    logic       zero;
    logic       hot_lookup;
    logic       dense_bf16;
    logic       dense_first;
    logic       out_bf16;
    logic       idx64;
    logic [1:0] mode;
  } flags_t;

  // Descriptor and table entry as they arrive, byte 0 in the low bits
  typedef struct packed {
    logic [63:0] table_addr;
    logic [63:0] out_addr;
    logic [63:0] dense_addr;
    logic [39:0] reserved;
    logic [7:0]  kind;
    logic [15:0] dim;
    flags_t      flags;
    logic [7:0]  tables;
    logic [15:0] batch;
    logic [31:0] tag;
  } desc_raw_t;

  typedef struct packed {
    logic [63:0] weight_addr;
    logic [63:0] offset_addr;
    logic [63:0] index_addr;
    logic [15:0] dim;
    logic [7:0]  reserved;
    logic [7:0]  format;
    logic [31:0] rows;
    logic [63:0] base;
  } entry_raw_t;

  // Checked descriptor, one per job slot
  typedef struct packed {
    err_e                err;
    logic                barrier;
    logic                backward;
    hot_job_e            hot_kind;
    logic [SAMPLE_W-1:0] batch;
    logic [FEAT_W-1:0]   tables;
    logic [DIM_W-1:0]    dim;
    mode_e               mode;
    logic                idx64;
    logic                out_bf16;
    logic                dense_first;
    logic                dense_bf16;
    logic                hot_lookup;
    logic [ADDR_W-1:0]   dense_addr;
    logic [ADDR_W-1:0]   out_addr;
    logic [LINE_W-1:0]   table_line;
  } desc_entry_t;

  typedef enum logic [2:0] {
    LD_IDLE,
    LD_READ,
    LD_HALF,
    LD_ISSUE,
    LD_WAIT,
    LD_TOKEN,
    LD_BARRIER,
    LD_HOLD
  } ld_state_e;

  // Only the alignment bits and the bits above the address width are checked
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic addr_bad(logic [63:0] addr);
    addr_bad = (addr[BEAT_OFFSET_W-1:0] != '0) || (addr[63:ADDR_W] != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ring position and launch
  logic        [          RING_IDX_W-1:0] ring_head_q;
  logic        [               JOB_W-1:0] launch_job_q;
  logic                                   launch_ok;
  logic                                   launch_take;
  logic        [              LINE_W-1:0] desc_line;

  // Control read request register
  logic                                   creq_valid_q;
  creq_t                                  creq_q;
  creq_t                                  creq_d;
  logic                                   creq_load;

  // Response capture
  logic                                   resp_take;
  logic                                   resp_valid_q;
  logic        [          CTRL_TAG_W-1:0] resp_tag_q;
  logic                                   resp_err_q;
  desc_raw_t                              resp_data_q;
  logic                                   resp_table;
  logic        [               JOB_W-1:0] resp_job;
  // Reserved fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  desc_raw_t                              desc_raw;
  entry_raw_t                             entry_raw;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor check and store
  logic                                   desc_arrive;
  logic                                   desc_kind_barrier;
  logic                                   desc_kind_backward;
  logic                                   out_invalid;
  logic                                   gather_invalid;
  logic                                   list_invalid;
  logic                                   desc_invalid;
  err_e                                   desc_err;
  desc_entry_t                            desc_wr_entry;
  desc_entry_t                            desc_rd_entry;
  logic                                   desc_rd_en;
  logic        [            MAX_JOBS-1:0] desc_pending_q;
  logic        [            MAX_JOBS-1:0] desc_ready_q;
  logic                                   barrier_q;
  logic                                   ld_release;

  // Table entry check and write
  logic                                   tbl_arrive;
  logic                                   entry_invalid;
  logic        [                    15:0] ld_dim_bytes;
  logic                                   tbl_we_q;
  logic                                   tbl_half_q;
  logic        [             TABLE_W-1:0] tbl_index_q;
  table_t                                 tbl_data_q;
  logic        [             COUNT_W-1:0] tbl_count_q;

  // Table array loader
  ld_state_e                              ld_state_q;
  logic        [               JOB_W-1:0] ld_job_q;
  // The pin or unpin flag is taken from the descriptor RAM output instead
  /* verilator lint_off UNUSEDSIGNAL */
  desc_entry_t                            ld_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   ld_half_q;
  logic                                   ld_claimed_q;
  logic        [              LINE_W-1:0] ld_line_q;
  logic        [             COUNT_W-1:0] ld_remaining_q;
  logic                                   ld_rd_err_q;
  logic                                   ld_invalid_q;
  logic        [             COUNT_W-1:0] page_room;
  logic        [             COUNT_W-1:0] burst_beats;
  logic                                   burst_take;
  logic                                   half_take;
  logic        [                     1:0] half_busy_q;
  logic                                   handoff_valid_q;
  logic                                   handoff_half_q;

  // Job tokens
  err_e                                   job_err;
  job_t                                   job_token;
  logic                                   token_go;
  logic                                   idx_push_ready;
  logic                                   ow_push_ready;
  logic                                   grad_push_ready;
  // Token queue levels are for the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(IDX_TOKENS+1)-1:0] idx_job_level;
  logic        [        GRAD_LEVEL_W-1:0] grad_job_level;
  logic        [  $clog2(MAX_JOBS+1)-1:0] ow_job_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Launch a descriptor read when the ring has work and a job may start. Only
  // one descriptor read is outstanding at a time, because a pin, unpin or
  // backward job found in it must stop the next fetch.
  assign launch_ok = regs_fetch_enable & (ring_head_q != regs_fetch_ring_tail) & cq_fetch_room &
      (desc_pending_q == '0) & ~barrier_q;
  assign creq_load = ~creq_valid_q | issue_cmd_creq_ready;
  assign burst_take = (ld_state_q == LD_ISSUE) & creq_load;
  assign launch_take = launch_ok & creq_load & (ld_state_q != LD_ISSUE);
  assign desc_line = regs_fetch_ring_line + LINE_W'(ring_head_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q  <= '0;
      launch_job_q <= '0;
    end else begin
      if (regs_fetch_ring_clear) begin
        ring_head_q <= '0;
      end else if (launch_take) begin
        ring_head_q <= (ring_head_q == regs_fetch_ring_size - RING_IDX_W'(1)) ? '0 :
            ring_head_q + RING_IDX_W'(1);
      end
      if (launch_take) begin
        launch_job_q <= launch_job_q + JOB_W'(1);
      end
    end
  end

  // Size the next table burst, at most 16 beats and never across 4 KB
  assign page_room = COUNT_W'(PAGE_LINES) - COUNT_W'(ld_line_q[PAGE_LINE_W-1:0]);

  always_comb begin
    burst_beats = COUNT_W'(CTRL_MAX_BEATS);
    if (ld_remaining_q < burst_beats) begin
      burst_beats = ld_remaining_q;
    end
    if (page_room < burst_beats) begin
      burst_beats = page_room;
    end
  end

  // Table bursts go ahead of descriptor reads
  always_comb begin
    if (ld_state_q == LD_ISSUE) begin
      creq_d.tag  = CTRL_TAG_W'({TAG_TABLE, ld_job_q});
      creq_d.addr = {ld_line_q, {BEAT_OFFSET_W{1'b0}}};
      creq_d.len  = AXI_LEN_W'(burst_beats - COUNT_W'(1));
    end else begin
      creq_d.tag  = CTRL_TAG_W'({TAG_DESC, launch_job_q});
      creq_d.addr = {desc_line, {BEAT_OFFSET_W{1'b0}}};
      creq_d.len  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creq_valid_q <= 1'b0;
    end else if (creq_load) begin
      creq_valid_q <= burst_take | launch_take;
    end
  end

  always_ff @(posedge clk) begin
    if (burst_take || launch_take) begin
      creq_q <= creq_d;
    end
  end

  assign cmd_issue_creq_valid = creq_valid_q;
  assign cmd_issue_creq = creq_q;

  // Capture own control responses
  assign resp_take = rob_ctl_resp_valid & (rob_ctl_resp.requester == CREQ_CMD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= resp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_take) begin
      resp_tag_q  <= rob_ctl_resp.tag;
      resp_err_q  <= rob_ctl_resp.err;
      resp_data_q <= desc_raw_t'(rob_ctl_resp.data[$bits(desc_raw_t)-1:0]);
    end
  end

  assign resp_table = resp_tag_q[JOB_W];
  assign resp_job = resp_tag_q[JOB_W-1:0];
  assign desc_raw = resp_data_q;
  assign entry_raw = entry_raw_t'(resp_data_q);

  // Check the descriptor
  assign desc_arrive = resp_valid_q & ~resp_table & desc_pending_q[resp_job];

  always_comb begin
    gather_invalid = (desc_raw.batch == '0) || (desc_raw.tables == '0) ||
        (desc_raw.tables > 8'(F_MAX - 1)) || (desc_raw.dim[DIM_SHIFT-1:0] != '0) ||
        (desc_raw.dim < 16'(DIM_STEP)) || (desc_raw.dim > 16'(D_MAX)) ||
        (desc_raw.flags.mode == 2'd3) || desc_raw.flags.zero ||
        addr_bad(desc_raw.dense_addr) || addr_bad(desc_raw.table_addr);
    out_invalid = addr_bad(desc_raw.out_addr);
    list_invalid = (desc_raw.batch == '0) || addr_bad(desc_raw.table_addr);
    case (desc_raw.kind)
      KIND_GATHER: desc_invalid = gather_invalid | out_invalid;
      KIND_BACKWARD: desc_invalid = gather_invalid;
      KIND_PIN, KIND_UNPIN: desc_invalid = list_invalid;
      KIND_UNPIN_ALL: desc_invalid = 1'b0;
      default: desc_invalid = 1'b1;
    endcase
    if (resp_err_q) begin
      desc_err = ERR_DESC;
    end else if (desc_invalid) begin
      desc_err = ERR_DESC_INVALID;
    end else begin
      desc_err = ERR_NONE;
    end
  end

  // A failed read leaves the kind unknown, so the job is rejected as a gather job
  assign desc_kind_barrier = ~resp_err_q & (desc_raw.kind inside {KIND_PIN, KIND_UNPIN,
                                                                  KIND_UNPIN_ALL});
  assign desc_kind_backward = ~resp_err_q & (desc_raw.kind == KIND_BACKWARD);

  always_comb begin
    desc_wr_entry.err         = desc_err;
    desc_wr_entry.barrier     = desc_kind_barrier;
    desc_wr_entry.backward    = desc_kind_backward;
    desc_wr_entry.hot_kind    = hot_job_e'(desc_raw.kind[1:0] - 2'd1);
    desc_wr_entry.batch       = desc_raw.batch;
    desc_wr_entry.tables      = desc_raw.tables[FEAT_W-1:0];
    desc_wr_entry.dim         = DIM_W'(desc_raw.dim[DIM_SHIFT+:DIM_W+1] - (DIM_W + 1)'(1));
    desc_wr_entry.mode        = mode_e'(desc_raw.flags.mode);
    desc_wr_entry.idx64       = desc_raw.flags.idx64;
    desc_wr_entry.out_bf16    = desc_raw.flags.out_bf16;
    desc_wr_entry.dense_first = desc_raw.flags.dense_first;
    desc_wr_entry.dense_bf16  = desc_raw.flags.dense_bf16;
    desc_wr_entry.hot_lookup  = desc_raw.flags.hot_lookup;
    desc_wr_entry.dense_addr  = desc_raw.dense_addr[ADDR_W-1:0];
    desc_wr_entry.out_addr    = desc_raw.out_addr[ADDR_W-1:0];
    desc_wr_entry.table_line  = desc_raw.table_addr[ADDR_W-1:BEAT_OFFSET_W];

    // Drop the fields a backward job ignores
    if (desc_kind_backward) begin
      desc_wr_entry.out_bf16    = 1'b0;
      desc_wr_entry.dense_first = 1'b0;
      desc_wr_entry.hot_lookup  = 1'b0;
      desc_wr_entry.out_addr    = '0;
    end
  end

  fsh_ram_1r1w #(
      .WIDTH($bits(desc_entry_t)),
      .DEPTH(MAX_JOBS)
  ) u_desc_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (desc_arrive),
      .wr_addr(resp_job),
      .wr_data(desc_wr_entry),
      .rd_en  (desc_rd_en),
      .rd_addr(ld_job_q),
      .rd_data(desc_rd_entry)
  );

  // A tag with the read error is unknown and reported as zero
  assign fetch_cq_tag_valid = desc_arrive;
  assign fetch_cq_tag_job = resp_job;
  assign fetch_cq_tag = (desc_err == ERR_DESC) ? '0 : desc_raw.tag;

  // Check the table entry
  assign tbl_arrive = resp_valid_q & resp_table & ((ld_state_q == LD_ISSUE) ||
      (ld_state_q == LD_WAIT)) & (tbl_count_q != COUNT_W'(ld_entry_q.tables));
  assign ld_dim_bytes = 16'({(DIM_W + 1)'(ld_entry_q.dim) + (DIM_W + 1)'(1), {DIM_SHIFT{1'b0}}});

  always_comb begin
    entry_invalid = (entry_raw.format > 8'(FMT_FP8_E5M2)) || (entry_raw.dim != ld_dim_bytes) ||
        addr_bad(entry_raw.base) || addr_bad(entry_raw.index_addr) ||
        addr_bad(entry_raw.offset_addr) ||
        ((ld_entry_q.mode == MODE_WSUM) && addr_bad(entry_raw.weight_addr)) ||
        (ld_entry_q.backward && (entry_raw.format != 8'(FMT_FP32)));
  end

  // Write the table RAM of the index fetch, one entry per beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_we_q <= 1'b0;
    end else begin
      tbl_we_q <= tbl_arrive;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_arrive) begin
      tbl_half_q             <= ld_half_q;
      tbl_index_q            <= tbl_count_q[TABLE_W-1:0];
      tbl_data_q.base        <= entry_raw.base[ADDR_W-1:0];
      tbl_data_q.rows        <= entry_raw.rows;
      tbl_data_q.fmt         <= fmt_e'(entry_raw.format[2:0]);
      tbl_data_q.index_addr  <= entry_raw.index_addr[ADDR_W-1:0];
      tbl_data_q.offset_addr <= entry_raw.offset_addr[ADDR_W-1:0];
      tbl_data_q.weight_addr <= entry_raw.weight_addr[ADDR_W-1:0];
    end
  end

  assign cmd_idx_table_we = tbl_we_q;
  assign cmd_idx_table_half = tbl_half_q;
  assign cmd_idx_table_index = tbl_index_q;
  assign cmd_idx_table = tbl_data_q;

  // Track descriptors per job slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pending_q <= '0;
      desc_ready_q   <= '0;
    end else begin
      for (int j = 0; j < MAX_JOBS; j++) begin
        if (launch_take && (launch_job_q == JOB_W'(j))) begin
          desc_pending_q[j] <= 1'b1;
        end else if (desc_arrive && (resp_job == JOB_W'(j))) begin
          desc_pending_q[j] <= 1'b0;
        end
        if (desc_arrive && (resp_job == JOB_W'(j))) begin
          desc_ready_q[j] <= 1'b1;
        end else if (ld_release && (ld_job_q == JOB_W'(j))) begin
          desc_ready_q[j] <= 1'b0;
        end
      end
    end
  end

  // Hold further fetches from a pin, unpin or backward descriptor until its
  // entry is written. No later job is launched meanwhile, so the backward job
  // is the last one in flight when its entry is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_q <= 1'b0;
    end else if (desc_arrive && (desc_kind_barrier || desc_kind_backward)) begin
      barrier_q <= 1'b1;
    end else if (cq_fetch_barrier_done || cq_fetch_last_end) begin
      barrier_q <= 1'b0;
    end
  end

  // Load table arrays one job at a time in ring order
  assign desc_rd_en = (ld_state_q == LD_IDLE) & desc_ready_q[ld_job_q];
  assign half_take = (ld_state_q == LD_HALF) & idx_cmd_half_free[ld_half_q] &
      ~half_busy_q[ld_half_q];

  always_comb begin
    if (ld_entry_q.err != ERR_NONE) begin
      job_err = ld_entry_q.err;
    end else if (ld_rd_err_q) begin
      job_err = ERR_DESC;
    end else if (ld_invalid_q) begin
      job_err = ERR_DESC_INVALID;
    end else begin
      job_err = ERR_NONE;
    end
  end

  assign token_go = (ld_state_q == LD_TOKEN) & ow_push_ready &
      ((job_err != ERR_NONE) | (idx_push_ready & (~ld_entry_q.backward | grad_push_ready)));
  assign ld_release = token_go | ((ld_state_q == LD_BARRIER) & cq_fetch_barrier_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state_q     <= LD_IDLE;
      ld_job_q       <= '0;
      ld_half_q      <= 1'b0;
      ld_claimed_q   <= 1'b0;
      ld_remaining_q <= '0;
      ld_rd_err_q    <= 1'b0;
      ld_invalid_q   <= 1'b0;
      tbl_count_q    <= '0;
    end else begin
      case (ld_state_q)
        LD_IDLE: begin
          if (desc_rd_en) begin
            ld_state_q <= LD_READ;
          end
        end
        LD_READ: begin
          ld_claimed_q   <= 1'b0;
          ld_remaining_q <= COUNT_W'(desc_rd_entry.tables);
          ld_rd_err_q    <= 1'b0;
          ld_invalid_q   <= 1'b0;
          tbl_count_q    <= '0;
          if (desc_rd_entry.barrier) begin
            ld_state_q <= LD_BARRIER;
          end else if (desc_rd_entry.err != ERR_NONE) begin
            ld_state_q <= LD_TOKEN;
          end else if (desc_rd_entry.backward) begin
            ld_state_q <= LD_HOLD;
          end else begin
            ld_state_q <= LD_HALF;
          end
        end
        LD_HOLD: begin
          if (cq_fetch_alone) begin
            ld_state_q <= LD_HALF;
          end
        end
        LD_HALF: begin
          if (half_take) begin
            ld_claimed_q <= 1'b1;
            ld_state_q   <= LD_ISSUE;
          end
        end
        LD_ISSUE: begin
          if (burst_take) begin
            ld_remaining_q <= ld_remaining_q - burst_beats;
            if (ld_remaining_q == burst_beats) begin
              ld_state_q <= LD_WAIT;
            end
          end
        end
        LD_WAIT: begin
          if (tbl_count_q == COUNT_W'(ld_entry_q.tables)) begin
            ld_state_q <= LD_TOKEN;
          end
        end
        LD_TOKEN: begin
          if (token_go) begin
            ld_job_q   <= ld_job_q + JOB_W'(1);
            ld_state_q <= LD_IDLE;
            if (job_err == ERR_NONE) begin
              ld_half_q <= ~ld_half_q;
            end
          end
        end
        LD_BARRIER: begin
          if (cq_fetch_barrier_done) begin
            ld_job_q   <= ld_job_q + JOB_W'(1);
            ld_state_q <= LD_IDLE;
          end
        end
        default: ld_state_q <= LD_IDLE;
      endcase

      // Count table beats and gather their errors
      if (tbl_arrive) begin
        tbl_count_q  <= tbl_count_q + COUNT_W'(1);
        ld_rd_err_q  <= ld_rd_err_q | resp_err_q;
        ld_invalid_q <= ld_invalid_q | entry_invalid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ld_state_q == LD_READ) begin
      ld_entry_q <= desc_rd_entry;
    end
    if (half_take) begin
      ld_line_q <= ld_entry_q.table_line;
    end else if (burst_take) begin
      ld_line_q <= ld_line_q + LINE_W'(burst_beats);
    end
  end

  // Table RAM halves owned by the loader. A half handed to the index fetch
  // is released one cycle after the handshake so that the index fetch has
  // a cycle to clear its free flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_busy_q     <= '0;
      handoff_valid_q <= 1'b0;
    end else begin
      handoff_valid_q <= cmd_idx_job_valid & idx_cmd_job_ready;
      for (int h = 0; h < 2; h++) begin
        if (half_take && (ld_half_q == 1'(h))) begin
          half_busy_q[h] <= 1'b1;
        end else if (handoff_valid_q && (handoff_half_q == 1'(h))) begin
          half_busy_q[h] <= 1'b0;
        end else if (token_go && (job_err != ERR_NONE) && ld_claimed_q &&
                     (ld_half_q == 1'(h))) begin
          half_busy_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_idx_job_valid && idx_cmd_job_ready) begin
      handoff_half_q <= cmd_idx_job.table_half;
    end
  end

  // Form the job token, a rejected job carries only its slot and error
  always_comb begin
    job_token = '0;
    job_token.job = ld_job_q;
    if (job_err != ERR_NONE) begin
      job_token.rejected = 1'b1;
      job_token.err      = job_err;
    end else begin
      job_token.err          = ERR_NONE;
      job_token.batch        = ld_entry_q.batch;
      job_token.last_feature = ld_entry_q.tables;
      job_token.dim          = ld_entry_q.dim;
      job_token.mode         = ld_entry_q.mode;
      job_token.idx64        = ld_entry_q.idx64;
      job_token.out_bf16     = ld_entry_q.out_bf16;
      job_token.dense_first  = ld_entry_q.dense_first;
      job_token.dense_bf16   = ld_entry_q.dense_bf16;
      job_token.hot_lookup   = ld_entry_q.hot_lookup;
      job_token.backward     = ld_entry_q.backward;
      job_token.table_half   = ld_half_q;
      job_token.dense_addr   = ld_entry_q.dense_addr;
      job_token.out_addr     = ld_entry_q.out_addr;
    end
  end

  fsh_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(IDX_TOKENS)
  ) u_idx_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(token_go && (job_err == ERR_NONE)),
      .push_ready(idx_push_ready),
      .push_data (job_token),
      .pop_valid (cmd_idx_job_valid),
      .pop_ready (idx_cmd_job_ready),
      .pop_data  (cmd_idx_job),
      .level     (idx_job_level)
  );

  fsh_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(GRAD_TOKENS)
  ) u_grad_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(token_go && (job_err == ERR_NONE) && ld_entry_q.backward),
      .push_ready(grad_push_ready),
      .push_data (job_token),
      .pop_valid (cmd_grad_job_valid),
      .pop_ready (grad_cmd_job_ready),
      .pop_data  (cmd_grad_job),
      .level     (grad_job_level)
  );

  fsh_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(MAX_JOBS)
  ) u_ow_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(token_go),
      .push_ready(ow_push_ready),
      .push_data (job_token),
      .pop_valid (cmd_ow_job_valid),
      .pop_ready (ow_cmd_job_ready),
      .pop_data  (cmd_ow_job),
      .level     (ow_job_level)
  );

  // Job accounting outputs
  assign fetch_regs_ring_head = ring_head_q;
  assign fetch_cq_launch = launch_take;

  // Pin or unpin job at the loader, with the list address rebuilt from its line
  assign fetch_cq_barrier_valid = (ld_state_q == LD_BARRIER);
  assign fetch_cq_barrier_rejected = (ld_entry_q.err != ERR_NONE);
  assign fetch_cq_barrier_job = ld_job_q;
  assign fetch_cq_barrier.kind = ld_entry_q.hot_kind;
  assign fetch_cq_barrier.count = ld_entry_q.batch;
  assign fetch_cq_barrier.list_addr = {ld_entry_q.table_line, {BEAT_OFFSET_W{1'b0}}};

  // Stamp the job whose descriptor address was accepted on port 0
  assign fetch_cq_start_valid = issue_cmd_ar_valid & (issue_cmd_ar_tag[JOB_W] == TAG_DESC);
  assign fetch_cq_start_job = issue_cmd_ar_tag[JOB_W-1:0];

endmodule
