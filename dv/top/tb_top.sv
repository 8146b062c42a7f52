// Feshie-EMB top-level testbench

module tb_top
  import fsh_pkg::*;
  import tb_top_pkg::*;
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

  // Register map of the interface specification
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD0 = 12'h004;
  localparam bit [11:0] REG_BUILD1 = 12'h008;
  localparam bit [11:0] REG_BUILD2 = 12'h00C;
  localparam bit [11:0] REG_CTRL = 12'h010;
  localparam bit [11:0] REG_STATUS = 12'h014;
  localparam bit [11:0] REG_RING_BASE_LO = 12'h020;
  localparam bit [11:0] REG_RING_BASE_HI = 12'h024;
  localparam bit [11:0] REG_RING_SIZE = 12'h028;
  localparam bit [11:0] REG_RING_TAIL = 12'h02C;
  localparam bit [11:0] REG_RING_HEAD = 12'h030;
  localparam bit [11:0] REG_CQ_COUNT = 12'h040;
  localparam bit [11:0] REG_CQ_TAG = 12'h044;
  localparam bit [11:0] REG_CQ_INFO = 12'h048;
  localparam bit [11:0] REG_CQ_ERR_SAMPLE = 12'h04C;
  localparam bit [11:0] REG_CQ_POISONED = 12'h050;
  localparam bit [11:0] REG_CQ_START_LO = 12'h054;
  localparam bit [11:0] REG_CQ_START_HI = 12'h058;
  localparam bit [11:0] REG_CQ_END_LO = 12'h05C;
  localparam bit [11:0] REG_CQ_END_HI = 12'h060;
  localparam bit [11:0] REG_CQ_POP = 12'h064;
  localparam bit [11:0] REG_ECC_INJECT = 12'h070;
  localparam bit [11:0] REG_ECC_CORRECTED = 12'h074;
  localparam bit [11:0] REG_ECC_UNCORRECTED = 12'h078;
  localparam bit [11:0] REG_CYCLE_LO = 12'h080;
  localparam bit [11:0] REG_CYCLE_HI = 12'h084;
  localparam bit [11:0] REG_HOT_LOOKUPS = 12'h090;
  localparam bit [11:0] REG_HOT_HITS = 12'h094;
  localparam bit [11:0] REG_HOT_ENTRIES = 12'h098;
  localparam bit [11:0] REG_HOT_FILL = 12'h09C;
  localparam bit [11:0] REG_HOT_ECC_CORRECTED = 12'h0A0;
  localparam bit [11:0] REG_HOT_ECC_UNCORR = 12'h0A4;
  localparam bit [11:0] REG_HOT_TAG_PARITY = 12'h0A8;
  localparam bit [11:0] REG_HOT_INJECT = 12'h0AC;
  localparam bit [11:0] REG_BUILD3 = 12'h018;
  localparam bit [11:0] REG_GRAD_CONTRIB = 12'h0B0;
  localparam bit [11:0] REG_GRAD_STALLS = 12'h0C8;
  localparam bit [11:0] REG_GRAD_HOLDS = 12'h0CC;
  localparam bit [11:0] REG_GRAD_INJECT = 12'h0D0;
  localparam bit [11:0] REG_HOT_UPDATED = 12'h0D4;

  localparam bit [31:0] ID_VALUE = 32'h4653_4801;
  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_STOP = 32'h2;
  localparam bit [31:0] CTRL_IRQ_EN = 32'h4;
  localparam bit [31:0] STATUS_IDLE = 32'h1;
  localparam bit [31:0] ECC_INJECT_ARM = 32'h1_0000;
  localparam bit [31:0] ECC_INJECT_MASK = 32'h3_7F7F;
  localparam bit [31:0] HOT_INJECT_MASK = 32'h7F_7F7F;
  localparam bit [31:0] BUILD2_VALUE = {16'(HOT_BEATS), 4'(HOT_WAYS), 12'(HOT_SETS)};
  localparam bit [31:0] BUILD3_VALUE = {4'h0, 4'(GRAD_WAYS), 8'(GRAD_SETS), 16'(GRAD_WORDS)};
  localparam bit [31:0] GRAD_INJECT_MASK = 32'h7F_7F7F;

  // GRAD_CONTRIB to GRAD_ECC_UNCORR in register order, then HOT_UPDATED
  localparam bit [11:0] GRAD_REG_ADDRS[GRAD_REGS] = '{
      12'h0B0,
      12'h0B4,
      12'h0B8,
      12'h0BC,
      12'h0C0,
      12'h0C4,
      12'h0D4
  };
  localparam string GRAD_REG_NAMES[GRAD_REGS] = '{
      "GRAD_CONTRIB",
      "GRAD_MERGED",
      "GRAD_ROWS",
      "GRAD_GROUPS",
      "GRAD_ECC_CORR",
      "GRAD_ECC_UNCORR",
      "HOT_UPDATED"
  };
  localparam string HOT_REG_NAMES[HOT_REGS] = '{
      "HOT_LOOKUPS",
      "HOT_HITS",
      "HOT_ENTRIES",
      "HOT_FILL",
      "HOT_ECC_CORRECTED",
      "HOT_ECC_UNCORR",
      "HOT_TAG_PARITY"
  };
  localparam bit [31:0] CQ_INFO_USED = 32'h003F_0FFF;

  // Without the cache RTL the engine has no BUILD2 or HOT_* registers, so those checks are left
  // out and the run says so
`ifdef FSH_HOT_RTL
  localparam bit HOT_RTL = 1'b1;
`else
  localparam bit HOT_RTL = 1'b0;
`endif

  // Without the backward unit the engine has no BUILD3 or GRAD_* registers and rejects kind 4
`ifdef FSH_GRAD_RTL
  localparam bit GRAD_RTL = 1'b1;
`else
  localparam bit GRAD_RTL = 1'b0;
`endif

  localparam int B_RELEASE_GAP = 8;
  localparam longint PROTO_ERR_LATENCY_MAX = 16;

  localparam real CLOCK_PERIOD = 2.5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Assert the reset with an edge before the first clock edge, so every flop with an
  // asynchronous reset leaves its random initial state at once
  initial #(CLOCK_PERIOD * 0.2) rst_n = 1'b0;

  // Engine ports
  logic                                     irq;
  logic                                     s_axil_awvalid;
  logic                                     s_axil_awready;
  logic [  AXIL_ADDR_W-1:0]                 s_axil_awaddr;
  logic [              2:0]                 s_axil_awprot;
  logic                                     s_axil_wvalid;
  logic                                     s_axil_wready;
  logic [  AXIL_DATA_W-1:0]                 s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0]                 s_axil_wstrb;
  logic                                     s_axil_bvalid;
  logic                                     s_axil_bready;
  logic [              1:0]                 s_axil_bresp;
  logic                                     s_axil_arvalid;
  logic                                     s_axil_arready;
  logic [  AXIL_ADDR_W-1:0]                 s_axil_araddr;
  logic [              2:0]                 s_axil_arprot;
  logic                                     s_axil_rvalid;
  logic                                     s_axil_rready;
  logic [  AXIL_DATA_W-1:0]                 s_axil_rdata;
  logic [              1:0]                 s_axil_rresp;
  logic [ NUM_RD_PORTS-1:0]                 m_axi_rd_arvalid;
  logic [ NUM_RD_PORTS-1:0]                 m_axi_rd_arready;
  logic [ NUM_RD_PORTS-1:0][    ADDR_W-1:0] m_axi_rd_araddr;
  logic [ NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] m_axi_rd_arid;
  logic [ NUM_RD_PORTS-1:0][ AXI_LEN_W-1:0] m_axi_rd_arlen;
  logic [ NUM_RD_PORTS-1:0][           2:0] m_axi_rd_arsize;
  logic [ NUM_RD_PORTS-1:0][           1:0] m_axi_rd_arburst;
  logic [ NUM_RD_PORTS-1:0]                 m_axi_rd_rvalid;
  logic [ NUM_RD_PORTS-1:0]                 m_axi_rd_rready;
  logic [ NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] m_axi_rd_rid;
  logic [ NUM_RD_PORTS-1:0][AXI_DATA_W-1:0] m_axi_rd_rdata;
  logic [ NUM_RD_PORTS-1:0][           1:0] m_axi_rd_rresp;
  logic [ NUM_RD_PORTS-1:0]                 m_axi_rd_rlast;
  logic                                     m_axi_wr_awvalid;
  logic                                     m_axi_wr_awready;
  logic [       ADDR_W-1:0]                 m_axi_wr_awaddr;
  logic [     AXI_ID_W-1:0]                 m_axi_wr_awid;
  logic [    AXI_LEN_W-1:0]                 m_axi_wr_awlen;
  logic [              2:0]                 m_axi_wr_awsize;
  logic [              1:0]                 m_axi_wr_awburst;
  logic                                     m_axi_wr_wvalid;
  logic                                     m_axi_wr_wready;
  logic [   AXI_DATA_W-1:0]                 m_axi_wr_wdata;
  logic [   AXI_STRB_W-1:0]                 m_axi_wr_wstrb;
  logic                                     m_axi_wr_wlast;
  logic                                     m_axi_wr_bvalid;
  logic                                     m_axi_wr_bready;
  logic [     AXI_ID_W-1:0]                 m_axi_wr_bid;
  logic [              1:0]                 m_axi_wr_bresp;

  fsh_top #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT),
      .ARRAY_N     (ARRAY_N),
      .D_MAX       (D_MAX),
`ifdef FSH_HOT_RTL
      .HOT_SETS    (HOT_SETS),
      .HOT_WAYS    (HOT_WAYS),
      .HOT_BEATS   (HOT_BEATS),
`endif
`ifdef FSH_GRAD_RTL
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS),
`endif
      .F_MAX       (F_MAX)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .irq             (irq),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_arsize (m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rready (m_axi_rd_rready),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rdata  (m_axi_rd_rdata),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_awaddr (m_axi_wr_awaddr),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awlen  (m_axi_wr_awlen),
      .m_axi_wr_awsize (m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_wdata  (m_axi_wr_wdata),
      .m_axi_wr_wstrb  (m_axi_wr_wstrb),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (m_axi_wr_bready),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .m_axi_wr_bresp  (m_axi_wr_bresp)
  );

  // Read memories, one per port
  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_rd_mem
    tb_axi_rd_mem #(
        .PORT        (p),
        .IDS_PER_PORT(IDS_PER_PORT)
    ) u_rd_mem (
        .clk    (clk),
        .rst_n  (rst_n),
        .arvalid(m_axi_rd_arvalid[p]),
        .arready(m_axi_rd_arready[p]),
        .araddr (m_axi_rd_araddr[p]),
        .arid   (m_axi_rd_arid[p]),
        .arlen  (m_axi_rd_arlen[p]),
        .rvalid (m_axi_rd_rvalid[p]),
        .rready (m_axi_rd_rready[p]),
        .rid    (m_axi_rd_rid[p]),
        .rdata  (m_axi_rd_rdata[p]),
        .rresp  (m_axi_rd_rresp[p]),
        .rlast  (m_axi_rd_rlast[p])
    );
  end

  // Write memory
  tb_axi_wr_mem u_wr_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_wr_awvalid),
      .awready(m_axi_wr_awready),
      .awaddr (m_axi_wr_awaddr),
      .awid   (m_axi_wr_awid),
      .awlen  (m_axi_wr_awlen),
      .wvalid (m_axi_wr_wvalid),
      .wready (m_axi_wr_wready),
      .wdata  (m_axi_wr_wdata),
      .wstrb  (m_axi_wr_wstrb),
      .wlast  (m_axi_wr_wlast),
      .bvalid (m_axi_wr_bvalid),
      .bready (m_axi_wr_bready),
      .bid    (m_axi_wr_bid),
      .bresp  (m_axi_wr_bresp)
  );

`ifdef FSH_IA_LATENCY_MON
  // Tile-row writes into the output buffer
  logic buffer_row_write;

`ifdef FSH_FLAT_RTL
  assign buffer_row_write = |(u_dut.u_flat.ram_we_q & ~u_dut.u_flat.ram_dense_q);
`else
  // A netlist of the flatten unit hides its RAM inputs, so the write is taken
  // FLAT_WR_DELAY cycles after the tile row, the delay its unit page gives.
  logic [FLAT_WR_DELAY-1:0] row_valid_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_valid_delay <= '0;
    else row_valid_delay <= FLAT_WR_DELAY'({row_valid_delay, u_dut.ia_flat_row_valid});
  end

  assign buffer_row_write = row_valid_delay[FLAT_WR_DELAY-1];
`endif

  // Interaction latency against the formula
  tb_ia_latency_mon #(
      .ARRAY_N(ARRAY_N)
  ) u_ia_latency_mon (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_spad_valid    (u_dut.pool_spad_valid),
      .spad_pool_ready    (u_dut.spad_pool_ready),
      .pool_spad_vec      (u_dut.pool_spad_vec),
      .spad_ia_start_valid(u_dut.spad_ia_start_valid),
      .buffer_row_write   (buffer_row_write)
  );
`endif

  // Gather and overlap measurements
  logic perf_piece_valid;
  fmt_e perf_piece_fmt;
  logic perf_piece_empty;
  int unsigned perf_row_entries;
  logic perf_alloc_valid;
  rob_alloc_t perf_alloc;
  logic [NUM_RD_PORTS-1:0] perf_burst_valid;
  rob_burst_t [NUM_RD_PORTS-1:0] perf_burst;

`ifdef FSH_PERF_NETS
  assign perf_piece_valid = u_dut.rob_deq_valid && u_dut.pool_pipe_en;
  assign perf_piece_fmt   = u_dut.rob_deq_piece.ctl.fmt;
  assign perf_piece_empty = u_dut.rob_deq_piece.ctl.empty;

  // Row-table occupancy from the issuer's entry credit
  assign perf_row_entries = ROB_ENTRIES - int'(u_dut.u_issue.entry_credit_q);

  // Allocations and ID-table writes that time the missed rows
  assign perf_alloc_valid = u_dut.issue_rob_alloc_valid;
  assign perf_alloc       = u_dut.issue_rob_alloc;
  assign perf_burst_valid = u_dut.issue_rob_burst_valid;
  assign perf_burst       = u_dut.issue_rob_burst;
