// Feshie-EMB top-level testbench

module tb_top
  import fsh_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT,
    parameter int ARRAY_N      = DEFAULT_ARRAY_N,
    parameter int D_MAX        = DEFAULT_D_MAX,
    parameter int F_MAX        = DEFAULT_F_MAX
);

  // Register map of the interface specification
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD0 = 12'h004;
  localparam bit [11:0] REG_BUILD1 = 12'h008;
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

  localparam bit [31:0] ID_VALUE = 32'h4653_4801;
  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_IRQ_EN = 32'h4;
  localparam bit [31:0] STATUS_IDLE = 32'h1;

  // Stamps against the observed bus events
  localparam longint STAMP_SLACK = 2;
  localparam longint START_LEAD_MAX = 32;

  localparam real CLOCK_PERIOD = 2.5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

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
        .PORT(p)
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
  // Interaction latency against the formula
  tb_ia_latency_mon #(
      .ARRAY_N         (ARRAY_N),
      .FSH_IA_LATENCY_K(ia_latency_k(ARRAY_N))
  ) u_ia_latency_mon (
      .clk                (clk),
      .rst_n              (rst_n),
      .pool_spad_valid    (u_dut.pool_spad_valid),
      .spad_pool_ready    (u_dut.spad_pool_ready),
      .pool_spad_vec      (u_dut.pool_spad_vec),
      .spad_ia_start_valid(u_dut.spad_ia_start_valid),
      .ia_flat_row_valid  (u_dut.ia_flat_row_valid)
  );
