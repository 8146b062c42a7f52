// Command processor register file

module fsh_cmd_regs
  import fsh_pkg::*;
#(
    parameter  int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter  int IDS_PER_PORT = DEFAULT_IDS_PER_PORT,
    parameter  int ARRAY_N      = DEFAULT_ARRAY_N,
    parameter  int D_MAX        = DEFAULT_D_MAX,
    parameter  int F_MAX        = DEFAULT_F_MAX,
    parameter  int HOT_SETS     = DEFAULT_HOT_SETS,
    parameter  int HOT_WAYS     = DEFAULT_HOT_WAYS,
    parameter  int HOT_BEATS    = DEFAULT_HOT_BEATS,
    parameter  int GRAD_WORDS   = DEFAULT_GRAD_WORDS,
    parameter  int GRAD_SETS    = DEFAULT_GRAD_SETS,
    parameter  int GRAD_WAYS    = DEFAULT_GRAD_WAYS,
    localparam int RING_IDX_W   = 16,
    localparam int CQ_COUNT_W   = $clog2(CQ_DEPTH + 1),
    localparam int JOB_CNT_W    = $clog2(MAX_JOBS + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // Register slave, protection and the byte offset of the address are ignored
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    // Ring control to the fetch pipeline
    output logic                            regs_fetch_enable,
    output logic [ADDR_W-BEAT_OFFSET_W-1:0] regs_fetch_ring_line,
    output logic [          RING_IDX_W-1:0] regs_fetch_ring_size,
    output logic [          RING_IDX_W-1:0] regs_fetch_ring_tail,
    output logic                            regs_fetch_ring_clear,
    input  logic [          RING_IDX_W-1:0] fetch_regs_ring_head,

    // Completion queue head and job count
    input  logic                    cq_regs_valid,
    input  logic [  CQ_COUNT_W-1:0] cq_regs_count,
    input  logic [   JOB_CNT_W-1:0] cq_regs_jobs,
    input  logic [   JOB_TAG_W-1:0] cq_regs_tag,
    input  logic [CQ_ERR_KINDS-1:0] cq_regs_errs,
    input  logic [    CQ_ERR_W-1:0] cq_regs_first_err,
    input  logic [    SAMPLE_W-1:0] cq_regs_first_sample,
    input  logic [      FEAT_W-1:0] cq_regs_first_feature,
    input  logic [            31:0] cq_regs_poisoned,
    input  logic [     STAMP_W-1:0] cq_regs_start,
    input  logic [     STAMP_W-1:0] cq_regs_end,
    output logic                    regs_cq_pop,

    // Cycle counter
    output logic [STAMP_W-1:0] regs_cycle,

    // Scratchpad ECC
    output logic        cmd_spad_inject_arm,
    output logic        cmd_spad_inject_two,
    output logic [ 6:0] cmd_spad_inject_bit0,
    output logic [ 6:0] cmd_spad_inject_bit1,
    input  logic        spad_cmd_inject_done,
    input  logic [31:0] spad_cmd_ecc_corrected,
    input  logic [31:0] spad_cmd_ecc_uncorrected,
    output logic [ 1:0] cmd_spad_ecc_clear,

    // Hot-row cache counters and injection
    input  logic        [HOT_COUNTERS-1:0][HOT_COUNTER_W-1:0] hot_cmd_count,
    output logic        [HOT_COUNTERS-1:0]                    cmd_hot_count_clear,
    output logic                                              cmd_hot_inject_arm,
    output hot_inject_t                                       cmd_hot_inject,
    input  logic                                              hot_cmd_inject_done,

    // Gradient unit counters and injection
    input  logic         [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] grad_cmd_count,
    output logic         [GRAD_COUNTERS-1:0]                     cmd_grad_count_clear,
    output logic                                                 cmd_grad_inject_arm,
    output grad_inject_t                                         cmd_grad_inject,
    input  logic                                                 grad_cmd_inject_done,

    // Stray responses
    input logic rob_cmd_stray,
    input logic ow_cmd_stray
);

  localparam int WORD_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int BASE_LINE_W = ADDR_W - BEAT_OFFSET_W;
  localparam int BASE_LO_W = 32 - BEAT_OFFSET_W;

  // Register map
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD0 = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD1 = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD2 = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD3 = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_COUNT = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_TAG = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_INFO = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_ERR_SAMPLE = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_POISONED = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_START_LO = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_START_HI = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_END_LO = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_END_HI = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_CQ_POP = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_INJECT = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_CORRECTED = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_UNCORRECTED = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLE_LO = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CYCLE_HI = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_HOT_COUNT = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_HOT_INJECT = 12'h0AC;
  localparam logic [AXIL_ADDR_W-1:0] REG_GRAD_COUNT = 12'h0B0;
  localparam logic [AXIL_ADDR_W-1:0] REG_GRAD_INJECT = 12'h0D0;
  localparam logic [AXIL_ADDR_W-1:0] REG_HOT_UPDATED = 12'h0D4;

  localparam logic [WORD_W-1:0] ID_VALUE = 32'h4653_4801;

  // Field positions
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_IRQ_EN = 2;
  localparam int CTRL_W = 3;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_PROTO_ERR = 1;
  localparam int STATUS_DOORBELL_ERR = 2;
  localparam int STATUS_CQ_FULL = 3;
  localparam int STATUS_JOBS = 4;
  localparam int INFO_FIRST_ERR = 8;
  localparam int INFO_FEATURE = 16;
  localparam int INJECT_BIT0 = 0;
  localparam int INJECT_BIT1 = 8;
  localparam int INJECT_BIT_W = 7;
  localparam int INJECT_ARM = 16;
  localparam int INJECT_TWO = 17;
  localparam int INJECT_W = 18;
  localparam int HOT_INJECT_TARGET = 18;
  localparam int HOT_INJECT_WORD = 20;
  localparam int HOT_INJECT_W = HOT_INJECT_WORD + 3;
  localparam int GRAD_INJECT_CODEWORD = 18;
  localparam int GRAD_INJECT_W = GRAD_INJECT_CODEWORD + 5;

  // Cache counters in the first block of registers, HOT_UPDATED on its own
  localparam int HOT_BLOCK_COUNTERS = int'(HOT_CNT_UPDATED);

  // Counters that a write clears, the others are levels
  localparam logic [HOT_COUNTERS-1:0] HOT_CLEARABLE = HOT_COUNTERS'(
      (1 << HOT_CNT_LOOKUPS) | (1 << HOT_CNT_HITS) | (1 << HOT_CNT_CORRECTED) |
      (1 << HOT_CNT_UNCORRECTED) | (1 << HOT_CNT_PARITY) | (1 << HOT_CNT_UPDATED));

  // Write channel
  logic                             aw_held_q;
  logic         [  AXIL_ADDR_W-1:0] aw_addr_q;
  logic                             w_held_q;
  logic         [       WORD_W-1:0] w_data_q;
  logic         [       STRB_W-1:0] w_strb_q;
  logic                             aw_take;
  logic                             w_take;
  logic                             aw_avail;
  logic                             w_avail;
  logic                             wr_fire;
  // Byte offset ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  AXIL_ADDR_W-1:0] wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       WORD_W-1:0] wr_data;
  logic         [       WORD_W-1:0] wr_mask;
  logic                             bvalid_q;

  // Read channel
  logic                             ar_take;
  logic         [  AXIL_ADDR_W-1:0] rd_addr;
  logic         [       WORD_W-1:0] rd_word;
  logic                             rvalid_q;
  logic         [       WORD_W-1:0] rdata_q;

  // Write decode
  logic                             wr_ctrl;
  logic                             wr_status;
  logic                             wr_base_lo;
  logic                             wr_base_hi;
  logic                             wr_size;
  logic                             wr_tail;
  logic                             wr_pop;
  logic                             wr_inject;
  logic                             wr_corrected;
  logic                             wr_uncorrected;
  logic                             wr_hot_inject;
  logic         [ HOT_COUNTERS-1:0] wr_hot_count;
  logic                             wr_grad_inject;
  logic         [GRAD_COUNTERS-1:0] wr_grad_count;

  // Register state
  logic         [       CTRL_W-1:0] ctrl_q;
  logic                             proto_err_q;
  logic                             doorbell_err_q;
  logic         [  BASE_LINE_W-1:0] ring_base_q;
  logic         [   RING_IDX_W-1:0] ring_size_q;
  logic         [   RING_IDX_W-1:0] ring_tail_q;
  logic                             inject_arm_q;
  logic                             inject_two_q;
  logic         [              6:0] inject_bit0_q;
  logic         [              6:0] inject_bit1_q;
  logic                             hot_arm_q;
  hot_inject_t                      hot_inject_q;
  logic                             grad_arm_q;
  grad_inject_t                     grad_inject_q;
  logic         [             31:0] cycle_lo_q;
  logic         [             31:0] cycle_hi_q;
  logic                             cycle_lo_max_q;
  logic         [             31:0] cycle_hi_latch_q;

  // Merged write values
  logic         [       CTRL_W-1:0] ctrl_next;
  logic         [    BASE_LO_W-1:0] base_lo_next;
  logic         [             15:0] base_hi_next;
  logic         [   RING_IDX_W-1:0] size_next;
  logic         [   RING_IDX_W-1:0] tail_next;
  logic         [     INJECT_W-1:0] inject_word;
  logic         [     INJECT_W-1:0] inject_next;
  logic         [ HOT_INJECT_W-1:0] hot_inject_word;
  logic         [ HOT_INJECT_W-1:0] hot_inject_next;
  logic         [GRAD_INJECT_W-1:0] grad_inject_word;
  logic         [GRAD_INJECT_W-1:0] grad_inject_next;
  logic                             idle;
  logic                             config_open;
  logic                             tail_bad;


  // Accept address and data separately, hold each until both are present
  assign s_axil_awready = rst_n & ~aw_held_q;
  assign s_axil_wready = rst_n & ~w_held_q;
  assign aw_take = s_axil_awvalid & s_axil_awready;
  assign w_take = s_axil_wvalid & s_axil_wready;
  assign aw_avail = aw_held_q | aw_take;
  assign w_avail = w_held_q | w_take;
  assign wr_fire = aw_avail & w_avail & (~bvalid_q | s_axil_bready);

  assign wr_addr = aw_held_q ? aw_addr_q : s_axil_awaddr;
  assign wr_data = w_held_q ? w_data_q : s_axil_wdata;

  // Expand byte strobes
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      wr_mask[b*8+:8] = {8{w_held_q ? w_strb_q[b] : s_axil_wstrb[b]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      aw_held_q <= aw_avail & ~wr_fire;
      w_held_q  <= w_avail & ~wr_fire;
      bvalid_q  <= wr_fire | (bvalid_q & ~s_axil_bready);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = AXI_RESP_OKAY;

  // Decode the write
  always_comb begin
    logic [AXIL_ADDR_W-1:0] word_addr;
    word_addr      = {wr_addr[AXIL_ADDR_W-1:2], 2'b00};
    wr_ctrl        = wr_fire && (word_addr == REG_CTRL);
    wr_status      = wr_fire && (word_addr == REG_STATUS);
    wr_base_lo     = wr_fire && (word_addr == REG_RING_BASE_LO);
    wr_base_hi     = wr_fire && (word_addr == REG_RING_BASE_HI);
    wr_size        = wr_fire && (word_addr == REG_RING_SIZE);
    wr_tail        = wr_fire && (word_addr == REG_RING_TAIL);
    wr_pop         = wr_fire && (word_addr == REG_CQ_POP);
    wr_inject      = wr_fire && (word_addr == REG_ECC_INJECT);
    wr_corrected   = wr_fire && (word_addr == REG_ECC_CORRECTED);
    wr_uncorrected = wr_fire && (word_addr == REG_ECC_UNCORRECTED);
    wr_hot_inject  = wr_fire && (word_addr == REG_HOT_INJECT);
    wr_grad_inject = wr_fire && (word_addr == REG_GRAD_INJECT);
    for (int c = 0; c < HOT_BLOCK_COUNTERS; c++) begin
      wr_hot_count[c] = wr_fire && (word_addr == REG_HOT_COUNT + AXIL_ADDR_W'(4 * c));
    end
    wr_hot_count[HOT_CNT_UPDATED] = wr_fire && (word_addr == REG_HOT_UPDATED);
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      wr_grad_count[c] = wr_fire && (word_addr == REG_GRAD_COUNT + AXIL_ADDR_W'(4 * c));
    end
  end

  // Merge strobed bytes into the current values
  assign ctrl_next = (ctrl_q & ~wr_mask[CTRL_W-1:0]) | (wr_data[CTRL_W-1:0] & wr_mask[CTRL_W-1:0]);
  assign base_lo_next = (ring_base_q[BASE_LO_W-1:0] & ~wr_mask[31:BEAT_OFFSET_W]) |
      (wr_data[31:BEAT_OFFSET_W] & wr_mask[31:BEAT_OFFSET_W]);
  assign base_hi_next = (ring_base_q[BASE_LINE_W-1:BASE_LO_W] & ~wr_mask[15:0]) |
      (wr_data[15:0] & wr_mask[15:0]);
  assign size_next = (ring_size_q & ~wr_mask[RING_IDX_W-1:0]) |
      (wr_data[RING_IDX_W-1:0] & wr_mask[RING_IDX_W-1:0]);
  assign tail_next = (ring_tail_q & ~wr_mask[RING_IDX_W-1:0]) |
      (wr_data[RING_IDX_W-1:0] & wr_mask[RING_IDX_W-1:0]);
  assign inject_next = (inject_word & ~wr_mask[INJECT_W-1:0]) |
      (wr_data[INJECT_W-1:0] & wr_mask[INJECT_W-1:0]);

  assign inject_word = {inject_two_q, inject_arm_q, 1'b0, inject_bit1_q, 1'b0, inject_bit0_q};

  // Pack the cache injection fields with ARM between the bits and the rest
  assign hot_inject_word = {
    hot_inject_q.word,
    hot_inject_q.target,
    hot_inject_q.two,
    hot_arm_q,
    1'b0,
    hot_inject_q.bit1,
    1'b0,
    hot_inject_q.bit0
  };
  assign hot_inject_next = (hot_inject_word & ~wr_mask[HOT_INJECT_W-1:0]) |
      (wr_data[HOT_INJECT_W-1:0] & wr_mask[HOT_INJECT_W-1:0]);

  // Pack the accumulator injection fields the same way
  assign grad_inject_word = {
    grad_inject_q.codeword,
    grad_inject_q.two,
    grad_arm_q,
    1'b0,
    grad_inject_q.bit1,
    1'b0,
    grad_inject_q.bit0
  };
  assign grad_inject_next = (grad_inject_word & ~wr_mask[GRAD_INJECT_W-1:0]) |
      (wr_data[GRAD_INJECT_W-1:0] & wr_mask[GRAD_INJECT_W-1:0]);

  assign idle = (cq_regs_jobs == '0);
  assign config_open = ~ctrl_q[CTRL_ENABLE] & idle;
  assign tail_bad = (tail_next >= ring_size_q);

  // Control and ring registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q      <= '0;
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_tail_q <= '0;
    end else begin
      if (wr_ctrl) begin
        ctrl_q <= ctrl_next;
      end
      if (wr_base_lo && config_open) begin
        ring_base_q[BASE_LO_W-1:0] <= base_lo_next;
      end
      if (wr_base_hi && config_open) begin
        ring_base_q[BASE_LINE_W-1:BASE_LO_W] <= base_hi_next;
      end
      if (wr_size && config_open) begin
        ring_size_q <= size_next;
        ring_tail_q <= '0;
      end else if (wr_tail && !tail_bad) begin
        ring_tail_q <= tail_next;
      end
    end
  end

  // Sticky status, a new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proto_err_q    <= 1'b0;
      doorbell_err_q <= 1'b0;
    end else begin
      if (rob_cmd_stray || ow_cmd_stray) begin
        proto_err_q <= 1'b1;
      end else if (wr_status && wr_data[STATUS_PROTO_ERR] && wr_mask[STATUS_PROTO_ERR]) begin
        proto_err_q <= 1'b0;
      end
      if (wr_tail && tail_bad) begin
        doorbell_err_q <= 1'b1;
      end else if (wr_status && wr_data[STATUS_DOORBELL_ERR] && wr_mask[STATUS_DOORBELL_ERR]) begin
        doorbell_err_q <= 1'b0;
      end
    end
  end

  // ECC injection, a new arm wins over a done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_arm_q  <= 1'b0;
      inject_two_q  <= 1'b0;
      inject_bit0_q <= '0;
      inject_bit1_q <= '0;
    end else begin
      if (wr_inject) begin
        inject_arm_q  <= inject_next[INJECT_ARM];
        inject_two_q  <= inject_next[INJECT_TWO];
        inject_bit0_q <= inject_next[INJECT_BIT0+:INJECT_BIT_W];
        inject_bit1_q <= inject_next[INJECT_BIT1+:INJECT_BIT_W];
      end else if (spad_cmd_inject_done) begin
        inject_arm_q <= 1'b0;
      end
    end
  end

  // Cache injection, a new arm wins over a done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_arm_q    <= 1'b0;
      hot_inject_q <= '0;
    end else begin
      if (wr_hot_inject) begin
        hot_arm_q           <= hot_inject_next[INJECT_ARM];
        hot_inject_q.bit0   <= hot_inject_next[INJECT_BIT0+:INJECT_BIT_W];
        hot_inject_q.bit1   <= hot_inject_next[INJECT_BIT1+:INJECT_BIT_W];
        hot_inject_q.two    <= hot_inject_next[INJECT_TWO];
        hot_inject_q.target <= hot_inj_e'(hot_inject_next[HOT_INJECT_TARGET+:2]);
        hot_inject_q.word   <= hot_inject_next[HOT_INJECT_WORD+:3];
      end else if (hot_cmd_inject_done) begin
        hot_arm_q <= 1'b0;
      end
    end
  end

  // Accumulator injection, a new arm wins over a done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_arm_q    <= 1'b0;
      grad_inject_q <= '0;
    end else begin
      if (wr_grad_inject) begin
        grad_arm_q             <= grad_inject_next[INJECT_ARM];
        grad_inject_q.bit0     <= grad_inject_next[INJECT_BIT0+:INJECT_BIT_W];
        grad_inject_q.bit1     <= grad_inject_next[INJECT_BIT1+:INJECT_BIT_W];
        grad_inject_q.two      <= grad_inject_next[INJECT_TWO];
        grad_inject_q.codeword <= grad_inject_next[GRAD_INJECT_CODEWORD+:5];
      end else if (grad_cmd_inject_done) begin
        grad_arm_q <= 1'b0;
      end
    end
  end

  // Free-running cycle counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_lo_q     <= '0;
      cycle_hi_q     <= '0;
      cycle_lo_max_q <= 1'b0;
    end else begin
      cycle_lo_q     <= cycle_lo_q + 32'd1;
      cycle_lo_max_q <= (cycle_lo_q == 32'hFFFF_FFFE);
      if (cycle_lo_max_q) begin
        cycle_hi_q <= cycle_hi_q + 32'd1;
      end
    end
  end

  // Read channel, one read at a time
  assign s_axil_arready = rst_n & ~rvalid_q;
  assign ar_take = s_axil_arvalid & s_axil_arready;
  assign rd_addr = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};

  // Select the read word
  always_comb begin
    rd_word = '0;
    case (rd_addr)
      REG_ID: rd_word = ID_VALUE;
      REG_BUILD0: rd_word = {8'(F_MAX), 8'(ARRAY_N), 8'(IDS_PER_PORT), 8'(NUM_RD_PORTS)};
      REG_BUILD1: rd_word = {8'(MAX_JOBS), 8'(CQ_DEPTH), 16'(D_MAX)};
      REG_BUILD2: rd_word = {16'(HOT_BEATS), 4'(HOT_WAYS), 12'(HOT_SETS)};
      REG_BUILD3: rd_word = {4'b0, 4'(GRAD_WAYS), 8'(GRAD_SETS), 16'(GRAD_WORDS)};
      REG_CTRL: rd_word = {{(WORD_W - CTRL_W) {1'b0}}, ctrl_q};
      REG_STATUS: begin
        rd_word[STATUS_IDLE] = idle;
        rd_word[STATUS_PROTO_ERR] = proto_err_q;
        rd_word[STATUS_DOORBELL_ERR] = doorbell_err_q;
        rd_word[STATUS_CQ_FULL] = (cq_regs_count == CQ_COUNT_W'(CQ_DEPTH));
        rd_word[STATUS_JOBS+:JOB_CNT_W] = cq_regs_jobs;
      end
      REG_RING_BASE_LO: rd_word = {ring_base_q[BASE_LO_W-1:0], {BEAT_OFFSET_W{1'b0}}};
      REG_RING_BASE_HI: rd_word = {16'b0, ring_base_q[BASE_LINE_W-1:BASE_LO_W]};
      REG_RING_SIZE: rd_word = {16'b0, ring_size_q};
      REG_RING_TAIL: rd_word = {16'b0, ring_tail_q};
      REG_RING_HEAD: rd_word = {16'b0, fetch_regs_ring_head};
      REG_CQ_COUNT: rd_word = WORD_W'(cq_regs_count);
      REG_CQ_TAG: rd_word = cq_regs_tag;
      REG_CQ_INFO: begin
        rd_word[CQ_ERR_KINDS-1:0] = cq_regs_errs;
        rd_word[INFO_FIRST_ERR+:CQ_ERR_W] = cq_regs_first_err;
        rd_word[INFO_FEATURE+:FEAT_W] = cq_regs_first_feature;
      end
      REG_CQ_ERR_SAMPLE: rd_word = WORD_W'(cq_regs_first_sample);
      REG_CQ_POISONED: rd_word = cq_regs_poisoned;
      REG_CQ_START_LO: rd_word = cq_regs_start[31:0];
      REG_CQ_START_HI: rd_word = cq_regs_start[63:32];
      REG_CQ_END_LO: rd_word = cq_regs_end[31:0];
      REG_CQ_END_HI: rd_word = cq_regs_end[63:32];
      REG_ECC_INJECT: rd_word = WORD_W'(inject_word);
      REG_ECC_CORRECTED: rd_word = spad_cmd_ecc_corrected;
      REG_ECC_UNCORRECTED: rd_word = spad_cmd_ecc_uncorrected;
      REG_CYCLE_LO: rd_word = cycle_lo_q;
      REG_CYCLE_HI: rd_word = cycle_hi_latch_q;
      REG_HOT_INJECT: rd_word = WORD_W'(hot_inject_word);
      REG_GRAD_INJECT: rd_word = WORD_W'(grad_inject_word);
      REG_HOT_UPDATED: rd_word = WORD_W'(hot_cmd_count[HOT_CNT_UPDATED]);
      default: rd_word = '0;
    endcase

    // Cache counters, in register order from HOT_LOOKUPS
    for (int c = 0; c < HOT_BLOCK_COUNTERS; c++) begin
      if (rd_addr == REG_HOT_COUNT + AXIL_ADDR_W'(4 * c)) begin
        rd_word = WORD_W'(hot_cmd_count[c]);
      end
    end

    // Gradient unit counters, in register order from GRAD_CONTRIB
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      if (rd_addr == REG_GRAD_COUNT + AXIL_ADDR_W'(4 * c)) begin
        rd_word = WORD_W'(grad_cmd_count[c]);
      end
    end

    // Hide the entry fields of an empty queue
    if (!cq_regs_valid && (rd_addr >= REG_CQ_TAG) && (rd_addr <= REG_CQ_END_HI)) begin
      rd_word = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q         <= 1'b0;
      cycle_hi_latch_q <= '0;
    end else begin
      rvalid_q <= ar_take | (rvalid_q & ~s_axil_rready);
      if (ar_take && (rd_addr == REG_CYCLE_LO)) begin
        cycle_hi_latch_q <= cycle_hi_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      rdata_q <= rd_word;
    end
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = AXI_RESP_OKAY;

  // Outputs
  assign regs_fetch_enable = ctrl_q[CTRL_ENABLE] & ~ctrl_q[CTRL_STOP];
  assign regs_fetch_ring_line = ring_base_q;
  assign regs_fetch_ring_size = ring_size_q;
  assign regs_fetch_ring_tail = ring_tail_q;
  assign regs_fetch_ring_clear = wr_size & config_open;
  assign regs_cq_pop = wr_pop;
  assign regs_cycle = {cycle_hi_q, cycle_lo_q};
  assign irq = ctrl_q[CTRL_IRQ_EN] & cq_regs_valid;

  assign cmd_spad_inject_arm = inject_arm_q;
  assign cmd_spad_inject_two = inject_two_q;
  assign cmd_spad_inject_bit0 = inject_bit0_q;
  assign cmd_spad_inject_bit1 = inject_bit1_q;
  assign cmd_spad_ecc_clear = {wr_uncorrected, wr_corrected};

  assign cmd_hot_inject_arm = hot_arm_q;
  assign cmd_hot_inject = hot_inject_q;
  assign cmd_hot_count_clear = wr_hot_count & HOT_CLEARABLE;

  assign cmd_grad_inject_arm = grad_arm_q;
  assign cmd_grad_inject = grad_inject_q;
  assign cmd_grad_count_clear = wr_grad_count;

endmodule