`else
  assign perf_piece_valid = 1'b0;
  assign perf_piece_fmt   = FMT_FP32;
  assign perf_piece_empty = 1'b1;
  assign perf_row_entries = 0;
  assign perf_alloc_valid = 1'b0;
  assign perf_alloc       = '0;
  assign perf_burst_valid = '0;
  assign perf_burst       = '0;
`endif

  tb_perf_mon #(
      .NUM_RD_PORTS(NUM_RD_PORTS)
  ) u_perf_mon (
      .clk        (clk),
      .rst_n      (rst_n),
      .piece_valid(perf_piece_valid),
      .piece_fmt  (perf_piece_fmt),
      .piece_empty(perf_piece_empty),
      .row_entries(perf_row_entries),
      .alloc_valid(perf_alloc_valid),
      .alloc      (perf_alloc),
      .burst_valid(perf_burst_valid),
      .burst      (perf_burst),
      .rvalid     (m_axi_rd_rvalid),
      .rready     (m_axi_rd_rready),
      .rid        (m_axi_rd_rid),
      .rlast      (m_axi_rd_rlast)
  );

  // Cache events judged by the testbench, each set once it has been seen
  typedef enum int {
    HOT_SEEN_PIN_CLEAN,
    HOT_SEEN_PIN_INVALID,
    HOT_SEEN_PIN_REJECTED,
    HOT_SEEN_PIN_FULL,
    HOT_SEEN_PIN_RD_ERR,
    HOT_SEEN_UNPIN,
    HOT_SEEN_UNPIN_ALL,
    HOT_SEEN_FLIP_DATA_ONE,
    HOT_SEEN_FLIP_DATA_TWO,
    HOT_SEEN_FLIP_SIDE_ONE,
    HOT_SEEN_FLIP_SIDE_TWO,
    HOT_SEEN_FLIP_TAG_ONE,
    HOT_SEEN_FLIP_TAG_TWO,
    HOT_SEEN_CORRECTED,
    HOT_SEEN_UNCORRECTED,
    HOT_SEEN_PARITY,
    HOT_SEEN_EVENTS
  } hot_seen_e;

  bit [HOT_SEEN_EVENTS-1:0] hot_seen;

  // Mark the outcome of a pin or unpin job from its checked completion entry
  function automatic void cover_completion(int k, bit [31:0] info);
    bit [7:0] kind;
    bit [7:0] errors;
    if (k >= desc_images.size() || cq_expect[k].errors != info[7:0]) return;
    kind = desc_images[k].data[8*10+:8];
    errors = info[7:0];
    if (kind == 8'd1) begin
      if (errors == 0) hot_seen[HOT_SEEN_PIN_CLEAN] = 1'b1;
      if (errors[1] && cq_expect[k].poisoned != 0) hot_seen[HOT_SEEN_PIN_INVALID] = 1'b1;
      if (errors[1] && cq_expect[k].poisoned == 0) hot_seen[HOT_SEEN_PIN_REJECTED] = 1'b1;
      if (errors[4]) hot_seen[HOT_SEEN_PIN_RD_ERR] = 1'b1;
      if (errors[7]) hot_seen[HOT_SEEN_PIN_FULL] = 1'b1;
    end
    if (kind == 8'd2) hot_seen[HOT_SEEN_UNPIN] = 1'b1;
    if (kind == 8'd3) hot_seen[HOT_SEEN_UNPIN_ALL] = 1'b1;
  endfunction

  // Mark a flip applied, by target and bit count
  function automatic void cover_hot_flip(bit [31:0] value);
    case (value[19:18])
      2'd0: hot_seen[value[17] ? HOT_SEEN_FLIP_DATA_TWO : HOT_SEEN_FLIP_DATA_ONE] = 1'b1;
      2'd1: hot_seen[value[17] ? HOT_SEEN_FLIP_SIDE_TWO : HOT_SEEN_FLIP_SIDE_ONE] = 1'b1;
      2'd2: hot_seen[value[17] ? HOT_SEEN_FLIP_TAG_TWO : HOT_SEEN_FLIP_TAG_ONE] = 1'b1;
      default: ;
    endcase
  endfunction

  // Mark the error counters that the case drove above zero
  function automatic void cover_hot_counters();
    if (hot_regs_expect[4] != 0) hot_seen[HOT_SEEN_CORRECTED] = 1'b1;
    if (hot_regs_expect[5] != 0) hot_seen[HOT_SEEN_UNCORRECTED] = 1'b1;
    if (hot_regs_expect[6] != 0) hot_seen[HOT_SEEN_PARITY] = 1'b1;
  endfunction

`ifdef FSH_HOT_RTL
  // Lookups leaving the cache for the issuer
  logic    lookup_done;
  hotreq_t lookup;
  logic    lookup_hit;
  logic    lookup_miss;

  assign lookup_done = u_dut.hot_issue_row_valid && u_dut.issue_hot_row_ready;
  assign lookup = u_dut.hot_issue_row;
  assign lookup_hit = lookup_done && lookup.hit;
  assign lookup_miss = lookup_done && lookup.req.hot_lookup && !lookup.hit && !lookup.req.poison;

  c_hot_hit_fp32 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_FP32);
  c_hot_hit_fp16 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_FP16);
  c_hot_hit_bf16 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_BF16);
  c_hot_hit_int8 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_INT8);
  c_hot_hit_int4 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_INT4);
  c_hot_hit_e4m3 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_FP8_E4M3);
  c_hot_hit_e5m2 :
  cover property (@(posedge clk) lookup_hit && lookup.req.fmt == FMT_FP8_E5M2);
  c_hot_miss_fp32 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_FP32);
  c_hot_miss_fp16 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_FP16);
  c_hot_miss_bf16 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_BF16);
  c_hot_miss_int8 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_INT8);
  c_hot_miss_int4 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_INT4);
  c_hot_miss_e4m3 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_FP8_E4M3);
  c_hot_miss_e5m2 :
  cover property (@(posedge clk) lookup_miss && lookup.req.fmt == FMT_FP8_E5M2);
  c_hot_side_ue :
  cover property (@(posedge clk) lookup_done && lookup.req.poison && lookup.req.err == ERR_ECC_UE);
`endif

  // The outcomes below are marked only once the testbench has judged them against the model
  c_hot_pin_clean :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_PIN_CLEAN]));
  c_hot_pin_invalid :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_PIN_INVALID]));
  c_hot_pin_rejected :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_PIN_REJECTED]));
  c_hot_pin_full :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_PIN_FULL]));
  c_hot_pin_rd_err :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_PIN_RD_ERR]));
  c_hot_unpin :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_UNPIN]));
  c_hot_unpin_all :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_UNPIN_ALL]));
  c_hot_flip_data_one :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_FLIP_DATA_ONE]));
  c_hot_flip_data_two :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_FLIP_DATA_TWO]));
  c_hot_flip_side_one :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_FLIP_SIDE_ONE]));
  c_hot_flip_side_two :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_FLIP_SIDE_TWO]));
  c_hot_flip_tag_one :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_FLIP_TAG_ONE]));
  c_hot_flip_tag_two :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_FLIP_TAG_TWO]));
  c_hot_corrected :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_CORRECTED]));
  c_hot_uncorrected :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_UNCORRECTED]));
  c_hot_tag_parity :
  cover property (@(posedge clk) $rose(hot_seen[HOT_SEEN_PARITY]));

  // Backward outcomes judged by the testbench, each set once it has been seen
  typedef enum int {
    GRAD_SEEN_SUM_FP32,
    GRAD_SEEN_SUM_BF16,
    GRAD_SEEN_MEAN_FP32,
    GRAD_SEEN_MEAN_BF16,
    GRAD_SEEN_WSUM_FP32,
    GRAD_SEEN_WSUM_BF16,
    GRAD_SEEN_CLOSE_SET,
    GRAD_SEEN_CLOSE_WORDS,
    GRAD_SEEN_CLOSE_HIT,
    GRAD_SEEN_OFFSET_ERR,
    GRAD_SEEN_IDX_RANGE,
    GRAD_SEEN_RD_ERR,
    GRAD_SEEN_ECC_UE,
    GRAD_SEEN_WR_ERR,
    GRAD_SEEN_STALL,
    GRAD_SEEN_HOLD,
    GRAD_SEEN_UPDATE,
    GRAD_SEEN_EVENTS
  } grad_seen_e;

  bit [GRAD_SEEN_EVENTS-1:0] grad_seen;

  // Mark a backward job's mode, format, closes and errors once its completion entry matched
  // with no miss found so far
  function automatic void cover_grad_completion(int k, bit [31:0] info);
    grad_job_t job;
    if (!grad_job_info.exists(k) || cq_expect[k].errors != info[7:0] || error_count != 0) return;
    job = grad_job_info[k];
    case (job.mode)
      0: grad_seen[job.dy_bf16 ? GRAD_SEEN_SUM_BF16 : GRAD_SEEN_SUM_FP32] = 1'b1;
      1: grad_seen[job.dy_bf16 ? GRAD_SEEN_MEAN_BF16 : GRAD_SEEN_MEAN_FP32] = 1'b1;
      2: grad_seen[job.dy_bf16 ? GRAD_SEEN_WSUM_BF16 : GRAD_SEEN_WSUM_FP32] = 1'b1;
      default: ;
    endcase
    if (job.set_closes != 0) grad_seen[GRAD_SEEN_CLOSE_SET] = 1'b1;
    if (job.word_closes != 0) grad_seen[GRAD_SEEN_CLOSE_WORDS] = 1'b1;
    if (job.close_hits != 0) grad_seen[GRAD_SEEN_CLOSE_HIT] = 1'b1;
    if (info[2]) grad_seen[GRAD_SEEN_OFFSET_ERR] = 1'b1;
    if (info[3]) grad_seen[GRAD_SEEN_IDX_RANGE] = 1'b1;
    if (info[4]) grad_seen[GRAD_SEEN_RD_ERR] = 1'b1;
    if (info[5]) grad_seen[GRAD_SEEN_ECC_UE] = 1'b1;
    if (info[6]) grad_seen[GRAD_SEEN_WR_ERR] = 1'b1;
  endfunction

  c_grad_sum_fp32 :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_SUM_FP32]));
  c_grad_sum_bf16 :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_SUM_BF16]));
  c_grad_mean_fp32 :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_MEAN_FP32]));
  c_grad_mean_bf16 :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_MEAN_BF16]));
  c_grad_wsum_fp32 :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_WSUM_FP32]));
  c_grad_wsum_bf16 :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_WSUM_BF16]));
  c_grad_close_set :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_CLOSE_SET]));
  c_grad_close_words :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_CLOSE_WORDS]));
  c_grad_close_hit :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_CLOSE_HIT]));
  c_grad_offset_err :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_OFFSET_ERR]));
  c_grad_idx_range :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_IDX_RANGE]));
  c_grad_rd_err :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_RD_ERR]));
  c_grad_ecc_ue :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_ECC_UE]));
  c_grad_wr_err :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_WR_ERR]));
  c_grad_stall :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_STALL]));
  c_grad_hold :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_HOLD]));
  c_grad_update :
  cover property (@(posedge clk) $rose(grad_seen[GRAD_SEEN_UPDATE]));

  // Cycle count from the release of the synchronized reset
  logic out_of_reset;

  fsh_rst_sync_model u_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  always @(posedge clk) begin
    if (out_of_reset) tb_cycle <= tb_cycle + 1;
    else tb_cycle <= 0;
  end

  // Progress is engine traffic on a memory port, register polling does not count
  logic progress;

  always_comb begin
    progress = |(m_axi_rd_arvalid & m_axi_rd_arready) || |(m_axi_rd_rvalid & m_axi_rd_rready) ||
        (m_axi_wr_awvalid && m_axi_wr_awready) || (m_axi_wr_wvalid && m_axi_wr_wready) ||
        (m_axi_wr_bvalid && m_axi_wr_bready);
  end

  // Test state
  longint watchdog_cycles = 200000;
  longint max_cycles = 20000000;
  bit reset_mid;
  longint idle_cycles;
  longint total_cycles;
  string waiting_for = "reset";
  bit abort_run;
  bit irq_mode;
  int collected;
  int submitted;
  int attempt;
  int resets_in_traffic;
  bit reset_window;
  bit sweep_reseed;

  // Finish with one verdict line
  task automatic finish_test();