`endif

  // Cycle count from the release of the synchronized reset
  logic sync_q1;
  logic sync_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q1 <= 1'b0;
      sync_q2 <= 1'b0;
    end else begin
      sync_q1 <= 1'b1;
      sync_q2 <= sync_q1;
    end
  end

  always @(posedge clk) begin
    if (sync_q2) tb_cycle <= tb_cycle + 1;
    else tb_cycle <= 0;
  end

  // Descriptor read requests, for the start stamps
  always @(posedge clk) begin
    if (rst_n && m_axi_rd_arvalid[0] && m_axi_rd_arid[0][6]) begin
      for (int k = 0; k <= int'(m_axi_rd_arlen[0]); k++) begin
        addr_t addr;
        addr = addr_t'(m_axi_rd_araddr[0]) + addr_t'(k) * BEAT_BYTES;
        if (!desc_request_cycle.exists(addr)) desc_request_cycle[addr] = tb_cycle;
      end
    end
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

  // Finish with one verdict line
  task automatic finish_test();
`ifdef FSH_IA_LATENCY_MON
    if (u_ia_latency_mon.samples_checked == 0 && jobs.size() != 0 && collected != 0)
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
    $display("top: state at cycle %0d: %0d of %0d completions collected, irq %0d", tb_cycle,
             collected, num_jobs, irq);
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
  } reg_request_t;

  reg_request_t reg_requests[$];
  bit [31:0] reg_results[int];
  int reg_issued;
  int reg_completed;

  task automatic reg_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata);
    int ticket;
    reg_request_t request;
    ticket = reg_issued++;
    request.write = write;
    request.addr = addr;
    request.data = wdata;
    reg_requests.push_back(request);
    while (reg_completed <= ticket) @(posedge clk);
    rdata = reg_results[ticket];
    reg_results.delete(ticket);
  endtask

  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    reg_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(input bit [11:0] addr, output bit [31:0] data);
    reg_access(1'b0, addr, '0, data);
  endtask

  // Drive one access on the AXI4-Lite port, giving up when the run is aborted
  task automatic drive_access(input reg_request_t request, output bit [31:0] data);
    bit address_done;
    bit data_done;
    data = '0;
    if (request.write) begin
      s_axil_awaddr  <= request.addr;
      s_axil_awprot  <= 3'($urandom);
      s_axil_awvalid <= 1'b1;
      s_axil_wdata   <= request.data;
      s_axil_wstrb   <= 4'hF;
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
      s_axil_arvalid <= 1'b0;
      if (!abort_run) repeat ($urandom_range(2)) @(posedge clk);
      s_axil_rready <= 1'b1;
      while (!abort_run) begin
        @(posedge clk);
        if (s_axil_rvalid) begin
          data = s_axil_rdata;
          break;
        end
      end
      s_axil_rready <= 1'b0;
    end
  endtask

  initial begin
    forever begin
      reg_request_t request;
      bit [31:0] data;
      while (reg_requests.size() == 0) @(posedge clk);
      request = reg_requests.pop_front();
      drive_access(request, data);
      reg_results[reg_completed] = data;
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

  // Reset the engine and its memories, then access a register in the first cycle out of reset
  task automatic apply_reset(input int cycles);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_rready  <= 1'b0;
    #(CLOCK_PERIOD * 0.3);
    rst_n = 1'b0;
    abort_run = 1'b0;
    clear_run();
    repeat (cycles) @(posedge clk);
    #(CLOCK_PERIOD * 0.2);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Present a read in the first cycle the engine can accept it
    waiting_for = "the ID read in the first cycle out of reset";
    s_axil_araddr  <= REG_ID;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    s_axil_rready <= 1'b0;
    if (s_axil_rdata != ID_VALUE)
      report_error($sformatf("ID reads 0x%08h in the first cycle out of reset", s_axil_rdata));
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
    if (count == 0) begin
      report_error($sformatf("CQ_COUNT is zero while job %0d was signalled", k));
      return;
    end
    if (irq_mode && !irq_seen)
      report_error($sformatf("irq low with IRQ_EN set and CQ_COUNT %0d", count));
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
    if (info[6:0] != expected.errors)
      report_miss($sformatf(
                  "%s error bits: got 0x%02h expected 0x%02h", prefix, info[6:0], expected.errors));
    if (info[10:8] != expected.code)
      report_miss($sformatf(
                  "%s first error code: got %0d expected %0d", prefix, info[10:8], expected.code));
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
    if ((info & ~32'h003F_077F) != 0 || sample[31:16] != 0)
      report_error($sformatf(
                   "%s reserved bits set: CQ_INFO 0x%08h CQ_ERR_SAMPLE 0x%08h", prefix, info, sample
                   ));
    check_stamps(k, {start_hi, start_lo}, {end_hi, end_lo});
  endtask

  longint previous_start;
  longint previous_end;

  task automatic check_stamps(int k, longint start_stamp, longint end_stamp);
    string prefix;
    prefix = $sformatf("job %0d stamps", k);
    if (start_stamp > end_stamp)
      report_miss($sformatf("%s: start %0d after end %0d", prefix, start_stamp, end_stamp));
    if (k != 0 && start_stamp <= previous_start)
      report_miss(
          $sformatf(
          "%s: start %0d not after the previous job's %0d", prefix, start_stamp, previous_start));
    if (k != 0 && end_stamp < previous_end)
      report_miss($sformatf(
                  "%s: end %0d before the previous job's %0d", prefix, end_stamp, previous_end));
    if (!desc_request_cycle.exists(jobs[k].desc_addr)) begin
      report_error($sformatf(
                   "%s: descriptor 0x%012h completed without a read", prefix, jobs[k].desc_addr));
    end else if (start_stamp > desc_request_cycle[jobs[k].desc_addr] + STAMP_SLACK ||
                 start_stamp + START_LEAD_MAX < desc_request_cycle[jobs[k].desc_addr]) begin
      report_miss($sformatf(
                  "%s: start %0d, descriptor read seen at cycle %0d",
                  prefix,
                  start_stamp,
                  desc_request_cycle[jobs[k].desc_addr]
                  ));
    end
    if (job_last_b_cycle.exists(k)) begin
      longint last_b;
      last_b = job_last_b_cycle[k];
      if (end_stamp > last_b + STAMP_SLACK || end_stamp + STAMP_SLACK < last_b)
        report_miss($sformatf(
                    "%s: end %0d, last write response at cycle %0d", prefix, end_stamp, last_b));
    end
    previous_start = start_stamp;
    previous_end   = end_stamp;
  endtask

  // Program the ring, ring the doorbells and collect every completion
  task automatic run_jobs();
    bit [31:0] data;
    int next_doorbell;
    longint doorbell_cycle;
    longint poll_cycle;

    collected = 0;
    reg_expect(REG_ID, ID_VALUE, '1, "ID");
    reg_expect(REG_BUILD0, {8'(F_MAX), 8'(ARRAY_N), 8'(IDS_PER_PORT), 8'(NUM_RD_PORTS)}, '1,
               "BUILD0");
    reg_expect(REG_BUILD1, {8'd4, 8'd16, 16'(D_MAX)}, '1, "BUILD1");
    reg_expect(REG_STATUS, STATUS_IDLE, '1, "STATUS after reset");
    reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD after reset");
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after reset");

    waiting_for = "ring setup";
    reg_write(REG_RING_BASE_LO, ring_base[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(ring_base[47:32]));
    reg_write(REG_RING_SIZE, ring_size);
    reg_expect(REG_RING_BASE_LO, {ring_base[31:6], 6'h0}, '1, "RING_BASE_LO");
    reg_expect(REG_RING_BASE_HI, 32'(ring_base[47:32]), '1, "RING_BASE_HI");
    reg_expect(REG_RING_SIZE, ring_size, '1, "RING_SIZE");
    reg_write(REG_CTRL, CTRL_ENABLE | (irq_mode ? CTRL_IRQ_EN : 0));
    if (abort_run) return;

    next_doorbell = 0;
    doorbell_cycle = tb_cycle;
    poll_cycle = tb_cycle + (irq_mode ? 20000 : 0);
    previous_start = 0;
    previous_end = 0;
    while (collected < int'(num_jobs)) begin
      if (abort_run) return;

      // Doorbells at random times
      if (next_doorbell < doorbells.size() && tb_cycle >= doorbell_cycle) begin
        waiting_for = $sformatf("doorbell %0d", doorbells[next_doorbell]);
        reg_write(REG_RING_TAIL, doorbells[next_doorbell]);
        next_doorbell++;
        doorbell_cycle = tb_cycle + longint'($urandom_range(3000));
        continue;
      end

      // Completions on irq or by polling. Polling stays on, slowly, in interrupt mode so a
      // missing irq is reported rather than hanging
      waiting_for = $sformatf("the completion of job %0d", collected);
      if ((irq_mode && irq) || tb_cycle >= poll_cycle) begin
        reg_read(REG_CQ_COUNT, data);
        if (abort_run) return;
        if (data > CQ_DEPTH) report_error($sformatf("CQ_COUNT reads %0d", data));
        for (int k = 0; k < int'(data) && collected < int'(num_jobs); k++) begin
          collect_completion(collected);
          if (abort_run) return;
          collected++;
          $display("top: job %0d of %0d complete at cycle %0d", collected, num_jobs, tb_cycle);
        end
        poll_cycle = tb_cycle + (irq_mode ? 20000 : longint'($urandom_range(400)));
      end else begin
        @(posedge clk);
      end
    end

    // Engine idle and queue empty
    waiting_for = "STATUS.IDLE after the last job";
    do begin
      reg_read(REG_STATUS, data);
      if (abort_run) return;
    end while (!data[0]);
    if (data[6:1] != 0) report_error($sformatf("STATUS reads 0x%08h after the last job", data));
    reg_expect(REG_CQ_COUNT, 0, '1, "CQ_COUNT after the last pop");
    reg_expect(REG_CQ_TAG, 0, '1, "CQ_TAG of an empty queue");
    reg_expect(REG_RING_HEAD, doorbells[doorbells.size()-1], '1, "RING_HEAD after the last job");
    if (irq) report_error("irq high with the completion queue empty");

    // Write port drained
    waiting_for = "write responses";
    while (u_wr_mem.outstanding != 0) @(posedge clk);
  endtask

  // Load the case before any simulation time passes
  bit case_loaded;
  int resets_in_traffic;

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

    // Reset once half of the output is written, then run the whole case again
    if (reset_mid) begin
      fork
        begin
          while (written_count.size() < (expect_image.size() + 1) / 2 || written_count.size() == 0)
          @(posedge clk);
          abort_run = 1'b1;
        end
      join_none
    end
    for (int attempt = 0; attempt < 2; attempt++) begin
      apply_reset(attempt == 0 ? 8 : 3 + $urandom_range(10));
      run_jobs();
      if (!abort_run) break;
      resets_in_traffic++;
      $display("top: reset in mid-traffic at cycle %0d with %0d completions collected", tb_cycle,
               collected);
    end
    if (reset_mid && resets_in_traffic == 0)
      report_error("the case finished before the reset in mid-traffic");

    waiting_for   = "the scoreboard";
    check_request = 1'b1;
    while (!check_done) @(posedge clk);
    finish_test();
  end

endmodule
