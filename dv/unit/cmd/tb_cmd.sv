// Command processor testbench

module tb_cmd
  import fsh_pkg::*;
  import tb_cmd_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT,
    parameter int ARRAY_N      = DEFAULT_ARRAY_N,
    parameter int D_MAX        = DEFAULT_D_MAX,
    parameter int F_MAX        = DEFAULT_F_MAX,
    parameter int HOT_SETS     = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS     = DEFAULT_HOT_WAYS,
    parameter int HOT_BEATS    = DEFAULT_HOT_BEATS,
    parameter int GRAD_WORDS   = DEFAULT_GRAD_WORDS,
    parameter int GRAD_SETS    = DEFAULT_GRAD_SETS,
    parameter int GRAD_WAYS    = DEFAULT_GRAD_WAYS
);

  localparam time TIMEOUT = 40ms;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD0 = 12'h004;
  localparam logic [11:0] REG_BUILD1 = 12'h008;
  localparam logic [11:0] REG_BUILD2 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_BUILD3 = 12'h018;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [11:0] REG_RING_SIZE = 12'h028;
  localparam logic [11:0] REG_RING_TAIL = 12'h02C;
  localparam logic [11:0] REG_RING_HEAD = 12'h030;
  localparam logic [11:0] REG_CQ_COUNT = 12'h040;
  localparam logic [11:0] REG_CQ_TAG = 12'h044;
  localparam logic [11:0] REG_CQ_INFO = 12'h048;
  localparam logic [11:0] REG_CQ_ERR_SAMPLE = 12'h04C;
  localparam logic [11:0] REG_CQ_POISONED = 12'h050;
  localparam logic [11:0] REG_CQ_START_LO = 12'h054;
  localparam logic [11:0] REG_CQ_START_HI = 12'h058;
  localparam logic [11:0] REG_CQ_END_LO = 12'h05C;
  localparam logic [11:0] REG_CQ_END_HI = 12'h060;
  localparam logic [11:0] REG_CQ_POP = 12'h064;
  localparam logic [11:0] REG_ECC_INJECT = 12'h070;
  localparam logic [11:0] REG_ECC_CORRECTED = 12'h074;
  localparam logic [11:0] REG_ECC_UNCORRECTED = 12'h078;
  localparam logic [11:0] REG_CYCLE_LO = 12'h080;
  localparam logic [11:0] REG_CYCLE_HI = 12'h084;
  localparam logic [11:0] REG_HOT_LOOKUPS = 12'h090;
  localparam logic [11:0] REG_HOT_INJECT = 12'h0AC;
  localparam logic [11:0] REG_GRAD_CONTRIB = 12'h0B0;
  localparam logic [11:0] REG_GRAD_INJECT = 12'h0D0;
  localparam logic [11:0] REG_HOT_UPDATED = 12'h0D4;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_STOP = 32'h2;
  localparam logic [31:0] CTRL_IRQ_EN = 32'h4;

  // Fault kinds for the descriptor checks
  typedef enum int {
    F_NONE,
    F_BATCH_ZERO,
    F_TABLES_ZERO,
    F_TABLES_FMAX,
    F_TABLES_255,
    F_DIM_ZERO,
    F_DIM_8,
    F_DIM_ODD,
    F_DIM_OVER,
    F_MODE_3,
    F_FLAG_6,
    F_FLAG_7,
    F_DENSE_ALIGN,
    F_DENSE_HIGH,
    F_OUT_ALIGN,
    F_OUT_HIGH,
    F_TABLE_ALIGN,
    F_TABLE_HIGH,
    F_FORMAT_7,
    F_FORMAT_255,
    F_ENTRY_DIM,
    F_BASE_ALIGN,
    F_BASE_HIGH,
    F_INDEX_ALIGN,
    F_INDEX_HIGH,
    F_OFFSET_ALIGN,
    F_OFFSET_HIGH,
    F_WEIGHT_ALIGN_WSUM,
    F_WEIGHT_HIGH_WSUM,
    F_WEIGHT_BAD_SUM,
    F_DESC_READ,
    F_DESC_READ_INVALID,
    F_TABLE_READ_FIRST,
    F_TABLE_READ_MID,
    F_TABLE_READ_LAST,
    F_TABLE_READ_INVALID,
    F_LIMITS,
    F_SMALLEST,
    F_KIND_5,
    F_KIND_255,
    F_LIST_BATCH_ZERO,
    F_LIST_ALIGN,
    F_LIST_HIGH,
    F_UNPIN_ALL_ODD,
    F_BW_OK,
    F_BW_FORMAT,
    F_BW_FORMAT_7,
    F_BW_OUT_IGNORED,
    F_BW_FLAGS_IGNORED,
    F_BW_BATCH_ZERO,
    F_BW_DENSE_ALIGN,
    F_BW_MODE_3,
    F_BW_TABLES_FMAX,
    F_BW_ENTRY_DIM,
    F_KINDS
  } fault_e;

  // Counters that a write clears, by hot_cnt_e position
  localparam bit CLEARABLE[HOT_COUNTERS] = '{1, 1, 0, 0, 1, 1, 1, 1};

  // BUILD3 fields
  localparam logic [31:0] BUILD3_VALUE = {4'b0, 4'(GRAD_WAYS), 8'(GRAD_SETS), 16'(GRAD_WORDS)};

  // Clock, reset and the cycle counter copy
  logic clk = 1'b0;
  logic rst_raw_n = 1'b1;
  logic rst_n;

  always #5 clk = ~clk;

  fsh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_raw_n),
      .rst_n_out(rst_n)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_cycle <= 0;
    else tb_cycle <= tb_cycle + 1;
  end

  // Register slave
  logic                                                 s_axil_awvalid = 1'b0;
  logic                                                 s_axil_awready;
  logic         [             11:0]                     s_axil_awaddr = '0;
  logic                                                 s_axil_wvalid = 1'b0;
  logic                                                 s_axil_wready;
  logic         [             31:0]                     s_axil_wdata = '0;
  logic         [              3:0]                     s_axil_wstrb = '0;
  logic                                                 s_axil_bvalid;
  logic                                                 s_axil_bready = 1'b0;
  logic         [              1:0]                     s_axil_bresp;
  logic                                                 s_axil_arvalid = 1'b0;
  logic                                                 s_axil_arready;
  logic         [             11:0]                     s_axil_araddr = '0;
  logic                                                 s_axil_rvalid;
  logic                                                 s_axil_rready = 1'b0;
  logic         [             31:0]                     s_axil_rdata;
  logic         [              1:0]                     s_axil_rresp;
  logic                                                 irq;

  // Unit interfaces
  logic                                                 creq_valid;
  logic                                                 creq_ready;
  creq_t                                                creq;
  logic                                                 ar_valid;
  logic         [   CTRL_TAG_W-1:0]                     ar_tag;
  logic                                                 resp_valid;
  cresp_t                                               resp;
  logic                                                 idx_job_valid;
  logic                                                 idx_job_ready;
  job_t                                                 idx_job;
  logic                                                 table_we;
  logic                                                 table_half;
  logic         [      TABLE_W-1:0]                     table_index;
  table_t                                               table_entry;
  logic         [              1:0]                     half_free;
  logic                                                 ow_job_valid;
  logic                                                 ow_job_ready;
  job_t                                                 ow_job;
  logic                                                 end_valid;
  jend_t                                                end_token;
  logic         [      STAMP_W-1:0]                     cmd_cycle;

  // Scratchpad side
  logic                                                 inject_arm;
  logic                                                 inject_two;
  logic         [              6:0]                     inject_bit0;
  logic         [              6:0]                     inject_bit1;
  logic                                                 inject_done = 1'b0;
  logic         [             31:0]                     ecc_corrected = '0;
  logic         [             31:0]                     ecc_uncorrected = '0;
  logic         [              1:0]                     ecc_clear;
  logic                                                 rob_stray = 1'b0;
  logic                                                 ow_stray = 1'b0;
  int                                                   clear_pulses           [2];
  bit                                                   ecc_increment = 0;

  // Hot-row cache side
  logic                                                 hot_job_valid;
  logic                                                 hot_job_ready;
  hotjob_t                                              hot_job;
  logic                                                 hot_end_valid;
  hotend_t                                              hot_end;
  logic                                                 hot_creq_valid;
  logic                                                 hot_creq_ready;
  creq_t                                                hot_creq;
  logic         [ HOT_COUNTERS-1:0][ HOT_COUNTER_W-1:0] hot_count;
  logic         [ HOT_COUNTERS-1:0]                     hot_count_clear;
  logic                                                 hot_inject_arm;
  hot_inject_t                                          hot_inject;
  logic                                                 hot_inject_done = 1'b0;

  // Gradient unit side
  logic                                                 grad_job_valid;
  logic                                                 grad_job_ready;
  job_t                                                 grad_job;
  logic         [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] grad_count;
  logic         [GRAD_COUNTERS-1:0]                     grad_count_clear;
  logic                                                 grad_inject_arm;
  grad_inject_t                                         grad_inject;
  logic                                                 grad_inject_done;

  fsh_cmd #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT),
      .ARRAY_N     (ARRAY_N),
      .D_MAX       (D_MAX),
      .F_MAX       (F_MAX),
      .HOT_SETS    (HOT_SETS),
      .HOT_WAYS    (HOT_WAYS),
      .HOT_BEATS   (HOT_BEATS),
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .irq                     (irq),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (3'b000),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (3'b000),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .cmd_issue_creq_valid    (creq_valid),
      .issue_cmd_creq_ready    (creq_ready),
      .cmd_issue_creq          (creq),
      .rob_ctl_resp_valid      (resp_valid),
      .rob_ctl_resp            (resp),
      .issue_cmd_ar_valid      (ar_valid),
      .issue_cmd_ar_tag        (ar_tag),
      .cmd_idx_job_valid       (idx_job_valid),
      .idx_cmd_job_ready       (idx_job_ready),
      .cmd_idx_job             (idx_job),
      .cmd_idx_table_we        (table_we),
      .cmd_idx_table_half      (table_half),
      .cmd_idx_table_index     (table_index),
      .cmd_idx_table           (table_entry),
      .idx_cmd_half_free       (half_free),
      .cmd_ow_job_valid        (ow_job_valid),
      .ow_cmd_job_ready        (ow_job_ready),
      .cmd_ow_job              (ow_job),
      .ow_cmd_end_valid        (end_valid),
      .ow_cmd_end              (end_token),
      .cmd_ow_cycle            (cmd_cycle),
      .cmd_spad_inject_arm     (inject_arm),
      .cmd_spad_inject_two     (inject_two),
      .cmd_spad_inject_bit0    (inject_bit0),
      .cmd_spad_inject_bit1    (inject_bit1),
      .spad_cmd_inject_done    (inject_done),
      .spad_cmd_ecc_corrected  (ecc_corrected),
      .spad_cmd_ecc_uncorrected(ecc_uncorrected),
      .cmd_spad_ecc_clear      (ecc_clear),
      .cmd_hot_job_valid       (hot_job_valid),
      .hot_cmd_job_ready       (hot_job_ready),
      .cmd_hot_job             (hot_job),
      .hot_cmd_end_valid       (hot_end_valid),
      .hot_cmd_end             (hot_end),
      .hot_cmd_creq_valid      (hot_creq_valid),
      .cmd_hot_creq_ready      (hot_creq_ready),
      .hot_cmd_creq            (hot_creq),
      .hot_cmd_count           (hot_count),
      .cmd_hot_count_clear     (hot_count_clear),
      .cmd_hot_inject_arm      (hot_inject_arm),
      .cmd_hot_inject          (hot_inject),
      .hot_cmd_inject_done     (hot_inject_done),
      .cmd_grad_job_valid      (grad_job_valid),
      .grad_cmd_job_ready      (grad_job_ready),
      .cmd_grad_job            (grad_job),
      .grad_cmd_count          (grad_count),
      .cmd_grad_count_clear    (grad_count_clear),
      .cmd_grad_inject_arm     (grad_inject_arm),
      .cmd_grad_inject         (grad_inject),
      .grad_cmd_inject_done    (grad_inject_done),
      .rob_cmd_stray           (rob_stray),
      .ow_cmd_stray            (ow_stray)
  );

  tb_cmd_creq u_creq (
      .clk       (clk),
      .rst_n     (rst_n),
      .creq_valid(creq_valid),
      .creq_ready(creq_ready),
      .creq      (creq),
      .resp_valid(resp_valid),
      .resp      (resp),
      .ar_valid  (ar_valid),
      .ar_tag    (ar_tag)
  );

  tb_cmd_idx u_idx (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (idx_job_valid),
      .job_ready  (idx_job_ready),
      .job        (idx_job),
      .table_we   (table_we),
      .table_half (table_half),
      .table_index(table_index),
      .table_entry(table_entry),
      .half_free  (half_free)
  );

  tb_cmd_ow u_ow (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(ow_job_valid),
      .job_ready(ow_job_ready),
      .job      (ow_job),
      .end_valid(end_valid),
      .end_token(end_token),
      .cycle    (cmd_cycle)
  );

  tb_cmd_hot u_hot (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (hot_job_valid),
      .job_ready  (hot_job_ready),
      .job        (hot_job),
      .end_valid  (hot_end_valid),
      .end_token  (hot_end),
      .creq_valid (hot_creq_valid),
      .creq_ready (hot_creq_ready),
      .creq       (hot_creq),
      .resp_valid (resp_valid),
      .resp       (resp),
      .cycle      (cmd_cycle),
      .count      (hot_count),
      .count_clear(hot_count_clear)
  );

  tb_cmd_grad u_grad (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (grad_job_valid),
      .job_ready  (grad_job_ready),
      .job        (grad_job),
      .count      (grad_count),
      .count_clear(grad_count_clear),
      .inject_arm (grad_inject_arm),
      .inject     (grad_inject),
      .inject_done(grad_inject_done)
  );

  // Cycle counter seen by the output writer
  always @(posedge clk) begin
    if (rst_n) begin
      check(cmd_cycle == tb_cycle, $sformatf("cycle counter %0d, expected %0d", cmd_cycle, tb_cycle
            ));
    end
  end

  // Count the scratchpad's ECC events, a clear wins over an increment
  always @(posedge clk) begin
    if (rst_n) begin
      if (ecc_clear[0]) begin
        clear_pulses[0]++;
        ecc_corrected <= '0;
      end else if (ecc_increment && ecc_corrected != '1) begin
        ecc_corrected <= ecc_corrected + 1'b1;
      end
      if (ecc_clear[1]) begin
        clear_pulses[1]++;
        ecc_uncorrected <= '0;
      end else if (ecc_increment && ecc_uncorrected != '1) begin
        ecc_uncorrected <= ecc_uncorrected + 1'b1;
      end
    end
  end

  // Forget every job on reset
  always @(negedge rst_n) model_reset();

  // Register access, one master at a time
  bit   axil_busy = 0;
  u64_t last_ar_cycle;
  u64_t last_wr_cycle;

  task automatic axil_lock();
    while (axil_busy) @(negedge clk);
    axil_busy = 1;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    int aw_delay = $urandom_range(2, 0);
    int w_delay = $urandom_range(2, 0);
    bit aw_done = 0;
    bit w_done = 0;
    bit b_done = 0;
    bit accepted = 0;
    int t = 0;
    axil_lock();
    @(negedge clk);
    while (!b_done) begin
      s_axil_awvalid = !aw_done && (t >= aw_delay);
      s_axil_awaddr  = addr;
      s_axil_wvalid  = !w_done && (t >= w_delay);
      s_axil_wdata   = data;
      s_axil_wstrb   = strb;
      s_axil_bready  = ($urandom_range(99) < 70);
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        check(aw_done && w_done, "write response before the write was accepted");
        check(s_axil_bresp == AXI_RESP_OKAY, "write response not OKAY");
        b_done = 1;
      end
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;

      // A pop takes effect when the write is accepted, before its response
      if (aw_done && w_done && !accepted) begin
        accepted = 1;
        last_wr_cycle = tb_cycle;
        if ({addr[11:2], 2'b00} == REG_CQ_POP) popped_count++;
      end
      @(negedge clk);
      t++;
      if (t > 1000) begin
        fail($sformatf("register write %h hung", addr));
        break;
      end
    end
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    axil_busy = 0;
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit ar_done = 0;
    bit r_done = 0;
    int t = 0;
    axil_lock();
    @(negedge clk);
    s_axil_arvalid = 1;
    s_axil_araddr  = addr;
    while (!r_done) begin
      s_axil_rready = ($urandom_range(99) < 70);
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        check(ar_done, "read data before the address was accepted");
        check(s_axil_rresp == AXI_RESP_OKAY, "read response not OKAY");
        data   = s_axil_rdata;
        r_done = 1;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1;
        last_ar_cycle = tb_cycle;
      end
      @(negedge clk);
      if (ar_done) s_axil_arvalid = 0;
      t++;
      if (t > 1000) begin
        fail($sformatf("register read %h hung", addr));
        break;
      end
    end
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    axil_busy = 0;
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === expected, $sformatf(
          "%s: register %h read %h, expected %h", what, addr, data, expected));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Ring state kept by the test software
  u64_t ring_base = 0;
  int   ring_size = 0;
  int   ring_tail = 0;
  u64_t table_next_line = u64_t'(48'h4000_0000) >> 6;
  int   next_job_id = 0;
  bit   popper_on = 0;
  bit   popper_active = 0;
  bit   irq_en_model = 0;

  function automatic logic [63:0] rand_addr();
    logic [63:0] addr;
    addr = {16'b0, 16'($urandom), 32'($urandom)};
    addr[5:0] = '0;
    return addr;
  endfunction

  // Table arrays never share a line and often cross a 4 KB page
  function automatic u64_t alloc_table(int tables);
    u64_t line;
    table_next_line += u64_t'($urandom_range(40, 0));
    line = table_next_line;
    table_next_line += u64_t'(tables);
    return line;
  endfunction

  function automatic int pick_tables(int t_max);
    int t = t_max;
    if (t > F_MAX - 1) t = F_MAX - 1;
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(t, 1);
      1: return $urandom_range((t < 4) ? t : 4, 1);
      default: return $urandom_range((t < 20) ? t : 20, 1);
    endcase
  endfunction

  // A valid job with its table array already in memory
  function automatic job_c new_job(int t_max, int force_tables = 0);
    job_c j = new(next_job_id++);
    int tables = (force_tables != 0) ? force_tables : pick_tables(t_max);
    logic [1:0] mode = 2'($urandom_range(2, 0));
    j.desc.tag = $urandom;
    j.desc.batch = 16'($urandom_range(65535, 1));
    j.desc.tables = 8'(tables);
    j.desc.flags = {1'b0, 5'($urandom), mode};
    j.desc.kind = 8'd0;
    j.desc.dim = 16'(16 * $urandom_range(D_MAX / 16, 1));
    j.desc.dense_addr = rand_addr();
    j.desc.out_addr = rand_addr();
    j.desc.table_addr = alloc_table(tables) << 6;
    for (int t = 0; t < tables; t++) begin
      entry_s e;
      e.base = rand_addr();
      e.rows = $urandom;
      e.format = 8'($urandom_range(6, 0));
      e.dim = j.desc.dim;
      e.index_addr = rand_addr();
      e.offset_addr = rand_addr();
      e.weight_addr = rand_addr();
      j.entries.push_back(e);
    end
    return j;
  endfunction

  // Turn a job into a pin or unpin job with its own list area
  function automatic void make_barrier(job_c j, int kind);
    j.entries.delete();
    j.desc.kind = 8'(kind);
    case ($urandom_range(
        3
    ))
      0: j.desc.batch = 16'($urandom_range(65535, 1));
      1: j.desc.batch = 16'($urandom_range(4, 1));
      default: j.desc.batch = 16'($urandom_range(96, 1));
    endcase
    j.desc.table_addr = alloc_table(hot_max_lines) << 6;
    if (kind == 3 && $urandom_range(1) == 0) begin
      j.desc.batch = 16'($urandom);
      j.desc.table_addr = {$urandom, $urandom};
    end
  endfunction

  // Turn a job into a backward job, with FP32 tables and noise in the ignored flags
  function automatic void make_backward(job_c j);
    j.desc.kind = 8'd4;
    foreach (j.entries[t]) j.entries[t].format = 8'd0;
  endfunction

  // Break exactly one rule, or none
  function automatic void apply_fault(job_c j, fault_e kind);
    int t = (j.entries.size() == 0) ? 0 : $urandom_range(j.entries.size() - 1);
    if (kind >= F_BW_OK) make_backward(j);
    case (kind)
      F_BATCH_ZERO: j.desc.batch = 0;
      F_TABLES_ZERO: j.desc.tables = 0;
      F_TABLES_FMAX: j.desc.tables = 8'(F_MAX);
      F_TABLES_255: j.desc.tables = 8'hFF;
      F_DIM_ZERO: j.desc.dim = 0;
      F_DIM_8: j.desc.dim = 8;
      F_DIM_ODD: j.desc.dim = j.desc.dim - 8;
      F_DIM_OVER: j.desc.dim = 16'(D_MAX + 16);
      F_MODE_3: j.desc.flags[1:0] = 2'd3;
      F_FLAG_6: j.desc.flags[7:6] = 2'b01;
      F_FLAG_7: j.desc.flags[7] = 1'b1;
      F_DENSE_ALIGN: j.desc.dense_addr[5:0] = 6'($urandom_range(63, 1));
      F_DENSE_HIGH: j.desc.dense_addr[48+$urandom_range(15)] = 1'b1;
      F_OUT_ALIGN: j.desc.out_addr[5:0] = 6'($urandom_range(63, 1));
      F_OUT_HIGH: j.desc.out_addr[48+$urandom_range(15)] = 1'b1;
      F_TABLE_ALIGN: j.desc.table_addr[5:0] = 6'($urandom_range(63, 1));
      F_TABLE_HIGH: j.desc.table_addr[63] = 1'b1;
      F_FORMAT_7: j.entries[t].format = 8'd7;
      F_FORMAT_255: j.entries[t].format = 8'hFF;
      F_ENTRY_DIM: j.entries[t].dim = j.entries[t].dim ^ 16'h0010;
      F_BASE_ALIGN: j.entries[t].base[5:0] = 6'($urandom_range(63, 1));
      F_BASE_HIGH: j.entries[t].base[48+$urandom_range(15)] = 1'b1;
      F_INDEX_ALIGN: j.entries[t].index_addr[5:0] = 6'($urandom_range(63, 1));
      F_INDEX_HIGH: j.entries[t].index_addr[48+$urandom_range(15)] = 1'b1;
      F_OFFSET_ALIGN: j.entries[t].offset_addr[5:0] = 6'($urandom_range(63, 1));
      F_OFFSET_HIGH: j.entries[t].offset_addr[48+$urandom_range(15)] = 1'b1;
      F_WEIGHT_ALIGN_WSUM: begin
        j.desc.flags[1:0] = 2'd2;
        j.entries[t].weight_addr[5:0] = 6'($urandom_range(63, 1));
      end
      F_WEIGHT_HIGH_WSUM: begin
        j.desc.flags[1:0] = 2'd2;
        j.entries[t].weight_addr[48+$urandom_range(15)] = 1'b1;
      end
      F_WEIGHT_BAD_SUM: begin
        j.desc.flags[1:0] = 2'($urandom_range(1, 0));
        j.entries[t].weight_addr[5:0] = 6'($urandom_range(63, 1));
        j.entries[t].weight_addr[63] = 1'b1;
      end
      F_DESC_READ_INVALID: j.desc.batch = 0;
      F_TABLE_READ_INVALID: j.entries[t].format = 8'd7;
      F_LIMITS: begin
        j.desc.batch = 16'hFFFF;
        j.desc.dim = 16'(D_MAX);
        j.desc.dense_addr = 64'h0000_FFFF_FFFF_FFC0;
        j.desc.out_addr = 64'h0000_FFFF_FFFF_FFC0;
        foreach (j.entries[i]) begin
          j.entries[i].dim = 16'(D_MAX);
          j.entries[i].format = 8'd4;
          j.entries[i].base = 64'h0000_FFFF_FFFF_FFC0;
        end
      end
      F_SMALLEST: begin
        j.desc.batch = 16'd1;
        j.desc.dim   = 16'd16;
        foreach (j.entries[i]) j.entries[i].dim = 16'd16;
      end
      F_KIND_5: j.desc.kind = 8'd5;
      F_KIND_255: j.desc.kind = 8'hFF;
      F_LIST_BATCH_ZERO: begin
        make_barrier(j, $urandom_range(2, 1));
        j.desc.batch = 0;
      end
      F_LIST_ALIGN: begin
        make_barrier(j, $urandom_range(2, 1));
        j.desc.table_addr[5:0] = 6'($urandom_range(63, 1));
      end
      F_LIST_HIGH: begin
        make_barrier(j, $urandom_range(2, 1));
        j.desc.table_addr[48+$urandom_range(15)] = 1'b1;
      end
      F_UNPIN_ALL_ODD: begin
        make_barrier(j, 3);
        j.desc.batch = 0;
        j.desc.table_addr = 64'hFFFF_0000_0000_0021;
      end
      F_BW_FORMAT: j.entries[t].format = 8'($urandom_range(6, 1));
      F_BW_FORMAT_7: j.entries[t].format = ($urandom_range(1) == 0) ? 8'd7 : 8'hFF;
      F_BW_OUT_IGNORED: begin
        j.desc.out_addr[5:0] = 6'($urandom_range(63, 1));
        j.desc.out_addr[63]  = 1'b1;
      end
      F_BW_FLAGS_IGNORED: j.desc.flags[6:3] = {1'b1, j.desc.flags[5], 2'b11};
      F_BW_BATCH_ZERO: j.desc.batch = 0;
      F_BW_DENSE_ALIGN: j.desc.dense_addr[5:0] = 6'($urandom_range(63, 1));
      F_BW_MODE_3: j.desc.flags[1:0] = 2'd3;
      F_BW_TABLES_FMAX: j.desc.tables = 8'(F_MAX);
      F_BW_ENTRY_DIM: j.entries[t].dim = j.entries[t].dim + 16'd16;
      default: ;
    endcase
  endfunction

  // Place a job at the ring tail without ringing the doorbell
  task automatic submit(job_c j, fault_e kind = F_NONE);
    u64_t table_line;

    // Ring the doorbell before waiting for room, or the ring never drains
    if (fetch_q.size() + (fetched_count - popped_count) >= ring_size - 1) doorbell();
    while (fetch_q.size() + (fetched_count - popped_count) >= ring_size - 1) @(negedge clk);
    j.ring_index = ring_tail;
    j.desc_line  = (ring_base >> 6) + u64_t'(ring_tail);
    table_line   = u64_t'(j.desc.table_addr >> 6);
    foreach (j.entries[t]) begin
      mem[table_line+u64_t'(t)] = pack_entry(j.entries[t]);
      mem_err.delete(table_line + u64_t'(t));
    end
    mem_err.delete(j.desc_line);
    case (kind)
      F_DESC_READ, F_DESC_READ_INVALID: mem_err[j.desc_line] = 1;
      F_TABLE_READ_FIRST: mem_err[table_line] = 1;
      F_TABLE_READ_MID: mem_err[table_line+u64_t'(j.entries.size()/2)] = 1;
      F_TABLE_READ_LAST, F_TABLE_READ_INVALID: mem_err[table_line+u64_t'(j.entries.size()-1)] = 1;
      default: ;
    endcase
    mem[j.desc_line] = pack_desc(j.desc);
    j.predict(F_MAX, D_MAX);
    jobs_by_id[j.id] = j;
    if (j.desc_ok) begin
      for (int t = 0; t < int'(j.desc.tables); t++) begin
        tbl_owner[table_line+u64_t'(t)] = j.id;
        tbl_reads.delete(table_line + u64_t'(t));
      end
    end
    fetch_q.push_back(j);
    ring_tail = (ring_tail + 1) % ring_size;
  endtask

  task automatic doorbell();
    wr(REG_RING_TAIL, 32'(ring_tail));
  endtask

  // Read the oldest completion entry, compare it and pop it
  task automatic pop_check(output bit popped);
    logic [31:0] count;
    job_c exp;
    popped = 0;
    rd(REG_CQ_COUNT, count);
    if (count == 0) return;
    if (cq_q.size() == 0) begin
      fail($sformatf("completion queue holds %0d entries with no job end sent", count));
      return;
    end
    exp = cq_q[0];
    rd_check(REG_CQ_TAG, exp.tag, $sformatf("job %0d tag", exp.id));
    rd_check(REG_CQ_INFO, {10'b0, exp.cq_first_feature, 4'b0, exp.cq_first_err, exp.cq_errs},
             $sformatf("job %0d info", exp.id));
    rd_check(REG_CQ_ERR_SAMPLE, 32'(exp.cq_first_sample), $sformatf("job %0d sample", exp.id));
    rd_check(REG_CQ_POISONED, exp.cq_poisoned, $sformatf("job %0d poisoned", exp.id));
    rd_check(REG_CQ_START_LO, exp.start_stamp[31:0], $sformatf("job %0d start", exp.id));
    rd_check(REG_CQ_START_HI, exp.start_stamp[63:32], $sformatf("job %0d start", exp.id));
    if (exp.cq_end_open) begin
      // A job without writes ends between its start, the previous end and its entry
      logic [31:0] end_lo;
      logic [31:0] end_hi;
      u64_t end_stamp;
      rd(REG_CQ_END_LO, end_lo);
      rd(REG_CQ_END_HI, end_hi);
      end_stamp = {end_hi, end_lo};
      check(
          (end_stamp >= exp.start_stamp) && (end_stamp >= exp.cq_end_stamp) &&
                (end_stamp <= last_ar_cycle),
          $sformatf(
          "job %0d end %0d outside start %0d, previous end %0d and entry read %0d",
          exp.id,
          end_stamp,
          exp.start_stamp,
          exp.cq_end_stamp,
          last_ar_cycle
          ));
    end else begin
      rd_check(REG_CQ_END_LO, exp.cq_end_stamp[31:0], $sformatf("job %0d end", exp.id));
      rd_check(REG_CQ_END_HI, exp.cq_end_stamp[63:32], $sformatf("job %0d end", exp.id));
    end
    wr(REG_CQ_POP, $urandom, 4'($urandom));
    void'(cq_q.pop_front());
    popped = 1;
  endtask

  // Pop in the background while enabled
  initial begin
    forever begin
      @(negedge clk);
      if (popper_on && rst_n) begin
        bit popped;
        popper_active = 1;
        pop_check(popped);
        popper_active = 0;
        repeat ($urandom_range(popped ? 20 : 60, 0)) @(negedge clk);
      end
    end
  end

  task automatic popper_stop();
    popper_on = 0;
    while (popper_active) @(negedge clk);
  endtask

  // Wait until every submitted job has completed and been popped
  task automatic drain(input string what, input int limit = 200000);
    int t = 0;
    while ((fetch_q.size() != 0) || (ended_count != fetched_count) || (cq_q.size() != 0)) begin
      @(negedge clk);
      t++;
      if (t > limit) begin
        fail($sformatf(
             "%s: not drained, %0d to fetch, %0d fetched, %0d ended, %0d to pop",
             what,
             fetch_q.size(),
             fetched_count,
             ended_count,
             cq_q.size()
             ));
        return;
      end
    end
  endtask

  // Wait until nothing more can complete without a pop
  task automatic settle(input int quiet = 300);
    int last_ended = -1;
    int stable = 0;
    while (stable < quiet) begin
      @(negedge clk);
      if ((ended_count == last_ended) && (ended_count == fetched_count)) stable++;
      else stable = 0;
      last_ended = ended_count;
    end
  endtask

  task automatic configure_ring(input u64_t base, input int size);
    logic [31:0] status;
    int t = 0;
    wr(REG_CTRL, irq_en_model ? CTRL_IRQ_EN : 32'h0);
    do begin
      rd(REG_STATUS, status);
      t++;
    end while (!status[0] && t < 10000);
    check(status[0], "engine not idle before ring configuration");
    wr(REG_RING_BASE_LO, base[31:0]);
    wr(REG_RING_BASE_HI, base[63:32]);
    wr(REG_RING_SIZE, 32'(size));
    ring_base = base;
    ring_size = size;
    ring_tail = 0;
    ring_first_line = base >> 6;
    ring_lines = size;
    rd_check(REG_RING_HEAD, 0, "head after ring configuration");
    rd_check(REG_RING_TAIL, 0, "tail after ring configuration");
    wr(REG_CTRL, CTRL_ENABLE | (irq_en_model ? CTRL_IRQ_EN : 32'h0));
  endtask

  task automatic set_knobs_random();
    creq_ready_pct = $urandom_range(100, 20);
    ar_ready_pct = $urandom_range(100, 20);
    resp_min_lat = $urandom_range(5, 1);
    resp_max_lat = resp_min_lat + $urandom_range(80, 0);
    resp_gap_pct = $urandom_range(50, 0);
    resp_noise_pct = $urandom_range(30, 0);
    idx_ready_pct = $urandom_range(100, 10);
    idx_free_min = 3;
    idx_free_max = $urandom_range(300, 3);
    idx_hold_max = ($urandom_range(1) == 0) ? 0 : $urandom_range(400, 0);
    ow_ready_pct = $urandom_range(100, 10);
    ow_end_min = 0;
    ow_end_max = $urandom_range(200, 0);
    hot_ready_pct = $urandom_range(100, 10);
    hot_creq_pct = $urandom_range(100, 20);
    hot_end_min = 0;
    hot_end_max = $urandom_range(100, 0);
    grad_ready_pct = $urandom_range(100, 10);
  endtask

  task automatic set_knobs_fast();
    creq_ready_pct = 100;
    ar_ready_pct = 100;
    resp_min_lat = 1;
    resp_max_lat = 8;
    resp_gap_pct = 0;
    resp_noise_pct = 10;
    idx_ready_pct = 100;
    idx_free_min = 3;
    idx_free_max = 10;
    idx_hold_max = 0;
    ow_ready_pct = 100;
    ow_end_min = 0;
    ow_end_max = 10;
    hot_ready_pct = 100;
    hot_creq_pct = 100;
    hot_end_min = 0;
    hot_end_max = 10;
    grad_ready_pct = 100;
  endtask

  // Reset values of every register
  task automatic test_reset_values(input string what);
    logic [31:0] data;
    rd_check(REG_ID, 32'h4653_4801, what);
    rd_check(REG_BUILD0, {8'(F_MAX), 8'(ARRAY_N), 8'(IDS_PER_PORT), 8'(NUM_RD_PORTS)}, what);
    rd_check(REG_BUILD1, {8'd4, 8'd16, 16'(D_MAX)}, what);
    rd_check(REG_BUILD2, {16'(HOT_BEATS), 4'(HOT_WAYS), 12'(HOT_SETS)}, what);
    rd_check(REG_BUILD3, BUILD3_VALUE, what);
    rd_check(REG_CTRL, 0, what);
    rd_check(REG_STATUS, 32'h1, what);
    rd_check(REG_RING_BASE_LO, 0, what);
    rd_check(REG_RING_BASE_HI, 0, what);
    rd_check(REG_RING_SIZE, 0, what);
    rd_check(REG_RING_TAIL, 0, what);
    rd_check(REG_RING_HEAD, 0, what);
    for (logic [11:0] a = REG_CQ_COUNT; a <= REG_CQ_POP; a += 4) rd_check(a, 0, what);
    rd_check(REG_ECC_INJECT, 0, what);
    rd_check(REG_ECC_CORRECTED, ecc_corrected, what);
    rd_check(REG_ECC_UNCORRECTED, ecc_uncorrected, what);
    for (int c = 0; c < HOT_COUNTERS; c++) rd_check(hot_count_addr(c), 0, what);
    rd_check(REG_HOT_INJECT, 0, what);
    check(!hot_inject_arm && (hot_inject == '0) && (hot_count_clear == '0), $sformatf(
          "%s: cache injection or clear outputs set", what));
    for (int c = 0; c < GRAD_COUNTERS; c++) rd_check(REG_GRAD_CONTRIB + 12'(4 * c), 0, what);
    rd_check(REG_GRAD_INJECT, 0, what);
    check(!grad_inject_arm && (grad_inject == '0) && (grad_count_clear == '0), $sformatf(
          "%s: accumulator injection or clear outputs set", what));
    rd_check(REG_CYCLE_HI, 0, what);
    rd(REG_CYCLE_LO, data);
    check(data == last_ar_cycle[31:0], $sformatf(
          "%s: cycle %0d read at cycle %0d", what, data, last_ar_cycle));
    check(irq == 0, $sformatf("%s: interrupt set", what));
  endtask

  // Present a read and a write in the first cycle out of reset
  task automatic first_cycle_access(input string what);
    bit b_done = 0;
    bit r_done = 0;
    axil_lock();
    @(posedge rst_n);
    s_axil_arvalid = 1;
    s_axil_araddr  = REG_CTRL;
    s_axil_awvalid = 1;
    s_axil_awaddr  = REG_CTRL;
    s_axil_wvalid  = 1;
    s_axil_wdata   = CTRL_IRQ_EN;
    s_axil_wstrb   = 4'hF;
    s_axil_rready  = 1;
    s_axil_bready  = 1;
    @(posedge clk);
    check(s_axil_arready && s_axil_awready && s_axil_wready, $sformatf(
          "%s: access not accepted in the first cycle after reset", what));
    @(negedge clk);
    s_axil_arvalid = 0;
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    for (int t = 0; t < 20 && !(b_done && r_done); t++) begin
      @(posedge clk);
      if (s_axil_rvalid) begin
        check(s_axil_rdata == 0, $sformatf(
              "%s: read in the write's cycle returned %h, not the old value", what, s_axil_rdata));
        r_done = 1;
      end
      if (s_axil_bvalid) b_done = 1;
      @(negedge clk);
      if (r_done) s_axil_rready = 0;
      if (b_done) s_axil_bready = 0;
    end
    check(b_done && r_done, $sformatf("%s: first access did not complete", what));
    s_axil_rready = 0;
    s_axil_bready = 0;
    axil_busy = 0;
    rd_check(REG_CTRL, CTRL_IRQ_EN, what);
    wr(REG_CTRL, 0);
  endtask

  // Register read and write behaviour
  task automatic test_registers();
    logic [11:0] unmapped[9] = '{
        12'h08C,
        12'h0D8,
        12'h01C,
        12'h034,
        12'h068,
        12'h07C,
        12'h088,
        12'h100,
        12'hFFC
    };
    $display("cmd: registers");
    wr(REG_CTRL, 32'hFFFF_FFF8);
    rd_check(REG_CTRL, 0, "CTRL reserved bits");
    wr(REG_RING_BASE_LO, 32'hFFFF_FFFF);
    rd_check(REG_RING_BASE_LO, 32'hFFFF_FFC0, "RING_BASE_LO low bits");
    wr(REG_RING_BASE_HI, 32'hFFFF_FFFF);
    rd_check(REG_RING_BASE_HI, 32'h0000_FFFF, "RING_BASE_HI width");
    wr(REG_RING_BASE_LO, 32'h1234_5678, 4'b0101);
    rd_check(REG_RING_BASE_LO, 32'hFF34_FF40, "RING_BASE_LO byte strobes");
    wr(REG_RING_BASE_HI, 32'h0000_ABCD, 4'b0010);
    rd_check(REG_RING_BASE_HI, 32'h0000_ABFF, "RING_BASE_HI byte strobes");
    wr(REG_RING_SIZE, 32'h0012_3456);
    rd_check(REG_RING_SIZE, 32'h3456, "RING_SIZE width");
    wr(REG_RING_SIZE, 32'h0000_0007, 4'b0001);
    rd_check(REG_RING_SIZE, 32'h3407, "RING_SIZE byte strobes");
    wr(REG_RING_TAIL, 32'h0000_1234);
    rd_check(REG_RING_TAIL, 32'h1234, "RING_TAIL write");
    wr(REG_RING_SIZE, 32'h10);
    rd_check(REG_RING_TAIL, 0, "RING_TAIL after RING_SIZE write");
    rd_check(REG_RING_HEAD, 0, "RING_HEAD after RING_SIZE write");

    // Read-only and unmapped addresses
    wr(REG_ID, 32'h0);
    wr(REG_BUILD0, 32'h0);
    wr(REG_BUILD1, 32'h0);
    wr(REG_BUILD2, 32'h0);
    wr(REG_BUILD3, 32'h0);
    wr(REG_RING_HEAD, 32'h5);
    wr(REG_CQ_COUNT, 32'h5);
    wr(REG_CQ_TAG, 32'h5);
    wr(REG_CYCLE_HI, 32'h5);
    wr(REG_STATUS, 32'hFFFF_FFF9);
    rd_check(REG_ID, 32'h4653_4801, "ID after write");
    rd_check(REG_BUILD0, {8'(F_MAX), 8'(ARRAY_N), 8'(IDS_PER_PORT), 8'(NUM_RD_PORTS)},
             "BUILD0 after write");
    rd_check(REG_BUILD1, {8'd4, 8'd16, 16'(D_MAX)}, "BUILD1 after write");
    rd_check(REG_BUILD2, {16'(HOT_BEATS), 4'(HOT_WAYS), 12'(HOT_SETS)}, "BUILD2 after write");
    rd_check(REG_BUILD3, BUILD3_VALUE, "BUILD3 after write");
    rd_check(REG_RING_HEAD, 0, "RING_HEAD after write");
    rd_check(REG_CQ_COUNT, 0, "CQ_COUNT after write");
    rd_check(REG_STATUS, 32'h1, "STATUS after write");
    rd_check(REG_CYCLE_HI, 0, "CYCLE_HI after write");
    foreach (unmapped[i]) begin
      wr(unmapped[i], 32'hFFFF_FFFF);
      rd_check(unmapped[i], 0, "unmapped address");
    end
    rd_check(REG_CQ_POP, 0, "CQ_POP read");
    rd_check(REG_RING_SIZE, 32'h10, "RING_SIZE after unmapped writes");
    rd_check(REG_RING_BASE_LO, 32'hFF34_FF40, "RING_BASE_LO after unmapped writes");
    rd_check(REG_CTRL, 0, "CTRL after unmapped writes");

    // Byte address bits 1:0 are ignored
    wr(REG_RING_TAIL | 12'h3, 32'h5);
    rd_check(REG_RING_TAIL | 12'h2, 32'h5, "byte offset ignored");

    // CTRL fields
    wr(REG_CTRL, CTRL_STOP | CTRL_IRQ_EN);
    rd_check(REG_CTRL, CTRL_STOP | CTRL_IRQ_EN, "CTRL write");
    wr(REG_CTRL, CTRL_ENABLE, 4'b0000);
    rd_check(REG_CTRL, CTRL_STOP | CTRL_IRQ_EN, "CTRL with no strobes");
    wr(REG_CTRL, 0);

    // Ring configuration is locked while enabled
    wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    wr(REG_RING_SIZE, 32'h20);
    wr(REG_RING_BASE_LO, 32'h0000_1000);
    wr(REG_RING_BASE_HI, 32'h0000_0001);
    rd_check(REG_RING_SIZE, 32'h10, "RING_SIZE write while enabled");
    rd_check(REG_RING_BASE_LO, 32'hFF34_FF40, "RING_BASE_LO write while enabled");
    rd_check(REG_RING_BASE_HI, 32'h0000_ABFF, "RING_BASE_HI write while enabled");
    rd_check(REG_RING_TAIL, 32'h5, "RING_TAIL kept while enabled");
    wr(REG_CTRL, 0);
    wr(REG_RING_SIZE, 0);
    wr(REG_RING_BASE_LO, 0);
    wr(REG_RING_BASE_HI, 0);
  endtask

  // A read and a write of the same register accepted in one cycle
  task automatic test_same_cycle();
    int t;
    bit r_done = 0;
    bit b_done = 0;
    $display("cmd: read and write in one cycle");
    wr(REG_RING_SIZE, 32'h21);
    axil_lock();
    @(negedge clk);
    s_axil_arvalid = 1;
    s_axil_araddr  = REG_RING_SIZE;
    s_axil_awvalid = 1;
    s_axil_awaddr  = REG_RING_SIZE;
    s_axil_wvalid  = 1;
    s_axil_wdata   = 32'h33;
    s_axil_wstrb   = 4'hF;
    s_axil_rready  = 1;
    s_axil_bready  = 1;
    @(posedge clk);
    check(s_axil_arready && s_axil_awready && s_axil_wready, "idle slave not ready");
    @(negedge clk);
    s_axil_arvalid = 0;
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    for (t = 0; t < 20 && !(r_done && b_done); t++) begin
      @(posedge clk);
      if (s_axil_rvalid) begin
        check(s_axil_rdata == 32'h21, $sformatf(
              "same-cycle read returned %h, expected %h", s_axil_rdata, 32'h21));
        r_done = 1;
      end
      if (s_axil_bvalid) b_done = 1;
      @(negedge clk);
    end
    s_axil_rready = 0;
    s_axil_bready = 0;
    axil_busy = 0;
    check(r_done && b_done, "same-cycle access did not complete");
    rd_check(REG_RING_SIZE, 32'h33, "write after same-cycle access");
    wr(REG_RING_SIZE, 0);
  endtask

  // Doorbell range check
  task automatic test_doorbell();
    $display("cmd: doorbell");
    wr(REG_RING_TAIL, 0);
    rd_check(REG_STATUS, 32'h5, "doorbell with an empty ring");
    wr(REG_STATUS, 32'h4);
    rd_check(REG_STATUS, 32'h1, "DOORBELL_ERR clear");
    wr(REG_RING_SIZE, 4);
    wr(REG_RING_TAIL, 3);
    rd_check(REG_RING_TAIL, 3, "doorbell in range");
    rd_check(REG_STATUS, 32'h1, "no doorbell error in range");
    wr(REG_RING_TAIL, 4);
    rd_check(REG_RING_TAIL, 3, "doorbell at the ring size ignored");
    rd_check(REG_STATUS, 32'h5, "DOORBELL_ERR at the ring size");
    wr(REG_STATUS, 32'h4, 4'b0000);
    rd_check(REG_STATUS, 32'h5, "DOORBELL_ERR kept without strobe");
    wr(REG_STATUS, 32'h2);
    rd_check(REG_STATUS, 32'h5, "DOORBELL_ERR kept by writing the other bit");
    wr(REG_STATUS, 32'h4);
    rd_check(REG_STATUS, 32'h1, "DOORBELL_ERR cleared");
    wr(REG_RING_TAIL, 32'h0001_0001);
    rd_check(REG_RING_TAIL, 1, "doorbell upper bits ignored");
    wr(REG_RING_TAIL, 32'hFFFF);
    rd_check(REG_RING_TAIL, 1, "doorbell far out of range ignored");
    rd_check(REG_STATUS, 32'h5, "DOORBELL_ERR far out of range");
    wr(REG_STATUS, 32'h4);
    wr(REG_RING_SIZE, 0);
    rd_check(REG_RING_TAIL, 0, "tail cleared by RING_SIZE");
  endtask

  // Jobs around a small ring
  task automatic test_ring_wrap();
    $display("cmd: ring wrap");
    set_knobs_fast();
    configure_ring(64'h0000_0001_2345_6F40, 5);
    popper_on = 1;
    for (int i = 0; i < 16; i++) begin
      submit(new_job(8));
      if ($urandom_range(2) == 0 || i == 15) doorbell();
    end
    drain("ring wrap");
    popper_stop();
    rd_check(REG_RING_HEAD, 32'(16 % 5), "head after wrapping");
    rd_check(REG_RING_TAIL, 32'(16 % 5), "tail after wrapping");
    rd_check(REG_STATUS, 32'h1, "idle after wrapping");
  endtask

  // Every descriptor and table entry rule, each between valid jobs
  task automatic test_desc_checks();
    $display("cmd: descriptor checks");
    set_knobs_random();
    configure_ring(64'h0000_0000_0800_0000, 40);
    popper_on = 1;
    for (int k = 1; k < int'(F_KINDS); k++) begin
      for (int rep = 0; rep < 2; rep++) begin
        fault_e kind = fault_e'(k);
        job_c   j = new_job(F_MAX - 1, (kind == F_LIMITS) ? F_MAX - 1 : 0);
        apply_fault(j, kind);
        submit(j, kind);
        if (rep == 0) begin
          check(
              (kind inside {F_WEIGHT_BAD_SUM, F_LIMITS, F_SMALLEST, F_FLAG_6, F_UNPIN_ALL_ODD,
                            F_BW_OK, F_BW_OUT_IGNORED, F_BW_FLAGS_IGNORED}) ?
                !j.rejected : j.rejected,
              $sformatf("model outcome for fault %s", kind.name()));
        end
        submit(new_job(6));
        doorbell();
      end
    end
    drain("descriptor checks");
    popper_stop();
  endtask

  // Fill the completion queue without popping
  task automatic test_cq_full();
    bit popped;
    int base;
    $display("cmd: completion queue full");
    set_knobs_fast();
    ow_end_max   = 60;
    irq_en_model = 1;
    configure_ring(64'h0000_0000_0900_0000, 32);
    max_in_flight = 0;
    base = fetched_count;
    for (int i = 0; i < 20; i++) submit(new_job(4));
    doorbell();
    settle();
    check(fetched_count - base == CQ_DEPTH, $sformatf(
          "%0d jobs started with a full queue", fetched_count - base));
    check(max_in_flight == MAX_JOBS, $sformatf("at most %0d jobs in flight seen", max_in_flight));
    rd_check(REG_CQ_COUNT, 16, "queue full");
    rd_check(REG_STATUS, 32'h9, "CQ_FULL and idle");
    rd_check(REG_RING_HEAD, 16, "head stopped by the full queue");
    check(irq == 1, "interrupt with a full queue");

    // One pop lets exactly one more job start
    pop_check(popped);
    check(popped, "pop from a full queue");
    settle();
    check(fetched_count - base == CQ_DEPTH + 1, $sformatf(
          "%0d jobs started after one pop", fetched_count - base));
    rd_check(REG_CQ_COUNT, 16, "queue full again");
    rd_check(REG_RING_HEAD, 17, "head after one pop");
    popper_on = 1;
    drain("completion queue full");
    popper_stop();
    wait_cycles(2);
    check(irq == 0, "interrupt with an empty queue");
    irq_en_model = 0;
    wr(REG_CTRL, CTRL_ENABLE);
  endtask

  // STOP, IDLE and the ring configuration lock
  task automatic test_stop_idle();
    logic [31:0] status;
    int started;
    $display("cmd: STOP and IDLE");
    set_knobs_fast();
    configure_ring(64'h0000_0000_0A00_0FC0, 12);
    wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    started = fetched_count;
    for (int i = 0; i < 3; i++) submit(new_job(4));
    doorbell();
    wait_cycles(300);
    check(fetched_count == started, "descriptor fetched while STOP set");
    rd_check(REG_RING_HEAD, 0, "head while STOP set");
    rd_check(REG_STATUS, 32'h1, "idle while STOP set");
    popper_on = 1;
    wr(REG_CTRL, CTRL_ENABLE);
    drain("after STOP cleared");
    popper_stop();

    // Stop with jobs in flight
    ow_end_min = 150;
    ow_end_max = 250;
    for (int i = 0; i < 8; i++) submit(new_job(4));
    doorbell();
    started = fetched_count;
    while (fetched_count < started + 2) @(negedge clk);
    wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    wait_cycles(2);
    started = fetched_count;
    rd(REG_STATUS, status);
    check(!status[0] && (status[6:4] != 0), $sformatf("STATUS %h with jobs in flight", status));
    wr(REG_RING_SIZE, 3);
    wr(REG_RING_BASE_LO, 32'h40);
    rd_check(REG_RING_SIZE, 12, "RING_SIZE write while busy");
    wait_cycles(600);
    check(fetched_count == started, "descriptor fetched after STOP");
    rd_check(REG_STATUS, 32'h1, "idle after jobs drained under STOP");

    // Disabled with jobs in flight, configuration still locked until idle
    wr(REG_CTRL, CTRL_ENABLE);
    while (fetched_count < started + 2) @(negedge clk);
    wr(REG_CTRL, 0);
    wait_cycles(2);
    started = fetched_count;
    rd(REG_STATUS, status);
    if (!status[0]) begin
      wr(REG_RING_BASE_LO, 32'h40);
      rd_check(REG_RING_BASE_LO, 32'h0A00_0FC0, "RING_BASE_LO write while not idle");
    end
    wait_cycles(600);
    check(fetched_count == started, "descriptor fetched while disabled");
    rd_check(REG_STATUS, 32'h1, "idle while disabled");
    wr(REG_RING_BASE_LO, 32'h40);
    rd_check(REG_RING_BASE_LO, 32'h40, "RING_BASE_LO write while idle and disabled");
    wr(REG_RING_BASE_LO, 32'h0A00_0FC0);
    popper_on = 1;
    wr(REG_CTRL, CTRL_ENABLE);
    drain("after re-enable");
    popper_stop();
    set_knobs_fast();
  endtask

  // Interrupt follows IRQ_EN and the queue count
  task automatic test_irq();
    bit popped;
    $display("cmd: interrupt");
    set_knobs_fast();
    configure_ring(64'h0000_0000_0B00_0000, 8);
    for (int i = 0; i < 2; i++) submit(new_job(3));
    doorbell();
    settle();
    rd_check(REG_CQ_COUNT, 2, "two entries");
    check(irq == 0, "interrupt while IRQ_EN clear");
    wr(REG_CTRL, CTRL_ENABLE | CTRL_IRQ_EN);
    wait_cycles(1);
    check(irq == 1, "no interrupt with IRQ_EN and entries");
    pop_check(popped);
    wait_cycles(1);
    check(irq == 1, "interrupt dropped with one entry left");
    wr(REG_CTRL, CTRL_ENABLE);
    wait_cycles(1);
    check(irq == 0, "interrupt after IRQ_EN cleared");
    wr(REG_CTRL, CTRL_ENABLE | CTRL_IRQ_EN);
    pop_check(popped);
    wait_cycles(1);
    check(irq == 0, "interrupt with an empty queue");
    rd_check(REG_CQ_COUNT, 0, "queue empty");
    wr(REG_CTRL, CTRL_ENABLE);
  endtask

  // Cycle counter and the CYCLE_HI latch
  task automatic test_cycle();
    logic [31:0] lo;
    logic [31:0] hi;
    u64_t at;
    $display("cmd: cycle counter");
    rd(REG_CYCLE_LO, lo);
    at = last_ar_cycle;
    rd(REG_CYCLE_HI, hi);
    check({hi, lo} == at, $sformatf("cycle read %h, expected %h", {hi, lo}, at));

    // Move the counter close to the carry into the upper half
    @(negedge clk);
    u_dut.u_regs.cycle_lo_q = 32'hFFFF_FF00;
    tb_cycle = 64'h0000_0000_FFFF_FF00;
    wait_cycles(100);
    rd(REG_CYCLE_LO, lo);
    at = last_ar_cycle;
    rd(REG_CYCLE_HI, hi);
    check({hi, lo} == at, $sformatf("cycle read %h, expected %h", {hi, lo}, at));
    wait_cycles(300);
    rd_check(REG_CYCLE_HI, at[63:32], "CYCLE_HI holds until the next CYCLE_LO read");
    rd(REG_CYCLE_LO, lo);
    at = last_ar_cycle;
    rd(REG_CYCLE_HI, hi);
    check({hi, lo} == at, $sformatf("cycle read %h after the carry, expected %h", {hi, lo}, at));
    check(hi == 1, "carry into CYCLE_HI");
  endtask

  // ECC registers and stray responses
  task automatic test_ecc_stray();
    $display("cmd: ECC registers and stray responses");
    wr(REG_ECC_INJECT, 32'hFFFF_C685);
    rd_check(REG_ECC_INJECT, 32'h0003_4605, "ECC_INJECT write");
    check(inject_arm && inject_two && inject_bit0 == 7'd5 && inject_bit1 == 7'd70,
          "injection outputs");
    @(negedge clk);
    inject_done = 1;
    @(negedge clk);
    inject_done = 0;
    rd_check(REG_ECC_INJECT, 32'h0002_4605, "ARM cleared by the flip");
    check(!inject_arm, "arm output after the flip");
    wr(REG_ECC_INJECT, 32'h0001_0000, 4'b0100);
    rd_check(REG_ECC_INJECT, 32'h0001_4605, "ECC_INJECT byte strobe");
    check(inject_arm && !inject_two, "arm output after the strobed write");
    wr(REG_ECC_INJECT, 32'h0000_0102);
    rd_check(REG_ECC_INJECT, 32'h0000_0102, "disarm");
    check(!inject_arm, "arm output after disarm");

    ecc_corrected = 32'h1234_5678;
    ecc_uncorrected = 32'h9ABC_DEF0;
    clear_pulses = '{0, 0};
    rd_check(REG_ECC_CORRECTED, 32'h1234_5678, "ECC_CORRECTED");
    rd_check(REG_ECC_UNCORRECTED, 32'h9ABC_DEF0, "ECC_UNCORRECTED");
    wr(REG_ECC_CORRECTED, 32'h0, 4'b0000);
    wait_cycles(3);
    check(clear_pulses[0] == 1 && clear_pulses[1] == 0, $sformatf(
          "clear pulses %0d %0d after an ECC_CORRECTED write", clear_pulses[0], clear_pulses[1]));
    rd_check(REG_ECC_CORRECTED, 0, "ECC_CORRECTED cleared");
    rd_check(REG_ECC_UNCORRECTED, 32'h9ABC_DEF0, "ECC_UNCORRECTED kept");
    wr(REG_ECC_UNCORRECTED, 32'h5);
    wait_cycles(3);
    check(clear_pulses[0] == 1 && clear_pulses[1] == 1, "clear pulse for ECC_UNCORRECTED");
    rd_check(REG_ECC_UNCORRECTED, 0, "ECC_UNCORRECTED cleared");
    wr(REG_ECC_INJECT, 0);

    @(negedge clk);
    rob_stray = 1;
    @(negedge clk);
    rob_stray = 0;
    rd_check(REG_STATUS, 32'h3, "PROTO_ERR from the reorder buffer");
    wr(REG_STATUS, 32'h2, 4'b1110);
    rd_check(REG_STATUS, 32'h3, "PROTO_ERR kept without strobe");
    wr(REG_STATUS, 32'hFFFF_FFFB);
    rd_check(REG_STATUS, 32'h1, "PROTO_ERR cleared");
    @(negedge clk);
    ow_stray = 1;
    @(negedge clk);
    ow_stray = 0;
    rd_check(REG_STATUS, 32'h3, "PROTO_ERR from the output writer");
    wr(REG_STATUS, 32'h2);
    rd_check(REG_STATUS, 32'h1, "PROTO_ERR cleared again");
  endtask

  // Random jobs, faults and stalls
  task automatic test_random(input string what, input int jobs);
    $display("cmd: %s, %0d jobs", what, jobs);
    set_knobs_random();
    configure_ring(rand_addr() & 64'h0000_0FFF_FFFF_FFC0, $urandom_range(40, 2));
    popper_on = 1;
    for (int i = 0; i < jobs; i++) begin
      job_c   j = new_job(F_MAX - 1);
      fault_e kind = F_NONE;
      if ($urandom_range(9) == 0) begin
        fault_e barrier_faults[5] = '{
            F_LIST_BATCH_ZERO,
            F_LIST_ALIGN,
            F_LIST_HIGH,
            F_UNPIN_ALL_ODD,
            F_DESC_READ
        };
        make_barrier(j, $urandom_range(3, 1));
        if ($urandom_range(3) == 0) kind = barrier_faults[$urandom_range(4)];
      end else if ($urandom_range(9) == 0) begin
        fault_e backward_faults[6] = '{
            F_BW_FORMAT,
            F_BW_OUT_IGNORED,
            F_BW_BATCH_ZERO,
            F_DESC_READ,
            F_TABLE_READ_MID,
            F_BW_FLAGS_IGNORED
        };
        make_backward(j);
        if ($urandom_range(2) == 0) kind = backward_faults[$urandom_range(5)];
      end else if ($urandom_range(3) == 0) begin
        kind = fault_e'($urandom_range(int'(F_KINDS) - 1, 1));
      end
      apply_fault(j, kind);
      submit(j, kind);
      if ($urandom_range(3) == 0 || i == jobs - 1) doorbell();
      if ($urandom_range(20) == 0) set_knobs_random();
    end
    drain(what);
    popper_stop();
  endtask

  // Reset with control reads, tokens and job ends outstanding
  task automatic test_reset_mid_traffic();
    int base;
    $display("cmd: reset in mid-traffic");
    set_knobs_random();
    ow_end_min = 100;
    ow_end_max = 300;
    configure_ring(64'h0000_0000_0C00_0000, 30);
    base = fetched_count;
    for (int i = 0; i < 20; i++) submit(new_job(F_MAX - 1));
    doorbell();
    while (fetched_count < base + 6) @(negedge clk);
    check(fetched_count > ended_count, "no job in flight at the reset");
    wait_cycles($urandom_range(20, 0));

    reset_with_held_read("mid-traffic reset");
  endtask

  // Reset while a read is held, which must not be accepted, then access in the first cycle
  task automatic reset_with_held_read(input string what);
    axil_lock();
    #2;
    rst_raw_n = 1'b0;
    @(negedge clk);
    s_axil_arvalid = 1;
    s_axil_araddr  = REG_ID;
    repeat (5) begin
      @(posedge clk);
      check(!s_axil_arready && !s_axil_awready && !s_axil_wready, "ready during reset");
      check(!hot_job_valid && !hot_creq_ready, "pin job or fill read ready during reset");
    end
    @(negedge clk);
    s_axil_arvalid = 0;
    axil_busy = 0;
    #2;
    rst_raw_n = 1'b1;
    first_cycle_access(what);
    test_reset_values({"after ", what});
    check((fetch_q.size() == 0) && (cq_q.size() == 0) && (hot_q.size() == 0), "model not reset");
  endtask

  // Cache counters, their clears and the cache injection register. HOT_UPDATED sits
  // apart from the other cache counters.
  function automatic logic [11:0] hot_count_addr(int c);
    return (c == int'(HOT_CNT_UPDATED)) ? REG_HOT_UPDATED : REG_HOT_LOOKUPS + 12'(4 * c);
  endfunction

  task automatic hot_count_check(input int c, input string what);
    logic [31:0] data;
    rd(hot_count_addr(c), data);
    check(data == u_hot.history[c][last_ar_cycle%64], $sformatf(
          "%s: counter %0d read %h, stand-in held %h at the read",
          what,
          c,
          data,
          u_hot.history[c][last_ar_cycle%64]
          ));
  endtask

  // Write an injection register in the cycle its flip is reported
  task automatic wr_inject_with_done(input logic [31:0] data, input bit grad = 0);
    axil_lock();
    @(negedge clk);
    s_axil_awvalid = 1;
    s_axil_awaddr  = grad ? REG_GRAD_INJECT : REG_HOT_INJECT;
    s_axil_wvalid  = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1;
    if (grad) u_grad.done_pulse = 1;
    else hot_inject_done = 1;
    @(posedge clk);
    check(s_axil_awready && s_axil_wready && !s_axil_bvalid,
          "idle slave not ready for an injection write");
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    hot_inject_done = 0;
    u_grad.done_pulse = 0;
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk);
    s_axil_bready = 0;
    axil_busy = 0;
  endtask

  task automatic test_hot_registers();
    int pulses_before[HOT_COUNTERS];
    hot_inject_t expected;
    $display("cmd: cache counters and HOT_INJECT");

    // Reads of every counter in hot_cnt_e order
    @(negedge clk);
    for (int c = 0; c < HOT_COUNTERS; c++) u_hot.counter[c] = $urandom;
    wait_cycles(2);
    for (int c = 0; c < HOT_COUNTERS; c++) hot_count_check(c, "counter read");

    // A write clears exactly the counters that are not levels
    for (int c = 0; c < HOT_COUNTERS; c++) begin
      foreach (pulses_before[i]) pulses_before[i] = u_hot.clear_pulses[i];
      wr(hot_count_addr(c), $urandom, 4'($urandom));
      wait_cycles(3);
      if (CLEARABLE[c]) begin
        check(u_hot.last_clear_cycle[c] == last_wr_cycle, $sformatf(
              "counter %0d clear pulse in cycle %0d for a write taken in cycle %0d",
              c,
              u_hot.last_clear_cycle[c],
              last_wr_cycle
              ));
      end
      for (int i = 0; i < HOT_COUNTERS; i++) begin
        check(u_hot.clear_pulses[i] - pulses_before[i] == ((i == c && CLEARABLE[c]) ? 1 : 0),
              $sformatf(
              "counter %0d got %0d clear pulses from a write to counter %0d",
              i,
              u_hot.clear_pulses[i] - pulses_before[i],
              c
              ));
      end
      hot_count_check(c, "counter after its write");
      if (CLEARABLE[c]) check(u_hot.counter[c] == 0, $sformatf("counter %0d not cleared", c));
    end

    // Counting every cycle, the clear wins in its own cycle
    @(negedge clk);
    for (int c = 0; c < HOT_COUNTERS; c++) u_hot.counter[c] = 32'(1000 * c);
    u_hot.count_increment = 1;
    for (int c = 0; c < HOT_COUNTERS; c++) begin
      if (!CLEARABLE[c]) continue;
      wr(hot_count_addr(c), 0);
      hot_count_check(c, "counter counting after its clear");
      check(
          u_hot.history[c][last_ar_cycle%64] == 32'(last_ar_cycle - u_hot.last_clear_cycle[c] - 1),
          $sformatf(
          "counter %0d read %0d cycles after its clearing write holds %0d",
          c,
          last_ar_cycle - u_hot.last_clear_cycle[c],
          u_hot.history[c][last_ar_cycle%64]
          ));
    end
    @(negedge clk);
    u_hot.counter[HOT_CNT_HITS] = 32'hFFFF_FFFE;
    wait_cycles(4);
    hot_count_check(HOT_CNT_HITS, "saturated counter");
    check(u_hot.counter[HOT_CNT_HITS] == 32'hFFFF_FFFF, "stand-in counter did not saturate");
    u_hot.count_increment = 0;
    wr(REG_HOT_LOOKUPS + 12'(4 * HOT_CNT_HITS), 0);
    @(negedge clk);
    for (int c = 0; c < HOT_COUNTERS; c++) u_hot.counter[c] = '0;

    // Every field of HOT_INJECT, with the gaps reading zero
    wr(REG_HOT_INJECT, 32'hFFFF_FFFF);
    rd_check(REG_HOT_INJECT, 32'h007F_7F7F, "HOT_INJECT every field");
    expected = '{word: 3'd7, target: hot_inj_e'(2'd3), two: 1'b1, bit1: 7'h7F, bit0: 7'h7F};
    check(hot_inject_arm && (hot_inject == expected), "cache injection outputs");
    wr(REG_HOT_INJECT, 32'h0025_4A13);
    rd_check(REG_HOT_INJECT, 32'h0025_4A13, "HOT_INJECT fields");
    expected = '{word: 3'd2, target: HOT_INJ_SIDE, two: 1'b0, bit1: 7'h4A, bit0: 7'h13};
    check(hot_inject_arm && (hot_inject == expected), "cache injection outputs after a write");

    // The flip clears ARM and nothing else
    @(negedge clk);
    hot_inject_done = 1;
    @(negedge clk);
    hot_inject_done = 0;
    rd_check(REG_HOT_INJECT, 32'h0024_4A13, "ARM cleared by the flip");
    check(!hot_inject_arm && (hot_inject == expected), "cache injection outputs after the flip");
    wr(REG_HOT_INJECT, 32'h0001_0000, 4'b0100);
    rd_check(REG_HOT_INJECT, 32'h0001_4A13, "HOT_INJECT byte strobe");
    expected = '{word: 3'd0, target: HOT_INJ_DATA, two: 1'b0, bit1: 7'h4A, bit0: 7'h13};
    check(hot_inject_arm && (hot_inject == expected),
          "cache injection outputs after the strobed write");

    // A write in the cycle of the flip wins, whether it sets ARM or not
    wr(REG_HOT_INJECT, 32'h0000_0000);
    wr_inject_with_done(32'h0049_0305);
    rd_check(REG_HOT_INJECT, 32'h0049_0305, "write wins over the flip");
    check(hot_inject_arm, "arm output after the write met the flip");
    wr_inject_with_done(32'h0048_0305);
    rd_check(REG_HOT_INJECT, 32'h0048_0305, "disarming write with the flip");
    check(!hot_inject_arm, "arm output after a disarming write met the flip");
    wr(REG_HOT_INJECT, 32'h0001_0000);
    @(negedge clk);
    hot_inject_done = 1;
    @(negedge clk);
    hot_inject_done = 0;
    rd_check(REG_HOT_INJECT, 32'h0000_0000, "ARM cleared after a plain arm");
    check(!hot_inject_arm, "arm output after the flip");
  endtask

  // Gradient unit counters and the accumulator injection register
  task automatic grad_count_check(input int c, input string what);
    logic [31:0] data;
    rd(REG_GRAD_CONTRIB + 12'(4 * c), data);
    check(data == u_grad.history[c][last_ar_cycle%64], $sformatf(
          "%s: gradient counter %0d read %h, stand-in held %h at the read",
          what,
          c,
          data,
          u_grad.history[c][last_ar_cycle%64]
          ));
  endtask

  task automatic test_grad_registers();
    int pulses_before[GRAD_COUNTERS];
    grad_inject_t expected;
    $display("cmd: gradient unit counters, GRAD_INJECT and BUILD3");
    rd_check(REG_BUILD3, BUILD3_VALUE, "BUILD3");

    // Reads of every counter in grad_cnt_e order
    @(negedge clk);
    for (int c = 0; c < GRAD_COUNTERS; c++) u_grad.counter[c] = $urandom;
    wait_cycles(2);
    for (int c = 0; c < GRAD_COUNTERS; c++) grad_count_check(c, "counter read");

    // A write clears its own counter and no other, whatever its data and strobes
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      foreach (pulses_before[i]) pulses_before[i] = u_grad.clear_pulses[i];
      wr(REG_GRAD_CONTRIB + 12'(4 * c), $urandom, 4'($urandom));
      wait_cycles(3);
      check(u_grad.last_clear_cycle[c] == last_wr_cycle, $sformatf(
            "gradient counter %0d clear pulse in cycle %0d for a write taken in cycle %0d",
            c,
            u_grad.last_clear_cycle[c],
            last_wr_cycle
            ));
      for (int i = 0; i < GRAD_COUNTERS; i++) begin
        check(u_grad.clear_pulses[i] - pulses_before[i] == ((i == c) ? 1 : 0), $sformatf(
              "gradient counter %0d got %0d clear pulses from a write to counter %0d",
              i,
              u_grad.clear_pulses[i] - pulses_before[i],
              c
              ));
      end
      grad_count_check(c, "counter after its write");
      check(u_grad.counter[c] == 0, $sformatf("gradient counter %0d not cleared", c));
    end

    // Counting every cycle, the clear wins in its own cycle
    @(negedge clk);
    for (int c = 0; c < GRAD_COUNTERS; c++) u_grad.counter[c] = 32'(1000 * c);
    u_grad.count_increment = 1;
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      wr(REG_GRAD_CONTRIB + 12'(4 * c), 0);
      grad_count_check(c, "counter counting after its clear");
      check(
          u_grad.history[c][last_ar_cycle%64] ==
            32'(last_ar_cycle - u_grad.last_clear_cycle[c] - 1),
          $sformatf(
          "gradient counter %0d read %0d cycles after its clearing write holds %0d",
          c,
          last_ar_cycle - u_grad.last_clear_cycle[c],
          u_grad.history[c][last_ar_cycle%64]
          ));
    end
    u_grad.count_increment = 0;
    @(negedge clk);
    for (int c = 0; c < GRAD_COUNTERS; c++) u_grad.counter[c] = '0;

    // Every field of GRAD_INJECT, with the gaps reading zero
    wr(REG_GRAD_INJECT, 32'hFFFF_FFFF);
    rd_check(REG_GRAD_INJECT, 32'h007F_7F7F, "GRAD_INJECT every field");
    expected = '{codeword: 5'h1F, two: 1'b1, bit1: 7'h7F, bit0: 7'h7F};
    check(grad_inject_arm && (grad_inject == expected), "accumulator injection outputs");
    wr(REG_GRAD_INJECT, 32'h0025_4A13);
    rd_check(REG_GRAD_INJECT, 32'h0025_4A13, "GRAD_INJECT fields");
    expected = '{codeword: 5'd9, two: 1'b0, bit1: 7'h4A, bit0: 7'h13};
    check(grad_inject_arm && (grad_inject == expected),
          "accumulator injection outputs after a write");

    // The flip clears ARM and nothing else
    @(negedge clk);
    u_grad.done_pulse = 1;
    @(negedge clk);
    u_grad.done_pulse = 0;
    rd_check(REG_GRAD_INJECT, 32'h0024_4A13, "ARM cleared by the flip");
    check(!grad_inject_arm && (grad_inject == expected),
          "accumulator injection outputs after the flip");
    wr(REG_GRAD_INJECT, 32'h0003_0000, 4'b0100);
    rd_check(REG_GRAD_INJECT, 32'h0003_4A13, "GRAD_INJECT byte strobe");
    expected = '{codeword: 5'd0, two: 1'b1, bit1: 7'h4A, bit0: 7'h13};
    check(grad_inject_arm && (grad_inject == expected),
          "accumulator injection outputs after the strobed write");

    // A write in the cycle of the flip wins, whether it sets ARM or not
    wr(REG_GRAD_INJECT, 32'h0000_0000);
    wr_inject_with_done(32'h0049_0305, 1);
    rd_check(REG_GRAD_INJECT, 32'h0049_0305, "write wins over the flip");
    check(grad_inject_arm, "arm output after the write met the flip");
    wr_inject_with_done(32'h0048_0305, 1);
    rd_check(REG_GRAD_INJECT, 32'h0048_0305, "disarming write with the flip");
    check(!grad_inject_arm, "arm output after a disarming write met the flip");
    wr(REG_GRAD_INJECT, 32'h0001_0000);
    @(negedge clk);
    u_grad.done_pulse = 1;
    @(negedge clk);
    u_grad.done_pulse = 0;
    rd_check(REG_GRAD_INJECT, 32'h0000_0000, "ARM cleared after a plain arm");
    check(!grad_inject_arm, "arm output after the flip");

    // The cache injection register is untouched by all of this
    rd_check(REG_HOT_INJECT, 32'h0000_0000, "HOT_INJECT after GRAD_INJECT writes");
  endtask

  // Counters that a register write clears
  typedef enum int {
    COUNTER_ECC,
    COUNTER_HOT,
    COUNTER_GRAD
  } counter_kind_e;

  function automatic logic [11:0] counter_addr(counter_kind_e kind, int index);
    case (kind)
      COUNTER_ECC: return (index == 0) ? REG_ECC_CORRECTED : REG_ECC_UNCORRECTED;
      COUNTER_HOT: return hot_count_addr(index);
      default: return REG_GRAD_CONTRIB + 12'(4 * index);
    endcase
  endfunction

  function automatic void counter_preset(counter_kind_e kind, int index, logic [31:0] value);
    case (kind)
      COUNTER_ECC: begin
        if (index == 0) ecc_corrected = value;
        else ecc_uncorrected = value;
      end
      COUNTER_HOT: u_hot.counter[index] = value;
      default: u_grad.counter[index] = value;
    endcase
  endfunction

  function automatic void counter_increment(counter_kind_e kind, bit on);
    case (kind)
      COUNTER_ECC: ecc_increment = on;
      COUNTER_HOT: u_hot.count_increment = on;
      default: u_grad.count_increment = on;
    endcase
  endfunction

  // Clear a counter with a write accepted in cycle c and read it with a read accepted in
  // cycle c + 1, while the counter increments in both cycles
  task automatic clear_then_read(input counter_kind_e kind, input int index, input string name);
    logic [11:0] addr = counter_addr(kind, index);
    logic [31:0] data = '1;
    u64_t write_cycle = 0;
    bit r_done = 0;
    bit b_done = 0;
    axil_lock();

    // Start from a count that is neither zero nor saturated
    @(negedge clk);
    counter_preset(kind, index, 32'($urandom_range(100_000, 2)));

    // Present the clearing write with the first increment
    @(negedge clk);
    s_axil_awvalid = 1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1;
    s_axil_wdata   = $urandom;
    s_axil_wstrb   = 4'($urandom);
    s_axil_bready  = 1;
    s_axil_rready  = 1;
    counter_increment(kind, 1);
    @(posedge clk);
    check(s_axil_awready && s_axil_wready && !s_axil_bvalid && !s_axil_rvalid, $sformatf(
          "%s: idle slave not ready for the clearing write", name));
    write_cycle = tb_cycle;

    // Present the read in the next cycle, with the second increment
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 1;
    s_axil_araddr  = addr;
    @(posedge clk);
    check(s_axil_arready && (tb_cycle == write_cycle + 1), $sformatf(
          "%s: read not accepted in the cycle after the write", name));
    if (s_axil_bvalid) b_done = 1;

    // Stop counting and collect the read data and the write response
    @(negedge clk);
    s_axil_arvalid = 0;
    counter_increment(kind, 0);
    for (int t = 0; t < 20 && !(r_done && b_done); t++) begin
      @(posedge clk);
      if (s_axil_rvalid && !r_done) begin
        data   = s_axil_rdata;
        r_done = 1;
      end
      if (s_axil_bvalid) b_done = 1;
      @(negedge clk);
    end
    s_axil_rready = 0;
    s_axil_bready = 0;
    axil_busy = 0;
    check(r_done && b_done, $sformatf("%s: clearing write or read did not complete", name));

    // The read sees the clear, and only the increment after it counts
    check(data == 0, $sformatf(
          "%s: read in the cycle after its clearing write returned %0d, expected 0", name, data));
    rd_check(addr, 1, $sformatf("%s: increments in the clearing cycle and the next", name));
  endtask

  task automatic test_clear_then_read();
    $display("cmd: counters read in the cycle after their clearing write");
    for (int i = 0; i < 2; i++) begin
      clear_then_read(COUNTER_ECC, i, (i == 0) ? "ECC_CORRECTED" : "ECC_UNCORRECTED");
    end
    for (int c = 0; c < HOT_COUNTERS; c++) begin
      if (CLEARABLE[c]) clear_then_read(COUNTER_HOT, c, $sformatf("cache counter %0d", c));
    end
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      clear_then_read(COUNTER_GRAD, c, $sformatf("gradient counter %0d", c));
    end

    // Leave every counter at zero for the tests that follow
    @(negedge clk);
    ecc_corrected   = '0;
    ecc_uncorrected = '0;
    for (int c = 0; c < HOT_COUNTERS; c++) u_hot.counter[c] = '0;
    for (int c = 0; c < GRAD_COUNTERS; c++) u_grad.counter[c] = '0;
  endtask

  // Backward jobs between gather, pin and unpin jobs that drain slowly
  function automatic job_c backward_job(int t_max);
    job_c j = new_job(t_max);
    make_backward(j);
    return j;
  endfunction

  task automatic test_backward();
    $display("cmd: backward jobs between gather, pin and unpin jobs");
    set_knobs_fast();
    ow_end_min = 100;
    ow_end_max = 250;
    creq_ready_pct = 70;
    hot_end_max = 60;
    grad_ready_pct = 30;
    idx_hold_max = 100;
    configure_ring(64'h0000_0000_1000_0000, 24);
    popper_on = 1;
    for (int rep = 0; rep < 3; rep++) begin
      job_c pin = new_job(4);
      make_barrier(pin, 1);

      // Gather, backward, gather
      submit(new_job(6));
      submit(backward_job(6));
      submit(new_job(6));

      // Pin, backward, then two backward jobs in a row and an unpin-all between them
      submit(pin);
      submit(backward_job(6));
      submit(backward_job(F_MAX - 1));
      begin
        job_c unpin_all = new_job(4);
        make_barrier(unpin_all, 3);
        submit(unpin_all);
      end
      submit(backward_job(3));
      submit(new_job(6));
      doorbell();
      drain("backward jobs");
    end

    // Rejected backward jobs behind slow gathers, each followed by a gather
    begin
      fault_e faults[7] = '{
          F_BW_FORMAT,
          F_BW_FORMAT_7,
          F_BW_BATCH_ZERO,
          F_BW_MODE_3,
          F_BW_ENTRY_DIM,
          F_DESC_READ,
          F_TABLE_READ_LAST
      };
      foreach (faults[i]) begin
        job_c j = new_job(5);
        submit(new_job(4));
        make_backward(j);
        apply_fault(j, faults[i]);
        submit(j, faults[i]);
        check(j.rejected, $sformatf("model outcome for backward fault %s", faults[i].name()));
        if (j.backward) cov_bw_rejected++;
        submit(new_job(4));
      end
      doorbell();
      drain("rejected backward jobs");
    end

    // Ignored fields of an accepted backward job
    begin
      fault_e faults[2] = '{F_BW_OUT_IGNORED, F_BW_FLAGS_IGNORED};
      foreach (faults[i]) begin
        job_c j = new_job(5);
        apply_fault(j, faults[i]);
        submit(new_job(4));
        submit(j);
        check(!j.rejected && j.backward, $sformatf(
              "model outcome for backward fault %s", faults[i].name()));
      end
      doorbell();
      drain("backward jobs with ignored fields");
    end
    popper_stop();
    set_knobs_fast();
  endtask

  // Pin and unpin jobs between gather jobs that drain slowly
  task automatic test_barriers();
    int kinds[10] = '{0, 0, 1, 0, 2, 0, 3, 0, 1, 0};
    $display("cmd: pin and unpin jobs between gather jobs");
    set_knobs_fast();
    ow_end_min = 100;
    ow_end_max = 250;
    hot_creq_pct = 60;
    creq_ready_pct = 70;
    hot_end_max = 60;
    configure_ring(64'h0000_0000_0D00_0000, 24);
    popper_on = 1;
    for (int rep = 0; rep < 3; rep++) begin
      foreach (kinds[i]) begin
        job_c j = new_job(6);
        if (kinds[i] != 0) make_barrier(j, kinds[i]);
        submit(j);
      end
      doorbell();
      drain("pin and unpin jobs");
    end

    // Rejected pin and unpin jobs, rejected kinds and both flags behind slow gathers
    begin
      fault_e faults[7] = '{
          F_LIST_BATCH_ZERO,
          F_LIST_ALIGN,
          F_LIST_HIGH,
          F_KIND_5,
          F_KIND_255,
          F_FLAG_7,
          F_FLAG_6
      };
      foreach (faults[i]) begin
        job_c j = new_job(4);
        submit(new_job(4));
        apply_fault(j, faults[i]);
        submit(j);
        if (faults[i] inside {F_KIND_5, F_KIND_255}) begin
          check(j.rejected && !j.barrier && (j.err == ERR_DESC_INVALID), $sformatf(
                "model outcome for %s", faults[i].name()));
          cov_kind_rejected++;
        end
      end
      submit(new_job(4));

      // A pin descriptor whose read fails is a gather job rejected with DESC_ERR
      begin
        job_c j = new_job(4);
        make_barrier(j, 1);
        submit(j, F_DESC_READ);
        check(j.rejected && !j.barrier && (j.err == ERR_DESC),
              "model outcome for a failed pin read");
      end
      submit(new_job(4));
      doorbell();
      drain("rejected pin and unpin jobs");
    end
    popper_stop();

    // A pin job takes the last free completion entry and holds the next fetch
    begin
      int   base = fetched_count;
      bit   popped;
      job_c pin = new_job(4);
      make_barrier(pin, 1);
      for (int i = 0; i < CQ_DEPTH - 1; i++) submit(new_job(4));
      submit(pin);
      submit(new_job(4));
      doorbell();
      settle();
      check(fetched_count - base == CQ_DEPTH, $sformatf(
            "%0d jobs started with a pin job in the last entry", fetched_count - base));
      rd_check(REG_CQ_COUNT, CQ_DEPTH, "queue full with the pin job's entry");
      pop_check(popped);
      settle();
      check(fetched_count - base == CQ_DEPTH + 1, "no fetch after a pop behind the pin job");
      popper_on = 1;
      drain("pin job in the last entry");
      popper_stop();
    end
    set_knobs_fast();
  endtask

  // STOP before and after a pin job is fetched
  task automatic test_hot_stop();
    int started;
    logic [31:0] status;
    job_c pin;
    $display("cmd: STOP with a pin job");
    set_knobs_fast();
    configure_ring(64'h0000_0000_0E00_0000, 12);
    wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    started = fetched_count;
    pin = new_job(4);
    make_barrier(pin, 1);
    submit(pin);
    submit(new_job(4));
    doorbell();
    wait_cycles(300);
    check(fetched_count == started, "descriptor fetched while STOP set");
    rd_check(REG_STATUS, 32'h1, "idle with a pin job queued under STOP");
    popper_on = 1;
    wr(REG_CTRL, CTRL_ENABLE);
    drain("pin job after STOP cleared");
    popper_stop();

    // STOP while the pin job waits behind gathers, then while it runs
    ow_end_min  = 200;
    ow_end_max  = 300;
    hot_end_min = 600;
    hot_end_max = 700;
    submit(new_job(4));
    submit(new_job(4));
    pin = new_job(4);
    make_barrier(pin, 2);
    submit(pin);
    submit(new_job(4));
    doorbell();
    while (!barrier_in_flight) @(negedge clk);
    wr(REG_CTRL, CTRL_ENABLE | CTRL_STOP);
    started = fetched_count;
    while (!hot_running) @(negedge clk);
    rd(REG_STATUS, status);
    check(status == 32'h10, $sformatf("STATUS %h while the unpin job runs alone", status));
    wait_cycles(900);
    check(fetched_count == started, "descriptor fetched under STOP after the unpin job");
    check(cq_q.size() == 3, $sformatf("%0d entries after the unpin job under STOP", cq_q.size()));
    rd_check(REG_STATUS, 32'h1, "idle after the unpin job under STOP");
    popper_on = 1;
    wr(REG_CTRL, CTRL_ENABLE);
    drain("after STOP with an unpin job");
    popper_stop();
    set_knobs_fast();
  endtask

  // Reset while the fill engine has the control read channel
  task automatic test_reset_mid_pin();
    job_c pin;
    $display("cmd: reset in mid-pin");
    set_knobs_random();
    hot_end_min = 2000;
    hot_end_max = 3000;
    configure_ring(64'h0000_0000_0F00_0000, 16);
    popper_on = 1;
    submit(new_job(4));
    pin = new_job(4);
    make_barrier(pin, 1);
    pin.desc.batch = 16'd200;
    submit(pin);
    for (int i = 0; i < 4; i++) submit(new_job(4));
    doorbell();
    while (!hot_running) @(negedge clk);
    wait_cycles($urandom_range(40, 0));
    popper_stop();
    reset_with_held_read("mid-pin reset");
    check(!hot_running && !barrier_in_flight, "stand-in still running after reset");

    // Pin and gather jobs run again after the reset
    set_knobs_random();
    configure_ring(64'h0000_0000_0F80_0000, 16);
    popper_on = 1;
    for (int i = 0; i < 12; i++) begin
      job_c j = new_job(4);
      if (i % 3 == 1) make_barrier(j, $urandom_range(3, 1));
      submit(j);
    end
    doorbell();
    drain("after mid-pin reset");
    popper_stop();
  endtask

  initial begin
    $display("cmd: build NUM_RD_PORTS %0d IDS_PER_PORT %0d ARRAY_N %0d D_MAX %0d F_MAX %0d",
             NUM_RD_PORTS, IDS_PER_PORT, ARRAY_N, D_MAX, F_MAX);
    // Assert reset with an edge, so random initial state is cleared
    #1 rst_raw_n = 1'b0;
    repeat (3) @(posedge clk);
    #3;
    rst_raw_n = 1'b1;
    $display("cmd: reset values and the first cycle after reset");
    first_cycle_access("power-on reset");
    test_reset_values("after reset");
    test_registers();
    test_same_cycle();
    test_doorbell();
    test_ring_wrap();
    test_desc_checks();
    test_cq_full();
    test_stop_idle();
    test_irq();
    test_cycle();
    test_ecc_stray();
    test_hot_registers();
    test_grad_registers();
    test_clear_then_read();
    test_barriers();
    test_backward();
    test_hot_stop();
    test_random("random jobs", 1500);
    test_reset_mid_traffic();
    test_reset_mid_pin();
    test_random("random jobs after reset", 500);

    // Every interesting case was reached
    $display(
        "cmd: coverage: %0d split bursts, %0d 16-beat bursts, %0d descriptor reads during a table load",
        cov_split, cov_full_burst, cov_desc_overlap);
    $display(
        "cmd: coverage: %0d foreign beats, %0d/%0d table writes per half, %0d back-to-back ends",
        cov_noise, cov_half[0], cov_half[1], cov_end_back_to_back);
    check(cov_split > 0, "no table burst split at 4 KB");
    if (F_MAX - 1 >= CTRL_MAX_BEATS) check(cov_full_burst > 0, "no 16-beat table burst");
    check(cov_desc_overlap > 0, "no descriptor read while a table array loaded");
    check(cov_noise > 0, "no beat of another requester");
    check(cov_half[0] > 0 && cov_half[1] > 0, "a table RAM half never written");
    check(cov_end_back_to_back > 0, "no back-to-back job ends");
    $display(
        "cmd: coverage: %0d/%0d/%0d pin, unpin and unpin-all jobs, %0d rejected, %0d fetched behind gathers",
        cov_hot_jobs[0], cov_hot_jobs[1], cov_hot_jobs[2], cov_bar_rejected, cov_bar_behind);
    $display("cmd: coverage: %0d fill engine reads, %0d stalled offers, %0d rejected kinds",
             cov_hot_reads, cov_hot_creq_stall, cov_kind_rejected);
    check(cov_hot_jobs[0] > 0 && cov_hot_jobs[1] > 0 && cov_hot_jobs[2] > 0,
          "a pin or unpin kind never reached the fill engine");
    check(cov_bar_rejected > 0, "no rejected pin or unpin job");
    check(cov_bar_behind > 0, "no pin or unpin job fetched while gather jobs drained");
    check(cov_hot_reads > 0, "no fill engine read");
    check(cov_hot_creq_stall > 0, "no stalled fill engine read");
    check(cov_kind_rejected > 0, "no descriptor kind above 4");
    $display(
        "cmd: coverage: %0d backward jobs sent on, %0d rejected, %0d fetched behind other jobs",
        cov_bw_jobs, cov_bw_rejected, cov_bw_behind);
    check(cov_bw_jobs > 0, "no backward job reached the gradient unit");
    check(cov_bw_rejected > 0, "no rejected backward job");
    check(cov_bw_behind > 0, "no backward job fetched while other jobs drained");

    $display("cmd: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $display("FAIL cmd: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS cmd");
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $display("FAIL cmd: timed out");
    $fatal(1);
  end

endmodule