`ifdef FSH_IA_LATENCY_MON
    if (u_ia_latency_mon.samples_checked == 0 && expect_image.size() != 0 && collected != 0)
      report_error("interaction latency monitor saw no sample");
`endif
    if (error_count == 0) begin
      $display("PASS top %s seed %0d", case_dir, case_seed);
      $finish;
    end else begin
      $display("FAIL top %s seed %0d: %0d errors", case_dir, case_seed, error_count);
      $fatal(1, "top-level test failed");
    end
  endtask

  bit dump_now;

  task automatic dump_state();
    $display(
        "top: state at cycle %0d: %0d of %0d completions collected, %0d jobs submitted, irq %0d",
        tb_cycle, collected, num_jobs, submitted, irq);
    $display("top: write port: %0d bursts waiting for B, %0d bursts written", u_wr_mem.outstanding,
             u_wr_mem.bursts_written);
    dump_now = 1'b1;
    @(posedge clk);
  endtask

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_dump
    always @(posedge clk) begin
      if (dump_now)
        $display(
            "top: read port %0d: %0d bursts outstanding, %0d beats returned",
            p,
            g_rd_mem[p].u_rd_mem.outstanding,
            g_rd_mem[p].u_rd_mem.beats_returned
        );
    end
  end

  // Watchdog and cycle limit
  initial begin
    int collected_seen;
    collected_seen = 0;
    forever begin
      @(posedge clk);
      total_cycles++;
      idle_cycles = (progress || collected != collected_seen) ? 0 : idle_cycles + 1;
      collected_seen = collected;
      if (idle_cycles > watchdog_cycles) begin
        report_error($sformatf(
                     "watchdog: no memory traffic and no completion for %0d cycles while waiting for %s",
                     watchdog_cycles,
                     waiting_for
                     ));
        dump_state();
        finish_test();
      end
      if (total_cycles > max_cycles) begin
        report_error($sformatf(
                     "cycle limit of %0d reached while waiting for %s", max_cycles, waiting_for));
        dump_state();
        finish_test();
      end
    end
  end

  // Register accesses go through one driver thread, which keeps the compiled code small
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } reg_request_t;

  typedef struct {
    bit [31:0] data;
    longint    ar_cycle;
    longint    r_cycle;
  } reg_result_t;

  reg_request_t reg_requests[$];
  reg_result_t reg_results[int];
  int reg_issued;
  int reg_completed;

  task automatic reg_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            input bit [3:0] strb, output reg_result_t result);
    int ticket;
    reg_request_t request;
    ticket = reg_issued++;
    request.write = write;
    request.addr = addr;
    request.data = wdata;
    request.strb = strb;
    reg_requests.push_back(request);
    while (reg_completed <= ticket) @(posedge clk);
    result = reg_results[ticket];
    reg_results.delete(ticket);
  endtask

  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
    reg_result_t unused;
    reg_access(1'b1, addr, data, 4'hF, unused);
  endtask

  task automatic reg_write_strb(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb);
    reg_result_t unused;
    reg_access(1'b1, addr, data, strb, unused);
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    reg_result_t result;
    reg_access(1'b0, addr, '0, 4'h0, result);
    data = result.data;
  endtask

  task automatic reg_read_timed(input bit [11:0] addr, output reg_result_t result);
    reg_access(1'b0, addr, '0, 4'h0, result);
  endtask

  // Drive one access on the AXI4-Lite port, giving up when the run is aborted
  task automatic drive_access(input reg_request_t request, output reg_result_t result);
    bit address_done;
    bit data_done;
    result.data = '0;
    result.ar_cycle = -1;
    result.r_cycle = -1;
    if (request.write) begin
      s_axil_awaddr  <= request.addr;
      s_axil_awprot  <= 3'($urandom);
      s_axil_awvalid <= 1'b1;
      s_axil_wdata   <= request.data;
      s_axil_wstrb   <= request.strb;
      s_axil_wvalid  <= 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      while (!(address_done && data_done) && !abort_run) begin
        @(posedge clk);
        if (s_axil_awvalid && s_axil_awready) begin
          address_done = 1'b1;
          s_axil_awvalid <= 1'b0;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          data_done = 1'b1;
          s_axil_wvalid <= 1'b0;
        end
      end
      if (!abort_run) repeat ($urandom_range(2)) @(posedge clk);
      s_axil_bready <= 1'b1;
      while (!abort_run) begin
        @(posedge clk);
        if (s_axil_bvalid) break;
      end
      s_axil_bready <= 1'b0;
    end else begin
      s_axil_araddr  <= request.addr;
      s_axil_arprot  <= 3'($urandom);
      s_axil_arvalid <= 1'b1;
      while (!abort_run) begin
        @(posedge clk);
        if (s_axil_arready) break;
      end
      result.ar_cycle = tb_cycle;
      s_axil_arvalid <= 1'b0;
      if (!abort_run) repeat ($urandom_range(2)) @(posedge clk);
      s_axil_rready <= 1'b1;
      while (!abort_run) begin
        @(posedge clk);
        if (s_axil_rvalid) begin
          result.data = s_axil_rdata;
          result.r_cycle = tb_cycle;
          break;
        end
      end
      s_axil_rready <= 1'b0;
    end
  endtask

  initial begin
    forever begin
      reg_request_t request;
      reg_result_t  result;
      while (reg_requests.size() == 0) @(posedge clk);
      request = reg_requests.pop_front();
      drive_access(request, result);
      reg_results[reg_completed] = result;
      reg_completed++;
    end
  end

  task automatic reg_expect(input bit [11:0] addr, input bit [31:0] expected, input bit [31:0] mask,
                            input string name);
    bit [31:0] data;
    reg_read(addr, data);
    if (!abort_run && (data & mask) != (expected & mask))
      report_error($sformatf("%s reads 0x%08h, expected 0x%08h", name, data & mask, expected & mask
                   ));
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) begin
      if (abort_run) return;
      @(posedge clk);
    end
  endtask

  // Reset the engine and its memories, then access the registers in the first cycle out of reset
  task automatic apply_reset(input int cycles);
    bit [1:0] done;
    longint read_edge;
    longint write_edge;
    bit [31:0] read_data;
    bit [31:0] base_lo;
    int unsigned rd_open;

    // Let the register driver finish what the aborted run left
    while (reg_completed != reg_issued) @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    #(CLOCK_PERIOD * 0.3);
    rd_open = 0;
    for (int p = 0; p < NUM_RD_PORTS; p++) rd_open += rd_outstanding[p];
    if (tb_cycle != 0)
      $display(
          "top: reset at cycle %0d with %0d read bursts and %0d writes outstanding",
          tb_cycle,
          rd_open,
          wr_outstanding
      );
    if (reset_configured && attempt != 0 && (rd_open < reset_rd_outstanding ||
                                             wr_outstanding < reset_wr_outstanding))
      report_error($sformatf(
                   "reset in mid-traffic found %0d read bursts and %0d writes outstanding",
                   rd_open,
                   wr_outstanding
                   ));
    rst_n = 1'b0;

    // Seed the random stream again, so that every run of a clear sweep draws the same numbers
    if (sweep_reseed) void'($urandom(case_seed));
    abort_run = 1'b0;
    stray_enable = 1'b0;
    clear_run();
    repeat (cycles) @(posedge clk);
    #(CLOCK_PERIOD * 0.2);
    rst_n = 1'b1;

    // Offer a stray R beat from the edge that releases the synchronized reset, so the engine
    // takes it in the first cycle out of reset
    @(posedge clk);
    #(CLOCK_PERIOD * 0.2);
    if (case_checks.exists("stray_reset")) begin
      stray_r_port = 0;
      stray_r_id   = 0;
      stray_r_now  = 1'b1;
    end
    @(posedge clk);

    // Present a read and a write together in the first cycle the engine can accept them. The
    // read is of the register written, so it returns the reset value when both are accepted in
    // the same cycle
    waiting_for = "the register accesses in the first cycle out of reset";
    base_lo = {ring_base[31:6], 6'h0};
    s_axil_araddr  <= REG_RING_BASE_LO;
    s_axil_arvalid <= 1'b1;
    s_axil_awaddr  <= REG_RING_BASE_LO;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= ring_base[31:0];
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    done = '0;
    read_edge = -1;
    write_edge = -1;
    while (!(done[0] && s_axil_arvalid == 1'b0 && done[1])) begin
      @(posedge clk);
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_arvalid <= 1'b0;
        s_axil_rready  <= 1'b1;
        read_edge = tb_cycle;
      end
      if (s_axil_rready && s_axil_rvalid) begin
        s_axil_rready <= 1'b0;
        read_data = s_axil_rdata;
        done[0]   = 1'b1;
      end
      if (s_axil_awvalid && s_axil_awready) s_axil_awvalid <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) s_axil_wvalid <= 1'b0;
      if (write_edge < 0 && !(s_axil_awvalid && !s_axil_awready) &&
          !(s_axil_wvalid && !s_axil_wready)) begin
        write_edge = tb_cycle;
        s_axil_bready <= 1'b1;
      end
      if (s_axil_bready && s_axil_bvalid) begin
        s_axil_bready <= 1'b0;
        done[1] = 1'b1;
      end
    end
    $display("top: first register read accepted in cycle %0d, write in cycle %0d after reset",
             read_edge, write_edge);
    if (read_edge <= write_edge && read_data != 0)
      report_error($sformatf(
                   "RING_BASE_LO read with or before its first write returns 0x%08h, not the reset value",
                   read_data
                   ));
    if (read_edge > write_edge && read_data != 0 && read_data != base_lo)
      report_error($sformatf("RING_BASE_LO reads 0x%08h after the first write", read_data));
    reg_expect(REG_ID, ID_VALUE, '1, "ID just after reset");
    reg_expect(REG_RING_BASE_LO, base_lo, '1, "RING_BASE_LO after the first write");
  endtask

  // Check the completion entry of one job and pop it
  task automatic collect_completion(int k);
    bit [31:0] count;
    bit [31:0] tag;
    bit [31:0] info;
    bit [31:0] sample;
    bit [31:0] poisoned;
    bit [31:0] start_lo;
    bit [31:0] start_hi;
    bit [31:0] end_lo;
    bit [31:0] end_hi;
    bit irq_seen;
    cq_entry_t expected;
    string prefix;

    waiting_for = $sformatf("the completion entry of job %0d", k);
    reg_read(REG_CQ_COUNT, count);
    irq_seen = irq;

    // A read cut off by the reset in mid-traffic returns zero from the driver, not from the engine
    if (abort_run) return;
    if (count == 0) begin
      report_error($sformatf("CQ_COUNT is zero while job %0d was signalled", k));
      return;
    end
    if (irq_mode && !irq_seen)
      report_error($sformatf("irq low with IRQ_EN set and CQ_COUNT %0d", count));

    // An entry is written only after the write responses of its job and of every earlier job
    for (int j = 0; j <= k; j++) begin
      int unsigned acknowledged;
      acknowledged = 0;
      if (job_b_beats.exists(j)) acknowledged = job_b_beats[j];
      if (job_expect_beats.exists(j) && acknowledged < job_expect_beats[j])
        report_miss($sformatf(
                    "job %0d completion visible with %0d of the %0d output beats of job %0d acknowledged",
                    k,
                    acknowledged,
                    job_expect_beats[j],
                    j
                    ));
    end

    reg_read(REG_CQ_TAG, tag);
    reg_read(REG_CQ_INFO, info);
    reg_read(REG_CQ_ERR_SAMPLE, sample);
    reg_read(REG_CQ_POISONED, poisoned);
    reg_read(REG_CQ_START_LO, start_lo);
    reg_read(REG_CQ_START_HI, start_hi);
    reg_read(REG_CQ_END_LO, end_lo);
    reg_read(REG_CQ_END_HI, end_hi);
    reg_write(REG_CQ_POP, 32'h0);
    if (abort_run) return;

    expected = cq_expect[k];
    prefix   = $sformatf("job %0d completion", k);
    if (tag != expected.tag)
      report_miss($sformatf("%s tag: got 0x%08h expected 0x%08h", prefix, tag, expected.tag));
    if (info[7:0] != expected.errors)
      report_miss($sformatf(
                  "%s error bits: got 0x%02h expected 0x%02h", prefix, info[7:0], expected.errors));
    if (info[11:8] != expected.code)
      report_miss($sformatf(
                  "%s first error code: got %0d expected %0d", prefix, info[11:8], expected.code));
    if (32'(info[21:16]) != expected.feature)
      report_miss(
          $sformatf(
          "%s first error feature: got %0d expected %0d", prefix, info[21:16], expected.feature));
    if (32'(sample[15:0]) < expected.sample_min || 32'(sample[15:0]) > expected.sample_max)
      report_miss($sformatf(
                  "%s first error sample: got %0d expected %0d to %0d",
                  prefix,
                  sample[15:0],
                  expected.sample_min,
                  expected.sample_max
                  ));
    if (poisoned != expected.poisoned)
      report_miss($sformatf(
                  "%s poisoned bags: got %0d expected %0d", prefix, poisoned, expected.poisoned));
    if ((info & ~CQ_INFO_USED) != 0 || sample[31:16] != 0)
      report_error($sformatf(
                   "%s reserved bits set: CQ_INFO 0x%08h CQ_ERR_SAMPLE 0x%08h", prefix, info, sample
                   ));
    check_stamps(k, {start_hi, start_lo}, {end_hi, end_lo});
    cover_completion(k, info);
    cover_grad_completion(k, info);
  endtask

  longint previous_start;
  longint previous_end;
  longint previous_written_end;

  task automatic check_stamps(int k, longint start_stamp, longint end_stamp);
    string  prefix;
    longint accepted;
    prefix = $sformatf("job %0d stamps", k);
    accepted = job_desc_accept_cycle(k);
    if (start_stamp > end_stamp)
      report_miss($sformatf("%s: start %0d after end %0d", prefix, start_stamp, end_stamp));
    if (k != 0 && start_stamp <= previous_start)
      report_miss(
          $sformatf(
          "%s: start %0d not after the previous job's %0d", prefix, start_stamp, previous_start));
    // A job without writes ends no earlier than the job before it. A job with writes ends
    // at its last write response, which follows every earlier write response but may come
    // before the end of a rejected job ahead of it.
    if (k != 0 && !job_last_b_cycle.exists(k) && end_stamp < previous_end)
      report_miss($sformatf(
                  "%s: end %0d before the previous job's %0d", prefix, end_stamp, previous_end));
    if (k != 0 && job_last_b_cycle.exists(k) && end_stamp < previous_written_end)
      report_miss($sformatf(
                  "%s: end %0d before the previous writing job's %0d",
                  prefix,
                  end_stamp,
                  previous_written_end
                  ));

    // Start stamp at the AR handshake of the descriptor read
    if (accepted < 0) begin
      report_error($sformatf(
                   "%s: descriptor 0x%012h completed without a read", prefix, jobs[k].desc_addr));
    end else if (start_stamp != accepted) begin
      report_miss($sformatf(
                  "%s: start %0d, descriptor ARVALID from cycle %0d, AR handshake in cycle %0d",
                  prefix,
                  start_stamp,
                  job_desc_cycle(k),
                  accepted
                  ));
    end

    // End stamp at the last B handshake, or no later than the entry for a job without writes
    if (job_last_b_cycle.exists(k)) begin
      if (end_stamp != job_last_b_cycle[k])
        report_miss($sformatf(
                    "%s: end %0d, last write response in cycle %0d",
                    prefix,
                    end_stamp,
                    job_last_b_cycle[k]
                    ));
    end else if (end_stamp > tb_cycle) begin
      report_miss($sformatf(
                  "%s: end %0d of a job without writes, entry read in cycle %0d",
                  prefix,
                  end_stamp,
                  tb_cycle
                  ));
    end
    previous_start = start_stamp;
    previous_end   = end_stamp;
    if (job_last_b_cycle.exists(k)) previous_written_end = end_stamp;

    // Give a measurement the engine's own time for the job, which leaves out the testbench's
    // register accesses and completion polls
    if (measure_kind != "")
      $display("measure: job %0d took %0d cycles from its start stamp to its end stamp", k,
               end_stamp - start_stamp);
  endtask

  // A job with a flip armed ahead of it, or after a memory patch, is rung only once every earlier
  // job has been collected
  function automatic bit needs_idle(int k);
    return ecc_cases.exists(k) || hot_injects.exists(k) || grad_injects.exists(k) ||
        patch_jobs.exists(k - 1);
  endfunction

  // Software writes the descriptors into their ring slots and then rings the doorbell
  task automatic submit_jobs(int count);
    for (int k = submitted; k < count; k++) mem_image[desc_images[k].addr] = desc_images[k].data;
    submitted   = count;
    waiting_for = $sformatf("doorbell for %0d jobs", count);
    reg_write(REG_RING_TAIL, 32'(count % int'(ring_size)));
  endtask

  // Register file checks, with ENABLE clear and the engine idle
  localparam bit [11:0] UNMAPPED[16] = '{
      GRAD_RTL ? 12'h0D8 : 12'h0B0,
      GRAD_RTL ? 12'h0FC : 12'h018,
      12'h01C,
      12'h034,
      12'h038,
      12'h03C,
      12'h068,
      12'h06C,
      12'h07C,
      12'h088,
      12'h08C,
      12'h100,
      12'h410,
      12'h800,
      12'h828,
      12'hFFC
  };

  task automatic check_registers();
    bit [31:0] data;
    waiting_for = "the register checks";
    $display("top: register reset values, unmapped addresses and byte strobes");

    // Reset values
    reg_expect(REG_CTRL, 0, '1, "CTRL after reset");
    reg_expect(REG_STATUS, STATUS_IDLE, '1, "STATUS after reset");
    reg_expect(REG_RING_BASE_HI, 0, '1, "RING_BASE_HI after reset");
    reg_expect(REG_RING_SIZE, 0, '1, "RING_SIZE after reset");
    reg_expect(REG_RING_TAIL, 0, '1, "RING_TAIL after reset");
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after reset");
    for (bit [11:0] addr = REG_CQ_COUNT; addr <= REG_CQ_END_HI; addr += 4)
      reg_expect(addr, 0, '1, $sformatf("completion register 0x%03h after reset", addr));
    reg_expect(REG_ECC_INJECT, 0, '1, "ECC_INJECT after reset");
    reg_expect(REG_ECC_CORRECTED, 0, '1, "ECC_CORRECTED after reset");
    reg_expect(REG_ECC_UNCORRECTED, 0, '1, "ECC_UNCORRECTED after reset");
    reg_expect(REG_CYCLE_HI, 0, '1, "CYCLE_HI before any CYCLE_LO read");

    // Unmapped addresses read zero and ignore writes
    foreach (UNMAPPED[k]) reg_expect(UNMAPPED[k], 0, '1, $sformatf("unmapped 0x%03h", UNMAPPED[k]));
    foreach (UNMAPPED[k]) reg_write(UNMAPPED[k], '1);
    foreach (UNMAPPED[k])
      reg_expect(UNMAPPED[k], 0, '1, $sformatf("unmapped 0x%03h after a write", UNMAPPED[k]));
    reg_expect(REG_CTRL, 0, '1, "CTRL after writes to unmapped addresses");
    reg_expect(REG_RING_SIZE, 0, '1, "RING_SIZE after writes to unmapped addresses");
    reg_expect(REG_ECC_INJECT, 0, '1, "ECC_INJECT after writes to unmapped addresses");

    // Read-only registers ignore writes
    reg_write(REG_ID, 32'h1234_5678);
    reg_write(REG_BUILD0, '1);
    reg_write(REG_RING_HEAD, 32'h3);
    reg_write(REG_CQ_COUNT, '1);
    reg_write(REG_CQ_TAG, '1);
    reg_write(REG_CYCLE_HI, '1);
    reg_expect(REG_ID, ID_VALUE, '1, "ID after a write");
    reg_expect(REG_BUILD0, {8'(F_MAX), 8'(ARRAY_N), 8'(IDS_PER_PORT), 8'(NUM_RD_PORTS)}, '1,
               "BUILD0 after a write");
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after a write");
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after a write");
    reg_expect(REG_CQ_TAG, 0, '1, "CQ_TAG after a write");
    reg_write(REG_STATUS, '1);
    reg_expect(REG_STATUS, STATUS_IDLE, '1, "STATUS after writing ones");
    reg_write(REG_CQ_POP, 0);
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after a pop of the empty queue");

    // Address bits 1:0 are ignored
    reg_expect(12'h003, ID_VALUE, '1, "ID read at offset 3");
    reg_write(12'h02A, 32'h5);
    reg_expect(REG_RING_SIZE, 32'h5, '1, "RING_SIZE written at offset 0x02A");

    // Byte strobes
    reg_write(REG_RING_BASE_LO, 32'h89AB_CDFF);
    reg_expect(REG_RING_BASE_LO, 32'h89AB_CDC0, '1, "RING_BASE_LO with bits 5:0 written");
    reg_write_strb(REG_RING_BASE_LO, 32'h1122_3344, 4'b1000);
    reg_expect(REG_RING_BASE_LO, 32'h11AB_CDC0, '1, "RING_BASE_LO after a byte 3 write");
    reg_write_strb(REG_RING_BASE_LO, 32'h0000_007F, 4'b0001);
    reg_expect(REG_RING_BASE_LO, 32'h11AB_CD40, '1, "RING_BASE_LO after a byte 0 write");
    reg_write(REG_RING_BASE_HI, 32'hFFFF_1234);
    reg_expect(REG_RING_BASE_HI, 32'h0000_1234, '1, "RING_BASE_HI with bits 31:16 written");
    reg_write_strb(REG_RING_BASE_HI, 32'h0000_AB00, 4'b0010);
    reg_expect(REG_RING_BASE_HI, 32'h0000_AB34, '1, "RING_BASE_HI after a byte 1 write");
    reg_write(REG_RING_SIZE, 32'h0000_0203);
    reg_write_strb(REG_RING_SIZE, 32'h0000_FF07, 4'b0001);
    reg_expect(REG_RING_SIZE, 32'h0000_0207, '1, "RING_SIZE after a byte 0 write");
    reg_write_strb(REG_RING_SIZE, 32'hFFFF_FFFF, 4'b0000);
    reg_expect(REG_RING_SIZE, 32'h0000_0207, '1, "RING_SIZE after a write with no strobe");
    reg_write_strb(REG_ECC_INJECT, 32'hFFFF_FFFF, 4'b0011);
    reg_expect(REG_ECC_INJECT, 32'h0000_7F7F, '1, "ECC_INJECT with both bit fields written");
    reg_write(REG_ECC_INJECT, 0);
    reg_write_strb(REG_CTRL, 32'hFFFF_FF06, 4'b0001);
    reg_expect(REG_CTRL, 32'h6, '1, "CTRL with STOP and IRQ_EN");
    if (irq) report_error("irq high with the completion queue empty");
    reg_write(REG_CTRL, 0);

    // A RING_SIZE write that takes effect clears the tail
    reg_write(REG_RING_TAIL, 32'h5);
    reg_expect(REG_RING_TAIL, 32'h5, '1, "RING_TAIL with ENABLE clear");
    reg_write(REG_RING_SIZE, 32'h4);
    reg_expect(REG_RING_TAIL, 0, '1, "RING_TAIL after a RING_SIZE write");
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after a RING_SIZE write");

    // Counters clear on a write
    reg_write(REG_ECC_CORRECTED, '1);
    reg_write(REG_ECC_UNCORRECTED, '1);
    reg_expect(REG_ECC_CORRECTED, 0, '1, "ECC_CORRECTED after a write");
    reg_expect(REG_ECC_UNCORRECTED, 0, '1, "ECC_UNCORRECTED after a write");
    if (HOT_RTL) check_hot_registers();
    if (GRAD_RTL) check_grad_registers();
    if (desc_fetches != 0) report_error("descriptor read while ENABLE was clear");
  endtask

  // Backward registers: BUILD3, clearing writes of the counters and GRAD_INJECT fields
  task automatic check_grad_registers();
    $display("top: backward register reset values, clearing writes and GRAD_INJECT strobes");
    reg_expect(REG_BUILD3, BUILD3_VALUE, '1, "BUILD3 after reset");
    reg_expect(REG_GRAD_INJECT, 0, '1, "GRAD_INJECT after reset");
    for (bit [11:0] addr = REG_GRAD_CONTRIB; addr <= REG_GRAD_HOLDS; addr += 4)
      reg_expect(addr, 0, '1, $sformatf("backward counter 0x%03h after reset", addr));
    reg_expect(REG_HOT_UPDATED, 0, '1, "HOT_UPDATED after reset");
    reg_write(REG_BUILD3, '1);
    for (bit [11:0] addr = REG_GRAD_CONTRIB; addr <= REG_GRAD_HOLDS; addr += 4) reg_write(addr, '1);
    reg_write(REG_HOT_UPDATED, '1);
    reg_expect(REG_BUILD3, BUILD3_VALUE, '1, "BUILD3 after a write");
    for (bit [11:0] addr = REG_GRAD_CONTRIB; addr <= REG_GRAD_HOLDS; addr += 4)
      reg_expect(addr, 0, '1, $sformatf("backward counter 0x%03h after a write", addr));
    reg_expect(REG_HOT_UPDATED, 0, '1, "HOT_UPDATED after a write");

    // No accumulator word is written while idle, so ARM stays set until the write of zero
    reg_write_strb(REG_GRAD_INJECT, 32'hFFFF_FFFF, 4'b0011);
    reg_expect(REG_GRAD_INJECT, 32'h0000_7F7F, '1, "GRAD_INJECT with both bit fields written");
    reg_write_strb(REG_GRAD_INJECT, 32'hFFFF_FFFF, 4'b0100);
    reg_expect(REG_GRAD_INJECT, GRAD_INJECT_MASK, '1, "GRAD_INJECT with every field written");
    wait_cycles(20);
    reg_expect(REG_GRAD_INJECT, GRAD_INJECT_MASK, '1, "GRAD_INJECT armed while idle");
    reg_write(REG_GRAD_INJECT, 0);
    reg_expect(REG_GRAD_INJECT, 0, '1, "GRAD_INJECT after a write of zero");
  endtask

  // Cache registers: reset values, read-only fields, clearing writes and HOT_INJECT strobes
  task automatic check_hot_registers();
    $display("top: cache register reset values, clearing writes and HOT_INJECT strobes");
    reg_expect(REG_BUILD2, BUILD2_VALUE, '1, "BUILD2 after reset");
    for (int k = 0; k < HOT_REGS; k++)
      reg_expect(REG_HOT_LOOKUPS + 12'(4 * k), 0, '1, {HOT_REG_NAMES[k], " after reset"});
    reg_expect(REG_HOT_INJECT, 0, '1, "HOT_INJECT after reset");

    // Write ones everywhere, then every field reads zero except BUILD2
    reg_write(REG_BUILD2, '1);
    for (int k = 0; k < HOT_REGS; k++) reg_write(REG_HOT_LOOKUPS + 12'(4 * k), '1);
    reg_expect(REG_BUILD2, BUILD2_VALUE, '1, "BUILD2 after a write");
    for (int k = 0; k < HOT_REGS; k++)
      reg_expect(REG_HOT_LOOKUPS + 12'(4 * k), 0, '1, {HOT_REG_NAMES[k], " after a write"});

    // Target 3 is reserved, so ARM stays set and nothing is flipped before the write of zero
    reg_write_strb(REG_HOT_INJECT, 32'hFFFF_FFFF, 4'b0011);
    reg_expect(REG_HOT_INJECT, 32'h0000_7F7F, '1, "HOT_INJECT with both bit fields written");
    reg_write_strb(REG_HOT_INJECT, 32'hFFFF_FFFF, 4'b1100);
    reg_expect(REG_HOT_INJECT, HOT_INJECT_MASK, '1, "HOT_INJECT with every field written");
    wait_cycles(20);
    reg_expect(REG_HOT_INJECT, HOT_INJECT_MASK, '1, "HOT_INJECT armed at the reserved target");
    reg_write(REG_HOT_INJECT, 0);
    reg_expect(REG_HOT_INJECT, 0, '1, "HOT_INJECT after a write of zero");
  endtask

  // The cycle counter against the cycles of the AXI4-Lite read
  task automatic check_cycle_counter();
    reg_result_t low;
    reg_result_t later;
    bit [31:0] high;
    waiting_for = "the cycle counter checks";
    reg_read_timed(REG_CYCLE_LO, low);
    reg_read(REG_CYCLE_HI, high);
    reg_read_timed(REG_CYCLE_LO, later);
    if (abort_run) return;
    if (longint'(low.data) != low.ar_cycle)
      report_error($sformatf(
                   "CYCLE_LO reads %0d, read address accepted in cycle %0d", low.data, low.ar_cycle));
    if (high != 32'(tb_cycle >> 32))
      report_error($sformatf("CYCLE_HI reads 0x%08h after a CYCLE_LO read", high));
    if (later.data <= low.data)
      report_error($sformatf("CYCLE_LO reads %0d after %0d", later.data, low.data));
    $display("top: cycle counter %0d at cycle %0d", low.data, low.ar_cycle);
  endtask

  // DOORBELL_ERR and the ring registers frozen while ENABLE is set
  task automatic check_doorbell_error();
    waiting_for = "the doorbell error checks";
    $display("top: doorbell at RING_SIZE and ring writes with ENABLE set");
    reg_write(REG_RING_TAIL, ring_size);
    reg_expect(REG_RING_TAIL, 0, '1, "RING_TAIL after a doorbell at RING_SIZE");
    reg_expect(REG_STATUS, 32'h4, 32'h4, "STATUS.DOORBELL_ERR after a doorbell at RING_SIZE");
    reg_write(REG_RING_TAIL, 32'hFFFF);
    reg_write_strb(REG_STATUS, 32'h4, 4'b0000);
    reg_expect(REG_STATUS, 32'h4, 32'h4, "STATUS.DOORBELL_ERR after a write with no strobe");
    reg_write(REG_STATUS, 32'h0);
    reg_expect(REG_STATUS, 32'h4, 32'h4, "STATUS.DOORBELL_ERR after writing zero");
    reg_write(REG_STATUS, 32'h4);
    reg_expect(REG_STATUS, 32'h0, 32'h4, "STATUS.DOORBELL_ERR after writing one");
    reg_write(REG_RING_SIZE, ring_size + 5);
    reg_write(REG_RING_BASE_LO, ring_base[31:0] + 32'h40);
    reg_write(REG_RING_BASE_HI, 32'(ring_base[47:32]) + 1);
    reg_expect(REG_RING_SIZE, ring_size, '1, "RING_SIZE written with ENABLE set");
    reg_expect(REG_RING_BASE_LO, {ring_base[31:6], 6'h0}, '1,
               "RING_BASE_LO written with ENABLE set");
    reg_expect(REG_RING_BASE_HI, 32'(ring_base[47:32]), '1, "RING_BASE_HI written with ENABLE set");
    wait_cycles(200);
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after ignored doorbells");
    if (desc_fetches != 0) report_error("descriptor read after an ignored doorbell");
  endtask

  // Scenario checks cut off by the reset in mid-traffic
  localparam string STOP_IDLE_CHECK = "STOP and IDLE";
  localparam string CQ_FULL_CHECK = "full completion queue";

  bit checks_cut[string];
  bit cut_any;

  // Log the step the reset cut off and leave its registers to be judged after the reset
  function automatic bit cut_off(input string check, input string step);
    if (!abort_run) return 1'b0;
    $display("top: the reset in mid-traffic at cycle %0d cut off the %s check %s, %s",
             tb_cycle, check, step, "so that step is not judged in this run");
    checks_cut[check] = 1'b1;
    cut_any = 1'b1;
    return 1'b1;
  endfunction

  // The registers a cut-off check was reading, at their reset values
  task automatic check_after_cut();
    bit [31:0] count;
    if (checks_cut.exists(STOP_IDLE_CHECK)) begin
      $display("top: %s check cut off by the reset: CTRL, STATUS and the ring registers after it",
               STOP_IDLE_CHECK);
      reg_expect(REG_CTRL, 0, '1, "CTRL after a reset with STOP set");
      reg_expect(REG_STATUS, STATUS_IDLE, 32'h71, "STATUS after a reset with jobs in flight");
      reg_expect(REG_RING_SIZE, 0, '1, "RING_SIZE after a reset with STOP set");
      reg_expect(REG_RING_TAIL, 0, '1, "RING_TAIL after a reset with a descriptor waiting");
      reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after a reset with STOP set");
      reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after a reset with STOP set");
      if (desc_fetches != 0)
        report_error($sformatf("%0d descriptors read after a reset with STOP set", desc_fetches));
    end
    if (checks_cut.exists(CQ_FULL_CHECK)) begin
      $display("top: %s check cut off by the reset: the completion queue, STATUS and irq after it",
               CQ_FULL_CHECK);
      if (irq) report_error("irq high after a reset with completions waiting");
      reg_expect(REG_CTRL, 0, '1, "CTRL after a reset with completions waiting");
      reg_expect(REG_STATUS, STATUS_IDLE, 32'h79, "STATUS after a reset with completions waiting");
      for (bit [11:0] addr = REG_CQ_COUNT; addr <= REG_CQ_END_HI; addr += 4)
        reg_expect(addr, 0, '1, $sformatf(
                   "completion register 0x%03h after a reset with completions waiting", addr));
      reg_write(REG_CQ_POP, 0);
      reg_read(REG_CQ_COUNT, count);
      if (count != 0)
        report_error($sformatf("CQ_COUNT reads %0d after a pop of the queue emptied by reset",
                               count));
      reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after a reset with completions waiting");
    end
    checks_cut.delete();
  endtask

  // STOP holds back descriptor fetches and IDLE follows the jobs in flight
  task automatic check_stop_idle();
    bit [31:0] status;
    bit [31:0] head;
    bit [31:0] count;
    int unsigned fetched;
    longint deadline;
    bit [31:0] ctrl;
    bit ring_more;
    bit ring_idle;
    bit ring_waiting;
    waiting_for = "the STOP and IDLE checks";
    ctrl = irq_mode ? CTRL_IRQ_EN : 0;
    $display("top: STOP with job 0 in flight at cycle %0d", tb_cycle);
    reg_write(REG_CTRL, ctrl | CTRL_STOP);
    reg_read(REG_STATUS, status);
    if (cut_off(STOP_IDLE_CHECK, "as STOP was set")) return;
    if (status[0] || status[6:4] == 0)
      report_error($sformatf("STATUS reads 0x%08h with job 0 in flight", status));
    reg_write(REG_RING_SIZE, ring_size + 1);
    reg_expect(REG_RING_SIZE, ring_size, '1,
               "RING_SIZE written with ENABLE clear and a job in flight");
    reg_write(REG_CTRL, ctrl | CTRL_STOP | CTRL_ENABLE);

    // Ring for one more job, which must wait. A job with an injected flip, and the job after one
    // whose completion is not yet read, is rung only once the engine is idle, so that the flip
    // is armed with no other job in flight
    ring_more = submitted < int'(num_jobs) && submitted < collected + int'(ring_size) - 1;
    ring_idle = needs_idle(submitted) || (ecc_cases.exists(submitted - 1) && collected < submitted);
    if (ring_more && !ring_idle) submit_jobs(submitted + 1);

    // Jobs in flight finish and nothing more is fetched
    deadline = tb_cycle + 100000;
    do begin
      reg_read(REG_STATUS, status);
      if (cut_off(STOP_IDLE_CHECK, "while waiting for IDLE")) return;
    end while (!status[0] && tb_cycle < deadline);
    if (!status[0]) report_error("IDLE never set after STOP");
    if (status[6:4] != 0) report_error($sformatf("STATUS reads 0x%08h with IDLE set", status));

    // IDLE covers only the jobs fetched. A job rung before STOP and not yet fetched runs first
    // once STOP is cleared, so a flip armed now would land in its first chunk. Such a job is
    // already a descriptor waiting in the ring, and the job that needs an idle engine is left
    // to the doorbells, which ring it once every earlier job is collected
    ring_waiting = submitted > int'(desc_fetches);
    if (ring_more && ring_idle && !ring_waiting && patch_jobs.exists(submitted - 1) &&
        collected < submitted)
      report_error("the STOP check cannot ring a job that follows a memory patch");
    else if (ring_more && ring_idle && !ring_waiting) begin
      if (hot_injects.exists(submitted)) arm_hot_injection(submitted);
      if (grad_injects.exists(submitted)) arm_grad_injection(submitted);
      if (ecc_cases.exists(submitted)) arm_injection(submitted);
      submit_jobs(submitted + 1);
      if (cut_off(STOP_IDLE_CHECK, "as one more job was rung")) return;
    end
    reg_read(REG_RING_HEAD, head);
    if (cut_off(STOP_IDLE_CHECK, "with the engine stopped")) return;
    fetched = desc_fetches;
    if (head != fetched % ring_size || fetched == 0)
      report_error($sformatf("RING_HEAD %0d after %0d descriptor reads", head, fetched));
    if (submitted <= int'(fetched))
      report_error("no descriptor was waiting in the ring while STOP was set");
    wait_cycles(1000);
    reg_expect(REG_RING_HEAD, head, '1, "RING_HEAD while stopped");
    reg_expect(REG_STATUS, STATUS_IDLE, 32'h71, "STATUS while stopped");
    reg_read(REG_CQ_COUNT, count);
    if (cut_off(STOP_IDLE_CHECK, "with the engine stopped")) return;
    if (desc_fetches != fetched)
      report_error($sformatf("%0d descriptors read while stopped", desc_fetches - fetched));
    if (count != fetched - collected)
      report_error($sformatf(
                   "CQ_COUNT %0d after %0d jobs fetched and %0d popped", count, fetched, collected
                   ));
    $display("top: stopped with %0d jobs fetched, %0d completions waiting", fetched, count);
    reg_write(REG_CTRL, ctrl | CTRL_ENABLE);
    void'(cut_off(STOP_IDLE_CHECK, "as STOP was cleared"));
  endtask

  // A full completion queue holds back fetches until an entry is popped
  task automatic check_cq_full();
    bit [31:0] count;
    bit [31:0] status;
    longint deadline;
    waiting_for = "a full completion queue";
    deadline = tb_cycle + 200000;
    do begin
      wait_cycles(50);
      reg_read(REG_CQ_COUNT, count);
      if (cut_off(CQ_FULL_CHECK, "while the queue filled")) return;
    end while (count < CQ_DEPTH && tb_cycle < deadline);
    if (count != CQ_DEPTH) begin
      report_error($sformatf("CQ_COUNT reads %0d, expected a full queue of %0d", count, CQ_DEPTH));
      return;
    end
    $display("top: completion queue full at cycle %0d", tb_cycle);
    reg_read(REG_STATUS, status);
    if (cut_off(CQ_FULL_CHECK, "with the queue full")) return;
    if (status[3] != 1'b1 || status[6:4] != 0)
      report_error($sformatf("STATUS reads 0x%08h with the completion queue full", status));
    if (irq_mode && !irq) report_error("irq low with a full completion queue");
    wait_cycles(1000);
    reg_expect(REG_CQ_COUNT, CQ_DEPTH, '1, "CQ_COUNT while full");
    reg_expect(REG_RING_HEAD, CQ_DEPTH % ring_size, '1, "RING_HEAD while the queue is full");
    reg_expect(REG_STATUS, STATUS_IDLE | 32'h8, 32'h79, "STATUS while the queue is full");
    if (cut_off(CQ_FULL_CHECK, "with the queue full")) return;
    if (desc_fetches != CQ_DEPTH)
      report_error($sformatf(
                   "%0d descriptors read with a completion queue of %0d", desc_fetches, CQ_DEPTH));

    // One pop lets exactly one more job in
    collect_completion(collected);
    after_hot_job(collected);
    if (cut_off(CQ_FULL_CHECK, "as the oldest entry was popped")) return;
    collected++;
    deadline = tb_cycle + 20000;
    while (desc_fetches == CQ_DEPTH && tb_cycle < deadline && !abort_run) @(posedge clk);
    if (cut_off(CQ_FULL_CHECK, "after one pop")) return;
    if (desc_fetches != CQ_DEPTH + 1)
      report_error($sformatf("%0d descriptors read after one pop of a full queue", desc_fetches));
  endtask

  // Stray responses with nothing outstanding set PROTO_ERR and change nothing else
  task automatic check_proto_err();
    bit [31:0] head;
    waiting_for = "the stray response checks";
    $display("top: stray R beat and B response with the engine idle");
    reg_read(REG_RING_HEAD, head);
    stray_r_now = 1'b1;
    while (stray_r_now && !abort_run) @(posedge clk);
    wait_cycles(5);
    reg_expect(REG_STATUS, STATUS_IDLE | 32'h2, 32'h7F, "STATUS after a stray R beat");
    reg_write(REG_STATUS, 32'h2);
    reg_expect(REG_STATUS, STATUS_IDLE, 32'h7F, "STATUS after clearing PROTO_ERR");
    stray_b_now = 1'b1;
    while (stray_b_now && !abort_run) @(posedge clk);
    wait_cycles(5);
    reg_expect(REG_STATUS, STATUS_IDLE | 32'h2, 32'h7F, "STATUS after a stray B response");
    reg_write(REG_STATUS, 32'h2);
    reg_expect(REG_STATUS, STATUS_IDLE, 32'h7F, "STATUS after clearing PROTO_ERR");
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after stray responses");
    reg_expect(REG_RING_HEAD, head, '1, "RING_HEAD after stray responses");
  endtask

  // Arm a scratchpad flip for the next job, with the engine idle
  task automatic arm_injection(int k);
    bit [31:0] value;
    value = ecc_cases[k].inject;
    waiting_for = $sformatf("the ECC_INJECT write for job %0d", k);
    $display("top: job %0d: ECC_INJECT 0x%05h, then %0d corrected and %0d uncorrected words expected",
             k, value, ecc_cases[k].corrected, ecc_cases[k].uncorrected);
    reg_write(REG_ECC_INJECT, value);
    reg_expect(REG_ECC_INJECT, value, ECC_INJECT_MASK, "ECC_INJECT once armed");
  endtask

  // ARM cleared by the flip and the ECC counters of the job, which are then cleared
  task automatic check_injection(int k);
    bit [31:0] value;
    value = ecc_cases[k].inject & ~ECC_INJECT_ARM;
    waiting_for = $sformatf("the ECC counters of job %0d", k);
    reg_expect(REG_ECC_INJECT, value, ECC_INJECT_MASK, $sformatf("ECC_INJECT after job %0d", k));
    reg_expect(REG_ECC_CORRECTED, ecc_cases[k].corrected, '1,
               $sformatf("ECC_CORRECTED after job %0d", k));
    reg_expect(REG_ECC_UNCORRECTED, ecc_cases[k].uncorrected, '1,
               $sformatf("ECC_UNCORRECTED after job %0d", k));
    reg_write(REG_ECC_CORRECTED, 0);
    reg_write(REG_ECC_UNCORRECTED, 0);
  endtask

  // Arm a cache flip before a job, with every earlier job complete
  task automatic arm_hot_injection(int k);
    bit [31:0] value;
    value = hot_injects[k].inject;
    waiting_for = $sformatf("the HOT_INJECT write for job %0d", k);
    $display("top: job %0d: HOT_INJECT 0x%06h, %0d bit%s at target %0d, %0s", k, value,
             value[17] ? 2 : 1, value[17] ? "s" : "", value[19:18],
             hot_injects[k].applied ? "applied by the job" : "left armed by the job");
    reg_write(REG_HOT_INJECT, value);
    reg_expect(REG_HOT_INJECT, value, HOT_INJECT_MASK, "HOT_INJECT once armed");
  endtask

  // ARM clear once the job has applied the flip, set while no item of the target was written
  task automatic check_hot_injection(int k);
    bit [31:0] value;
    bit [31:0] data;
    value = hot_injects[k].inject;
    if (hot_injects[k].applied) value &= ~ECC_INJECT_ARM;
    waiting_for = $sformatf("HOT_INJECT after job %0d", k);
    reg_read(REG_HOT_INJECT, data);
    if (abort_run) return;
    if ((data & HOT_INJECT_MASK) != (value & HOT_INJECT_MASK))
      report_error($sformatf("HOT_INJECT after job %0d reads 0x%06h, expected 0x%06h", k,
                             data & HOT_INJECT_MASK, value & HOT_INJECT_MASK));
    else if (hot_injects[k].applied) cover_hot_flip(value);
  endtask

  // Arm an accumulator flip before a job, with every earlier job complete
  task automatic arm_grad_injection(int k);
    bit [31:0] value;
    value = grad_injects[k].inject;
    waiting_for = $sformatf("the GRAD_INJECT write for job %0d", k);
    $display("top: job %0d: GRAD_INJECT 0x%06h, %0d bit%s in codeword %0d, %0s", k, value,
             value[17] ? 2 : 1, value[17] ? "s" : "", value[22:18],
             grad_injects[k].applied ? "applied by the job" : "left armed by the job");
    reg_write(REG_GRAD_INJECT, value);
    reg_expect(REG_GRAD_INJECT, value, GRAD_INJECT_MASK, "GRAD_INJECT once armed");
  endtask

  // ARM clear once the job has written an accumulator word
  task automatic check_grad_injection(int k);
    bit [31:0] value;
    value = grad_injects[k].inject;
    if (grad_injects[k].applied) value &= ~ECC_INJECT_ARM;
    waiting_for = $sformatf("GRAD_INJECT after job %0d", k);
    reg_expect(REG_GRAD_INJECT, value, GRAD_INJECT_MASK, $sformatf("GRAD_INJECT after job %0d", k));
  endtask

  // Backward counters after the last job. The stall and hold cycles depend on timing, so only
  // their bounds are judged
  task automatic check_grad_counters();
    bit [31:0] data;
    bit [31:0] stalls;
    bit [31:0] holds;
    waiting_for = "the backward counters";
    if (!grad_regs_configured || !grad_limits_configured) begin
      report_error("the case gives no grad_regs or grad_limits line");
      return;
    end
    reg_expect(REG_BUILD3, BUILD3_VALUE, '1, "BUILD3");
    for (int k = 0; k < GRAD_REGS; k++) begin
      reg_read(GRAD_REG_ADDRS[k], data);
      if (abort_run) return;
      if (data != grad_regs_expect[k])
        report_miss($sformatf("%s after the last job: got %0d expected %0d", GRAD_REG_NAMES[k], data,
                              grad_regs_expect[k]));
    end
    reg_read(REG_GRAD_STALLS, stalls);
    reg_read(REG_GRAD_HOLDS, holds);
    if (abort_run) return;
    if (grad_stall_max >= 0 && stalls > grad_stall_max)
      report_miss($sformatf("GRAD_STALLS after the last job: got %0d, at most %0d", stalls, grad_stall_max));
    if (holds < grad_hold_min || (grad_hold_max >= 0 && holds > grad_hold_max))
      report_miss($sformatf("GRAD_HOLDS after the last job: got %0d, expected %0d to %0s", holds,
                            grad_hold_min, grad_hold_max < 0 ? "any" : $sformatf("%0d", grad_hold_max)));
    if (error_count == 0) begin
      if (stalls != 0) grad_seen[GRAD_SEEN_STALL] = 1'b1;
      if (holds != 0) grad_seen[GRAD_SEEN_HOLD] = 1'b1;
      if (grad_regs_expect[6] != 0) grad_seen[GRAD_SEEN_UPDATE] = 1'b1;
    end
    $display("top: backward counters %0d contributions, %0d merged, %0d rows, %0d groups, %0d %0d ECC, %0d cache updates, %0d stall and %0d hold cycles",
             grad_regs_expect[0], grad_regs_expect[1], grad_regs_expect[2], grad_regs_expect[3],
             grad_regs_expect[4], grad_regs_expect[5], grad_regs_expect[6], stalls, holds);
  endtask

  // Judge a cache flip and patch memory once a job has been collected
  task automatic after_hot_job(int k);
    if (grad_injects.exists(k)) check_grad_injection(k);
    if (abort_run) return;
    if (hot_injects.exists(k)) check_hot_injection(k);
    if (abort_run) return;
    if (patch_jobs.exists(k)) $display("top: job %0d: %0d memory beats patched", k, apply_patch(k));
  endtask

  // Cache counters after the last job
  task automatic check_hot_counters();
    bit [31:0] data;
    waiting_for = "the cache counters";
    if (!hot_regs_configured) begin
      report_error("the case gives no hot_regs line");
      return;
    end
    for (int k = 0; k < HOT_REGS; k++) begin
      reg_read(REG_HOT_LOOKUPS + 12'(4 * k), data);
      if (abort_run) return;
      if (data != hot_regs_expect[k])
        report_miss($sformatf("%s after the last job: got %0d expected %0d", HOT_REG_NAMES[k], data,
                              hot_regs_expect[k]));
    end
    $display("top: cache counters %0d lookups, %0d hits, %0d entries, %0d beats, %0d %0d %0d errors",
             hot_regs_expect[0], hot_regs_expect[1], hot_regs_expect[2], hot_regs_expect[3],
             hot_regs_expect[4], hot_regs_expect[5], hot_regs_expect[6]);
    cover_hot_counters();
  endtask

  // PROTO_ERR set by one stray response, then cleared
  task automatic expect_proto_err(input string name);
    bit [31:0] status;
    longint deadline;
    deadline = tb_cycle + PROTO_ERR_LATENCY_MAX;
    do begin
      reg_read(REG_STATUS, status);
      if (abort_run) return;
    end while (!status[1] && tb_cycle < deadline);
    if (!status[1]) report_error($sformatf("PROTO_ERR clear after a stray %s", name));
    if ((status & 32'h7D) != STATUS_IDLE)
      report_error($sformatf("STATUS reads 0x%08h after a stray %s", status, name));
    reg_write(REG_STATUS, 32'h2);
    reg_expect(REG_STATUS, STATUS_IDLE, 32'h7F, $sformatf("STATUS after clearing a stray %s", name));
  endtask

  // One stray R beat on every read ID and two stray B responses, from the first cycle out of
  // reset, each followed by its own PROTO_ERR check
  task automatic check_stray_reset();
    int beats;
    waiting_for = "the stray responses after reset";
    $display("top: stray R beat on port 0 ID 0 offered from the edge that ends reset");
    while (stray_r_now && !abort_run) @(posedge clk);
    expect_proto_err("R beat on port 0 ID 0 in the first cycle out of reset");
    beats = 1;
    for (int port = 0; port < NUM_RD_PORTS; port++) begin
      for (int id = 0; id < 128; id++) begin
        if ((id < 64 && id >= IDS_PER_PORT) || (id >= 64 && port != 0) || (port == 0 && id == 0))
          continue;
        stray_r_port = port;
        stray_r_id   = id;
        stray_r_now  = 1'b1;
        while (stray_r_now && !abort_run) @(posedge clk);
        expect_proto_err($sformatf("R beat on port %0d ID 0x%02h", port, id));
        if (abort_run) return;
        beats++;
      end
    end
    stray_r_port = 0;
    stray_r_id   = -1;

    // Stray B on the engine's own write ID and on another one
    for (int k = 0; k < 2; k++) begin
      stray_b_id  = k == 0 ? 0 : int'($urandom_range(127, 1));
      stray_b_now = 1'b1;
      while (stray_b_now && !abort_run) @(posedge clk);
      expect_proto_err($sformatf("B response with ID 0x%02h", stray_b_id));
    end
    stray_b_id = -1;
    $display("top: %0d stray R beats and 2 stray B responses dropped by cycle %0d", beats, tb_cycle);
  endtask

  // A B response with ID 5 and no write waiting, with the port checkers in their default mode.
  // Such a response is not legal AXI, so every assertion is switched off for the one edge that
  // takes it and switched on again before the next.
  task automatic check_stray_b();
    waiting_for = "the stray B response";
    $display("top: stray B response with ID 0x05 and no write waiting");

    // Ask for it between edges, so the memory model offers it at the next edge
    @(posedge clk);
    #(CLOCK_PERIOD * 0.2);
    stray_b_id  = 5;
    stray_b_now = 1'b1;

    // Wait for BVALID from the memory model
    do begin
      @(posedge clk);
      #(CLOCK_PERIOD * 0.2);
    end while (!m_axi_wr_bvalid && !abort_run);
    if (abort_run) return;

    // Pass the edge that takes it with the assertions off
    $assertoff;
    @(posedge clk);
    #(CLOCK_PERIOD * 0.2);
    $asserton;
    $display("top: stray B response taken by cycle %0d, assertions off for that edge", tb_cycle);
    if (stray_b_now || m_axi_wr_bvalid) report_error("stray B response not taken in one cycle");
    stray_b_id = -1;
    expect_proto_err("B response with ID 0x05");
  endtask

  // The next job's descriptor and table array are read before the last row request of a job
  task automatic check_table_prefetch();
    for (int k = 0; k + 1 < int'(num_jobs); k++) begin
      longint desc_cycle;
      longint table_cycle;
      if (!job_last_row_cycle.exists(k) || !table_array_addr.exists(k + 1)) continue;
      desc_cycle = job_desc_cycle(k + 1);
      table_cycle = ctl_request_cycles.exists(table_array_addr[k+1]) ?
          ctl_request_cycles[table_array_addr[k+1]][0] : -1;
      $display(
          "top: job %0d: descriptor read %0d, table array read %0d, last row of job %0d %0d, first row %0d",
          k + 1, desc_cycle, table_cycle, k, job_last_row_cycle[k], job_first_row_cycle.exists(
          k + 1) ? job_first_row_cycle[k+1] : -1);
      if (desc_cycle < 0 || desc_cycle >= job_last_row_cycle[k])
        report_error($sformatf(
                     "job %0d descriptor read at %0d, not before the last row of job %0d at %0d",
                     k + 1,
                     desc_cycle,
                     k,
                     job_last_row_cycle[k]
                     ));
      if (table_cycle < 0 || table_cycle >= job_last_row_cycle[k])
        report_error($sformatf(
                     "job %0d table array read at %0d, not before the last row of job %0d at %0d",
                     k + 1,
                     table_cycle,
                     k,
                     job_last_row_cycle[k]
                     ));
    end
    if (job_last_row_cycle.size() != num_jobs)
      report_error($sformatf(
                   "row requests seen for %0d of %0d jobs", job_last_row_cycle.size(), num_jobs));
  endtask

  // Program the ring, ring the doorbells and collect every completion
  task automatic run_jobs();
    bit [31:0] data;
    int next_doorbell;
    longint doorbell_cycle;
    longint poll_cycle;
    bit stop_pending;
    bit cq_full_pending;

    collected = 0;
    submitted = 0;
    if (case_checks.exists("stray_reset")) check_stray_reset();
    if (case_checks.exists("stray_b")) check_stray_b();
    reg_expect(REG_ID, ID_VALUE, '1, "ID");
    reg_expect(REG_BUILD0, {8'(F_MAX), 8'(ARRAY_N), 8'(IDS_PER_PORT), 8'(NUM_RD_PORTS)}, '1,
               "BUILD0");
    reg_expect(REG_BUILD1, {8'd4, 8'd16, 16'(D_MAX)}, '1, "BUILD1");
    if (HOT_RTL) begin
      reg_expect(REG_BUILD2, BUILD2_VALUE, '1, "BUILD2");
      for (int k = 0; k < HOT_REGS; k++)
        reg_expect(REG_HOT_LOOKUPS + 12'(4 * k), 0, '1, {HOT_REG_NAMES[k], " after reset"});
    end
    if (GRAD_RTL) begin
      reg_expect(REG_BUILD3, BUILD3_VALUE, '1, "BUILD3");
      for (int k = 0; k < GRAD_REGS; k++)
        reg_expect(GRAD_REG_ADDRS[k], 0, '1, {GRAD_REG_NAMES[k], " after reset"});
      reg_expect(REG_GRAD_STALLS, 0, '1, "GRAD_STALLS after reset");
      reg_expect(REG_GRAD_HOLDS, 0, '1, "GRAD_HOLDS after reset");
      reg_expect(REG_GRAD_INJECT, 0, '1, "GRAD_INJECT after reset");
    end
    reg_expect(REG_STATUS, STATUS_IDLE, '1, "STATUS after reset");
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after reset");
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after reset");
    check_after_cut();
    if (case_checks.exists("registers") && attempt == 0) check_registers();
    if (case_checks.exists("cycle")) check_cycle_counter();
    if (abort_run) return;

    waiting_for = "ring setup";
    reg_write(REG_RING_BASE_LO, ring_base[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(ring_base[47:32]));
    reg_write(REG_RING_SIZE, ring_size);
    reg_expect(REG_RING_BASE_LO, {ring_base[31:6], 6'h0}, '1, "RING_BASE_LO");
    reg_expect(REG_RING_BASE_HI, 32'(ring_base[47:32]), '1, "RING_BASE_HI");
    reg_expect(REG_RING_SIZE, ring_size, '1, "RING_SIZE");
    reg_write(REG_CTRL, CTRL_ENABLE | (irq_mode ? CTRL_IRQ_EN : 0));
    if (case_checks.exists("doorbell_err")) check_doorbell_error();
    if (abort_run) return;

    // Stray responses go into the run that is checked, after any reset in mid-traffic
    stray_r_done = 0;
    stray_b_done = 0;
    stray_enable = !(reset_configured || reset_mid || reset_at_kind != "") || resets_in_traffic != 0;
    stop_pending = case_checks.exists("stop_idle");
    cq_full_pending = case_checks.exists("cq_full");
    next_doorbell = 0;
    doorbell_cycle = tb_cycle;
    poll_cycle = tb_cycle + (irq_mode ? 20000 : 0);
    previous_start = 0;
    previous_end = 0;
    previous_written_end = 0;
    while (collected < int'(num_jobs)) begin
      if (abort_run) return;

      // Doorbells at random times. A ring smaller than the case is refilled only with slots
      // whose jobs have completed
      if (next_doorbell < doorbells.size() && tb_cycle >= doorbell_cycle) begin
        int target;
        int submitted_before;
        submitted_before = submitted;
        target = int'(doorbells[next_doorbell]);
        if (target > collected + int'(ring_size) - 1) target = collected + int'(ring_size) - 1;

        // A job with an injected scratchpad flip goes alone into an idle engine, so its first
        // pooled chunk is the next one written. A cache flip or a memory patch only needs every
        // earlier job collected. A doorbell stops short of such a job
        for (int k = submitted + 1; k < target; k++) begin
          if (needs_idle(k)) begin
            target = k;
            break;
          end
        end
        if (needs_idle(submitted) || ecc_cases.exists(submitted - 1)) begin
          if (collected < submitted) begin
            target = submitted;
          end else if (target > submitted) begin
            if (hot_injects.exists(submitted)) arm_hot_injection(submitted);
            if (grad_injects.exists(submitted)) arm_grad_injection(submitted);
            if (ecc_cases.exists(submitted)) begin
              arm_injection(submitted);
              target = submitted + 1;
            end
            if (abort_run) return;
          end
        end
        if (target > submitted) submit_jobs(target);
        if (submitted >= int'(doorbells[next_doorbell])) begin
          next_doorbell++;
          doorbell_cycle = tb_cycle + longint'($urandom_range(3000));
        end
        if (submitted != submitted_before) continue;
      end

      // Scenarios that need jobs in flight
      if (stop_pending && desc_fetches != 0) begin
        stop_pending = 1'b0;
        check_stop_idle();
        continue;
      end
      if (cq_full_pending && submitted == int'(num_jobs)) begin
        cq_full_pending = 1'b0;
        check_cq_full();
        continue;
      end

      // Completions on irq or by polling. Polling stays on, slowly, in interrupt mode so a
      // missing irq is reported rather than hanging
      waiting_for = $sformatf("the completion of job %0d", collected);
      if (!cq_full_pending && ((irq_mode && irq) || tb_cycle >= poll_cycle)) begin
        reg_read(REG_CQ_COUNT, data);
        if (abort_run) return;
        if (data > CQ_DEPTH) report_error($sformatf("CQ_COUNT reads %0d", data));
        for (int k = 0; k < int'(data) && collected < int'(num_jobs); k++) begin
          collect_completion(collected);
          if (ecc_cases.exists(collected)) check_injection(collected);
          after_hot_job(collected);
          if (abort_run) return;
          collected++;
          $display("top: job %0d of %0d complete at cycle %0d", collected, num_jobs, tb_cycle);
        end
        poll_cycle = tb_cycle + (irq_mode ? 20000 : longint'($urandom_range(400)));
      end else begin
        @(posedge clk);
      end
    end
    if (stop_pending || cq_full_pending) report_error("the case ended before its scenario ran");

    // Engine idle and queue empty
    waiting_for = "STATUS.IDLE after the last job";
    do begin
      reg_read(REG_STATUS, data);
      if (abort_run) return;
    end while (!data[0]);
    reset_window = 1'b0;
    if (stray_r_done + stray_b_done != 0) begin
      $display("top: %0d stray R beats and %0d stray B responses injected", stray_r_done,
               stray_b_done);
      if (!data[1]) report_error("PROTO_ERR clear after stray responses");
      reg_write(REG_STATUS, 32'h2);
      reg_read(REG_STATUS, data);
    end
    if (stray_r_done < stray_r_wanted || stray_b_done < stray_b_wanted)
      report_error($sformatf(
                   "only %0d of %0d stray R beats and %0d of %0d stray B responses injected",
                   stray_r_done,
                   stray_r_wanted,
                   stray_b_done,
                   stray_b_wanted
                   ));
    if (data[6:1] != 0) report_error($sformatf("STATUS reads 0x%08h after the last job", data));
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after the last pop");
    reg_expect(REG_CQ_TAG, 0, '1, "CQ_TAG of an empty queue");
    reg_expect(REG_RING_HEAD, doorbells[doorbells.size()-1] % ring_size, '1,
               "RING_HEAD after the last job");
    if (irq) report_error("irq high with the completion queue empty");
    if (HOT_RTL) check_hot_counters();
    if (GRAD_RTL) check_grad_counters();
    if (abort_run) return;

    // Write port drained
    waiting_for = "write responses";
    while (u_wr_mem.outstanding != 0) @(posedge clk);

    // Checks with the engine idle
    if (case_checks.exists("cycle")) check_cycle_counter();
    if (case_checks.exists("proto_err")) check_proto_err();
    if (case_checks.exists("ecc_zero")) begin
      reg_expect(REG_ECC_CORRECTED, 0, '1, "ECC_CORRECTED after the jobs");
      reg_expect(REG_ECC_UNCORRECTED, 0, '1, "ECC_UNCORRECTED after the jobs");
    end
  endtask

  // Clear sweep. Every run starts from reset with the random stream seeded again, rings every
  // job at once and then drives the AXI4-Lite port itself without drawing a random number, so
  // the runs match cycle for cycle apart from their own register accesses
  localparam longint SWEEP_POLL = 32;
  localparam longint SWEEP_GUARD = 8;
  localparam longint SWEEP_IDLE_GAP = 16;
  localparam longint SWEEP_LIMIT = 50000;

  typedef enum int {
    SWEEP_READ_POLL,
    SWEEP_READ_TRACE,
    SWEEP_READ_LATER
  } sweep_read_e;

  typedef struct {
    bit              ok;
    longint          clear_cycle;
    longint          done_cycle;
    longint unsigned port_hash;
    bit [31:0]       later;
    bit [31:0]       final_count;
    bit [31:0]       trace[longint];
  } sweep_run_t;

  longint unsigned port_hash;
  longint sweep_done_cycle;
  longint unsigned sweep_port_hash;

  function automatic longint unsigned hash_step(longint unsigned hash, longint unsigned value);
    return (hash ^ value) * 64'h0000_0100_0000_01B3;
  endfunction

  // Fold every memory-port handshake and its cycle into one hash per run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_hash <= '0;
    end else begin
      longint unsigned hash;
      hash = port_hash;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (m_axi_rd_arvalid[p] && m_axi_rd_arready[p])
          hash = hash_step(
            hash, {8'(p), 8'(m_axi_rd_arid[p]), 48'(m_axi_rd_araddr[p])} ^ 64'(tb_cycle)
          );
        if (m_axi_rd_rvalid[p] && m_axi_rd_rready[p])
          hash = hash_step(hash, {8'(p), 8'(m_axi_rd_rid[p]), 48'(tb_cycle)});
      end
      if (m_axi_wr_awvalid && m_axi_wr_awready)
        hash = hash_step(hash, {8'(m_axi_wr_awlen), 56'(m_axi_wr_awaddr)} ^ 64'(tb_cycle));
      if (m_axi_wr_wvalid && m_axi_wr_wready) hash = hash_step(hash, {16'h5757, 48'(tb_cycle)});
      if (m_axi_wr_bvalid && m_axi_wr_bready) hash = hash_step(hash, {16'h4242, 48'(tb_cycle)});
      port_hash <= hash;
    end
  end

  // Reset, ring every job, then own the port. With clear_cycle below zero the counter is traced,
  // read in cycles of the given parity. Otherwise a write of zero to it is accepted in
  // clear_cycle and a read in the next cycle. Completions are polled from sweep_done_cycle on,
  // so that no poll leaves a gap in a trace, then checked, and the counter is read once more at
  // the end
  task automatic sweep_run(input clear_counter_t counter, input longint clear_cycle,
                           input int parity, output sweep_run_t run);
    bit ar_on;
    bit aw_on;
    bit w_on;
    bit done;
    bit poll_due;
    bit failed;
    sweep_read_e ar_kind;
    sweep_read_e read_kinds[$];
    longint read_cycles[$];
    longint write_cycle;
    int responses;
    longint start;
    longint now;

    run.ok = 1'b0;
    run.clear_cycle = clear_cycle;
    run.done_cycle = -1;
    run.trace.delete();

    // Reset and program the ring
    sweep_reseed = 1'b1;
    apply_reset(8);
    sweep_reseed = 1'b0;
    collected = 0;
    submitted = 0;
    previous_start = 0;
    previous_end = 0;
    previous_written_end = 0;
    waiting_for = $sformatf("the setup of the %s clear sweep", counter.name);
    reg_write(REG_RING_BASE_HI, 32'(ring_base[47:32]));
    reg_write(REG_RING_SIZE, ring_size);

    // Arm every flip before the one doorbell
    foreach (hot_injects[k]) reg_write(REG_HOT_INJECT, hot_injects[k].inject);
    foreach (grad_injects[k]) reg_write(REG_GRAD_INJECT, grad_injects[k].inject);
    foreach (ecc_cases[k]) reg_write(REG_ECC_INJECT, ecc_cases[k].inject);
    reg_write(REG_CTRL, CTRL_ENABLE | (irq_mode ? CTRL_IRQ_EN : 0));
    submit_jobs(int'(num_jobs));
    while (reg_completed != reg_issued) @(posedge clk);

    // Take over the port
    waiting_for = $sformatf("the %s clear sweep", counter.name);
    start = tb_cycle;
    if (clear_cycle >= 0 && clear_cycle <= start + 1) begin
      report_error($sformatf(
                   "%s clear in cycle %0d comes before the setup ends in cycle %0d",
                   counter.name,
                   clear_cycle,
                   start
                   ));
      return;
    end
    s_axil_rready <= 1'b1;
    s_axil_bready <= 1'b1;
    ar_on = 1'b0;
    aw_on = 1'b0;
    w_on = 1'b0;
    done = 1'b0;
    poll_due = 1'b0;
    failed = 1'b0;
    write_cycle = -1;
    responses = 0;
    forever begin
      longint next;
      @(posedge clk);
      now = tb_cycle;

      // Handshakes of the cycle that ends at this edge
      if (ar_on && s_axil_arready) begin
        read_kinds.push_back(ar_kind);
        read_cycles.push_back(now);
        ar_on = 1'b0;
      end
      if (s_axil_rvalid) begin
        sweep_read_e kind;
        longint cycle;
        kind  = read_kinds.pop_front();
        cycle = read_cycles.pop_front();
        case (kind)
          SWEEP_READ_POLL: begin
            if (s_axil_rdata == num_jobs && !done) begin
              done = 1'b1;
              run.done_cycle = cycle;
            end
          end
          SWEEP_READ_TRACE: run.trace[cycle] = s_axil_rdata;
          default: run.later = s_axil_rdata;
        endcase
      end
      if (aw_on && s_axil_awready) aw_on = 1'b0;
      if (w_on && s_axil_wready) w_on = 1'b0;
      if (clear_cycle >= 0 && now == clear_cycle && !aw_on && !w_on) write_cycle = now;
      if (s_axil_bvalid) responses++;

      // The planned accesses are accepted in their own cycles or the run is void
      if (clear_cycle >= 0 && now == clear_cycle && write_cycle != now) begin
        report_error($sformatf("%s clearing write not accepted in cycle %0d", counter.name, now));
        failed = 1'b1;
      end
      if (clear_cycle >= 0 && now == clear_cycle + 1 &&
          (read_cycles.size() == 0 || read_cycles[$] != now)) begin
        report_error($sformatf(
                     "%s read after the clear not accepted in cycle %0d", counter.name, now));
        failed = 1'b1;
      end
      if (now > start + SWEEP_LIMIT) begin
        report_error($sformatf(
                     "%s clear sweep run still busy after %0d cycles", counter.name, SWEEP_LIMIT));
        failed = 1'b1;
      end
      if (failed) break;
      if (done && !ar_on && !aw_on && !w_on && read_kinds.size() == 0 &&
          (clear_cycle < 0 || (now > clear_cycle + 1 && responses == 1)))
        break;

      // Present the accesses of the next cycle, with a poll due from every multiple of SWEEP_POLL
      next = now + 1;
      if (next % SWEEP_POLL == 0 && next >= sweep_done_cycle) poll_due = 1'b1;
      if (clear_cycle >= 0 && next == clear_cycle) begin
        if (aw_on || w_on) begin
          report_error(
              $sformatf(
              "AXI4-Lite write still waiting in cycle %0d before the %s clear", now, counter.name));
          break;
        end
        aw_on = 1'b1;
        w_on  = 1'b1;
        s_axil_awaddr <= counter.addr;
        s_axil_wdata  <= '0;
        s_axil_wstrb  <= 4'hF;
      end else if (clear_cycle >= 0 && next == clear_cycle + 1) begin
        if (ar_on) begin
          report_error(
              $sformatf(
              "AXI4-Lite read still waiting in cycle %0d after the %s clear", now, counter.name));
          break;
        end
        ar_on   = 1'b1;
        ar_kind = SWEEP_READ_LATER;
        s_axil_araddr <= counter.addr;
      end else if (!ar_on && !done && (clear_cycle >= 0 || next % 2 == parity)) begin
        if (poll_due &&
            (clear_cycle < 0 || next + SWEEP_GUARD < clear_cycle || next > clear_cycle + 1)) begin
          poll_due = 1'b0;
          ar_on = 1'b1;
          ar_kind = SWEEP_READ_POLL;
          s_axil_araddr <= REG_CQ_COUNT;
        end else if (clear_cycle < 0) begin
          ar_on   = 1'b1;
          ar_kind = SWEEP_READ_TRACE;
          s_axil_araddr <= counter.addr;
        end
      end
      s_axil_arvalid <= ar_on;
      s_axil_awvalid <= aw_on;
      s_axil_wvalid  <= w_on;
    end

    // Hand the port back
    s_axil_arvalid <= 1'b0;
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    @(posedge clk);
    s_axil_rready <= 1'b0;
    s_axil_bready <= 1'b0;
    @(posedge clk);
    if (failed) return;
    run.port_hash = port_hash;

    // Check and pop every completion, then read the count left
    waiting_for   = $sformatf("the completions of the %s clear sweep", counter.name);
    for (int k = 0; k < int'(num_jobs); k++) begin
      collect_completion(k);
      collected++;
    end
    reg_read(counter.addr, run.final_count);
    run.ok = 1'b1;
  endtask

  // Trace the counter in two runs, one for each parity of cycle, and find its first increment.
  // Then clear it in every cycle from just before that increment to just after it, and once with
  // the engine idle. A read in the cycle after the clear returns zero, and the count at the end
  // is the total less the traced value in the cycle after the clear
  task automatic sweep_counter(input clear_counter_t counter);
    sweep_run_t traced[2];
    sweep_run_t runs[$];
    bit [31:0] trace[longint];
    longint cycles[$];
    longint low;
    longint high;
    longint total;
    longint zero_cycle;
    longint done_cycle;
    bit raced;
    int checked;

    // Trace the counter in every cycle
    $display("top: clear sweep of %s: tracing it in every cycle", counter.name);
    for (int parity = 0; parity < 2; parity++) begin
      sweep_run(counter, -1, parity, traced[parity]);
      if (!traced[parity].ok) return;
      foreach (traced[parity].trace[cycle]) trace[cycle] = traced[parity].trace[cycle];
    end
    foreach (traced[parity]) begin
      if (traced[parity].port_hash != sweep_port_hash) begin
        report_error($sformatf(
                     "a %s trace differs from the first run on the memory ports, so the sweep cannot be judged",
                     counter.name
                     ));
        return;
      end
    end
    done_cycle = sweep_done_cycle;
    total = counter.total >= 0 ? counter.total : longint'(traced[0].final_count);
    foreach (traced[parity])
      if (traced[parity].final_count != total)
        report_miss($sformatf(
                    "%s at the end of a traced run: got %0d expected %0d",
                    counter.name,
                    traced[parity].final_count,
                    total
                    ));

    // Find the first increment between two reads
    zero_cycle = -1;
    low = -1;
    high = -1;
    foreach (trace[cycle]) begin
      if (trace[cycle] == 0) begin
        zero_cycle = cycle;
      end else begin
        high = cycle - 1;
        break;
      end
    end
    low = zero_cycle;
    if (low < 0 || high < 0) begin
      report_error($sformatf(
                   "%s %s, so no clear can race its first increment",
                   counter.name,
                   high < 0 ? "never left zero" : "was not zero at the first read"
                   ));
      return;
    end
    $display("top: %s: %0d reads, first increment in cycles %0d to %0d, jobs done by cycle %0d",
             counter.name, trace.size(), low, high, done_cycle);

    // Clear in every cycle from just before the increment to just after it, then with the
    // engine idle
    for (longint cycle = low - 1; cycle <= high + 1; cycle++) cycles.push_back(cycle);
    cycles.push_back(done_cycle + SWEEP_IDLE_GAP);
    foreach (cycles[k]) begin
      sweep_run_t run;
      sweep_run(counter, cycles[k], 0, run);
      if (!run.ok) return;
      $display("top: %s cleared in cycle %0d: %0d in the next cycle, %0d at the end", counter.name,
               cycles[k], run.later, run.final_count);
      if (run.port_hash != sweep_port_hash) begin
        report_error($sformatf(
                     "%s run clearing in cycle %0d differs from the traced runs on the memory ports, so the sweep cannot be judged",
                     counter.name,
                     cycles[k]
                     ));
        return;
      end
      runs.push_back(run);
    end

    // Only an increment in the clearing write's own cycle may be lost
    raced   = 1'b0;
    checked = 0;
    foreach (runs[k]) begin
      longint cycle;
      longint expected;
      cycle = runs[k].clear_cycle;
      if (runs[k].later != 0)
        report_miss($sformatf(
                    "%s cleared in cycle %0d reads %0d in cycle %0d, expected 0",
                    counter.name,
                    cycle,
                    runs[k].later,
                    cycle + 1
                    ));
      if (cycle > done_cycle) begin
        expected = 0;
      end else if (trace.exists(cycle + 1)) begin
        expected = total - longint'(trace[cycle+1]);
        if (trace.exists(cycle + 2) && trace[cycle+2] > trace[cycle+1]) raced = 1'b1;
      end else begin
        continue;
      end
      checked++;
      if (runs[k].final_count != expected)
        report_miss($sformatf(
                    "%s cleared in cycle %0d ends at %0d, expected %0d (total %0d less %0d traced in cycle %0d)",
                    counter.name,
                    cycle,
                    runs[k].final_count,
                    expected,
                    total,
                    total - expected,
                    cycle + 1
                    ));
    end
    $display("top: %s: %0d clears judged, %s", counter.name, checked,
             raced ? "one raced an increment in the next cycle" : "none raced an increment");
    if (!raced)
      report_error($sformatf("no increment of %s came in the cycle after a clear", counter.name));
  endtask

  // Find the cycle by which every job is complete in a first run, which polls from the start
  task automatic run_clear_sweep();
    sweep_run_t first;
    sweep_done_cycle = -1;
    $display("top: clear sweep: first run, polling for the completions");
    sweep_run(clear_counters[0], -1, 0, first);
    if (!first.ok) return;
    sweep_done_cycle = first.done_cycle;
    sweep_port_hash  = first.port_hash;
    $display("top: clear sweep: every job complete by cycle %0d", sweep_done_cycle);
    foreach (clear_counters[k]) begin
      sweep_counter(clear_counters[k]);
      if (abort_run) return;
    end
  endtask

  // Write responses of a held job wait for the next job's descriptor read and then some more
  task automatic hold_write_responses();
    longint deadline;
    int started;
    started = attempt;
    b_hold_active = 1'b1;
    deadline = tb_cycle + 100000;
    while (job_desc_cycle(b_hold_after) < 0 && tb_cycle < deadline && !abort_run) @(posedge clk);
    if (abort_run) return;
    if (job_desc_cycle(b_hold_after) < 0)
      report_error($sformatf(
                   "job %0d descriptor not read while job %0d write responses were held",
                   b_hold_after,
                   b_hold_job
                   ));
    wait_cycles(b_hold_cycles);
    if (abort_run || attempt != started) return;
    $display("top: write responses of job %0d released at cycle %0d with %0d bursts waiting",
             b_hold_job, tb_cycle, u_wr_mem.responses.size());
    if (u_wr_mem.responses.size() == 0)
      report_error($sformatf("no write response of job %0d was waiting when released", b_hold_job));
    u_wr_mem.space_responses(B_RELEASE_GAP);
    b_hold_active = 1'b0;
  endtask

  // Load the case before any simulation time passes
  bit case_loaded;

  initial begin
    string dir;
    int build[BUILD_PARAMS];
    build = '{NUM_RD_PORTS, IDS_PER_PORT, ARRAY_N, D_MAX, F_MAX};
    if (!$value$plusargs("case=%s", dir)) report_error("no +case=DIR given");
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("max_miss_lines=%d", max_miss_lines));
    reset_mid = $test$plusargs("reset_mid");
    allow_unmapped_reads = $test$plusargs("allow_unmapped_reads");
    if (error_count == 0) load_case(dir);
    for (int k = 0; k < BUILD_PARAMS; k++) begin
      if (case_build[k] != build[k]) begin
        report_error($sformatf(
                     "case was generated for build %0d %0d %0d %0d %0d, testbench has %0d %0d %0d %0d %0d",
                     case_build[0],
                     case_build[1],
                     case_build[2],
                     case_build[3],
                     case_build[4],
                     build[0],
                     build[1],
                     build[2],
                     build[3],
                     build[4]
                     ));
        break;
      end
    end
    if (!hot_configured) begin
      report_error("the case gives no hot line");
    end else if (hot_build[0] != HOT_SETS || hot_build[1] != HOT_WAYS || hot_build[2] != HOT_BEATS) begin
      report_error($sformatf(
                   "case was generated for a cache of %0d sets, %0d ways and %0d beats, testbench has %0d %0d %0d",
                   hot_build[0],
                   hot_build[1],
                   hot_build[2],
                   HOT_SETS,
                   HOT_WAYS,
                   HOT_BEATS
                   ));
    end
    if (!HOT_RTL)
      $display("top: the engine is built without the hot-row cache, so BUILD2 and the HOT_* counters are not judged");
    if (!grad_configured) begin
      report_error("the case gives no grad line");
    end else if (grad_build[0] != GRAD_WORDS || grad_build[1] != GRAD_SETS || grad_build[2] != GRAD_WAYS) begin
      report_error($sformatf(
                   "case was generated for %0d accumulator words, %0d sets and %0d ways, testbench has %0d %0d %0d",
                   grad_build[0], grad_build[1], grad_build[2], GRAD_WORDS, GRAD_SETS, GRAD_WAYS));
    end
    foreach (desc_images[k]) if (desc_images[k].data[8*10+:8] == 8'd4) grad_jobs[k] = 1'b1;
    if (!GRAD_RTL && grad_jobs.size() != 0)
      report_error("the case holds backward jobs, and the engine is built without the backward unit");
    if (!GRAD_RTL)
      $display("top: the engine is built without the backward unit, so BUILD3 and the GRAD_* counters are not judged");
    foreach (case_checks[name]) begin
      if (!(name inside {"registers", "doorbell_err", "stop_idle", "cycle", "cq_full", "ecc_zero",
                         "proto_err", "table_prefetch", "stray_reset", "stray_b"}))
        report_error($sformatf("unknown check %s in the case", name));
    end
    if ((stray_r_wanted + stray_b_wanted != 0 || case_checks.exists(
            "proto_err"
        ) || case_checks.exists(
            "stray_reset"
        )) && !$test$plusargs(
            "inject_stray"
        ))
      report_error("stray responses need +inject_stray for the write port checker");
    irq_mode = case_seed[0];
    $display(
        "top: case %s, seed %0d, %0d jobs, %0d memory beats, %0d output beats, completions by %0s",
        dir, case_seed, num_jobs, mem_image.size(), expect_image.size(),
        irq_mode ? "interrupt" : "polling");
    case_loaded = 1'b1;
  end

  // Compare the output once every job is complete
  bit check_request;
  bit check_done;

  always @(posedge clk) begin
    if (check_request && !check_done) begin
      check_images();
      check_grad_image();
      check_bursts();
      $display("top: %0d cycles, %0d completions checked, %0d reads of unmapped beats", tb_cycle,
               collected, unmapped_reads);
      check_done <= 1'b1;
    end
  end

  // Main sequence
  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    while (!case_loaded) #1;
    if (error_count != 0) finish_test();

    // Reset once half of the output is written, or once enough bursts are outstanding, then run
    // the whole case again
    for (attempt = 0; attempt < 2; attempt++) begin
      apply_reset(attempt == 0 ? 8 : 3 + $urandom_range(10));
      reset_window = attempt == 0 && (reset_mid || reset_configured || reset_at_kind != "");
      if (reset_window) begin
        fork
          begin
            while (reset_window) begin
              int unsigned rd_open;
              @(posedge clk);
              rd_open = 0;
              for (int p = 0; p < NUM_RD_PORTS; p++) rd_open += rd_outstanding[p];
              if (reset_mid && written_count.size() >= (expect_image.size() + 1) / 2 &&
                  written_count.size() != 0)
                break;
              if (reset_configured && rd_open >= reset_rd_outstanding &&
                  wr_outstanding >= reset_wr_outstanding)
                break;
              if (reset_at_kind == "grad_rows" && grad_next_row >= reset_at_count) break;
              if (reset_at_kind == "row_bursts" && bursts_seen_total >= reset_at_count) break;
            end
            if (reset_window) abort_run = 1'b1;
          end
        join_none
      end
      if (b_hold_configured) begin
        fork
          hold_write_responses();
        join_none
      end
      run_jobs();
      reset_window = 1'b0;
      if (!abort_run) break;
      resets_in_traffic++;
      $display("top: reset in mid-traffic at cycle %0d with %0d completions collected", tb_cycle,
               collected);
    end
    if ((reset_mid || reset_configured || reset_at_kind != "") && resets_in_traffic == 0)
      report_error("the case finished before the reset in mid-traffic");
    if (reset_mid && resets_in_traffic != 0 && !cut_any &&
        (case_checks.exists("stop_idle") || case_checks.exists("cq_full")))
      report_error({"the reset in mid-traffic cut off neither the STOP and IDLE check ",
                    "nor the full completion queue check"});
    if (case_checks.exists("table_prefetch")) check_table_prefetch();
    if (clear_counters.size() != 0) run_clear_sweep();
    u_perf_mon.report();

    waiting_for   = "the scoreboard";
    check_request = 1'b1;
    while (!check_done) @(posedge clk);
    finish_test();
  end

endmodule
