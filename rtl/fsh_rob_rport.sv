// Reorder buffer read-data port

module fsh_rob_rport
  import fsh_pkg::*;
#(
    parameter int PORT         = 0,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT
) (
    input logic clk,
    input logic rst_n,

    // R channel
    input logic                  rvalid,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    // Bit 0 of RRESP only tells EXOKAY from OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           1:0] rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  rlast,

    // ID-table writes and frees
    input  logic                     burst_valid,
    input  rob_burst_t               burst,
    output logic                     id_free_valid,
    output logic       [RD_ID_W-1:0] id_free_id,

    // Control responses and strays
    output logic   ctl_valid,
    output cresp_t ctl_resp,
    output logic   stray,

    // Row beats written
    output logic                   beat_valid,
    output logic [ROB_ENTRY_W-1:0] beat_entry,
    output logic                   beat_err,
    output logic                   beat_last,

    // Direct read beats
    output logic   direct_valid,
    output dbeat_t direct_beat,

    // Release reads
    input  logic [  ROB_BANKS-1:0]                      bank_rd_en,
    input  logic [  ROB_BANKS-1:0][ROB_BANK_ADDR_W-1:0] bank_rd_addr,
    output logic [  ROB_BANKS-1:0][     AXI_DATA_W-1:0] bank_rd_data,
    input  logic                                        sb_rd_en,
    input  logic [ROB_ENTRY_W-1:0]                      sb_rd_addr,
    output logic [   ROB_SB_W-1:0]                      sb_rd_data
);

  localparam int CTL_IDS = 1 << (CTRL_REQ_W + CTRL_TAG_W);
  localparam int SB_WORDS = AXI_DATA_W / ROB_SB_W;

  // Beat capture
  logic                  r1_valid_q;
  logic [  AXI_ID_W-1:0] r1_id_q;
  logic [AXI_DATA_W-1:0] r1_data_q;
  logic                  r1_err_q;
  logic                  r1_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (rvalid) begin
      r1_id_q   <= rid;
      r1_data_q <= rdata;
      r1_err_q  <= rresp[1];
      r1_last_q <= rlast;
    end
  end

  // ID tables
  logic [IDS_PER_PORT-1:0] id_live_q;
  logic [IDS_PER_PORT-1:0] id_direct_q;
  logic [ROB_ENTRY_W-1:0] id_entry_q[IDS_PER_PORT];
  logic [ROB_BEAT_W-1:0] id_beat_q[IDS_PER_PORT];
  logic [IDS_PER_PORT-1:0] id_sb_en_q;
  logic [ROW_BEATS_W-1:0] id_sb_count_q[IDS_PER_PORT];
  logic [2:0] id_sb_word_q[IDS_PER_PORT];

  logic r1_ctl;
  logic [RD_ID_W-1:0] r1_row_id;
  logic r1_row_hit;
  logic r1_direct;
  logic r1_line_hit;
  logic r1_direct_hit;
  logic r1_ctl_hit;
  logic r1_sb;
  logic [2:0] r1_sb_word;
  logic [ROB_ENTRY_W-1:0] r1_entry;
  logic [ROB_BEAT_W-1:0] r1_beat;

  assign r1_ctl = r1_id_q[AXI_ID_W-1];
  assign r1_row_id = r1_id_q[RD_ID_W-1:0];

  // Classify the beat
  always_comb begin
    r1_row_hit = 1'b0;
    r1_direct  = 1'b0;
    r1_entry   = '0;
    r1_beat    = '0;
    r1_sb      = 1'b0;
    r1_sb_word = '0;
    for (int i = 0; i < IDS_PER_PORT; i++) begin
      if (r1_row_id == RD_ID_W'(i)) begin
        r1_row_hit = r1_valid_q && !r1_ctl && id_live_q[i];
        r1_direct  = id_direct_q[i];
        r1_entry   = id_entry_q[i];
        r1_beat    = id_beat_q[i];
        r1_sb      = id_sb_en_q[i] && (id_sb_count_q[i] == '0);
        r1_sb_word = id_sb_word_q[i];
      end
    end
  end

  // Direct beats bypass the line store and the scale-and-bias RAM
  assign r1_line_hit   = r1_row_hit && !r1_direct;
  assign r1_direct_hit = r1_row_hit && r1_direct;

  // Count the control bursts outstanding on every control ID. Bursts on one ID
  // return in issue order, so only the count is needed to tell a stray beat.
  if (PORT == 0) begin : g_ctl
    logic [ROB_CTL_BURSTS_W-1:0] ctl_bursts_q[CTL_IDS];
    logic [CTL_IDS-1:0] ctl_issued;
    logic [CTL_IDS-1:0] ctl_ended;

    assign r1_ctl_hit = r1_valid_q && r1_ctl && (ctl_bursts_q[r1_row_id] != '0);

    always_comb begin
      for (int i = 0; i < CTL_IDS; i++) begin
        ctl_issued[i] = burst_valid && burst.ctl && (burst.id == RD_ID_W'(i));
        ctl_ended[i]  = r1_ctl_hit && r1_last_q && (r1_row_id == RD_ID_W'(i));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < CTL_IDS; i++) begin
          ctl_bursts_q[i] <= '0;
        end
      end else begin
        for (int i = 0; i < CTL_IDS; i++) begin
          if (ctl_issued[i] && !ctl_ended[i]) begin
            ctl_bursts_q[i] <= ctl_bursts_q[i] + ROB_CTL_BURSTS_W'(1);
          end else if (!ctl_issued[i] && ctl_ended[i]) begin
            ctl_bursts_q[i] <= ctl_bursts_q[i] - ROB_CTL_BURSTS_W'(1);
          end
        end
      end
    end
  end else begin : g_no_ctl
    assign r1_ctl_hit = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_live_q   <= '0;
      id_direct_q <= '0;
      id_sb_en_q  <= '0;
    end else begin
      for (int i = 0; i < IDS_PER_PORT; i++) begin
        if (burst_valid && !burst.ctl && (burst.id == RD_ID_W'(i))) begin
          id_live_q[i]   <= 1'b1;
          id_direct_q[i] <= burst.direct;
          id_sb_en_q[i]  <= burst.sb_en && !burst.direct;
        end else if (r1_row_hit && (r1_row_id == RD_ID_W'(i))) begin
          if (r1_last_q) begin
            id_live_q[i] <= 1'b0;
          end
          if (r1_sb) begin
            id_sb_en_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < IDS_PER_PORT; i++) begin
      if (burst_valid && !burst.ctl && (burst.id == RD_ID_W'(i))) begin
        id_entry_q[i]    <= burst.entry;
        id_beat_q[i]     <= burst.beat;
        id_sb_count_q[i] <= burst.sb_count;
        id_sb_word_q[i]  <= burst.sb_word;
      end else if (r1_row_hit && (r1_row_id == RD_ID_W'(i))) begin
        id_beat_q[i]     <= id_beat_q[i] + ROB_BEAT_W'(1);
        id_sb_count_q[i] <= id_sb_count_q[i] - ROW_BEATS_W'(1);
      end
    end
  end

  // Free the ID on its last beat
  logic id_free_valid_q;
  logic [RD_ID_W-1:0] id_free_id_q;
  logic stray_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_valid_q <= 1'b0;
      stray_q         <= 1'b0;
    end else begin
      id_free_valid_q <= r1_row_hit && r1_last_q;
      stray_q         <= r1_valid_q && !r1_row_hit && !r1_ctl_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_row_hit && r1_last_q) begin
      id_free_id_q <= r1_row_id;
    end
  end

  assign id_free_valid = id_free_valid_q;
  assign id_free_id    = id_free_id_q;
  assign stray         = stray_q;

  // Control response
  logic   ctl_valid_q;
  cresp_t ctl_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_q <= 1'b0;
    end else begin
      ctl_valid_q <= r1_ctl_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_ctl_hit) begin
      ctl_resp_q <= '{
          requester: r1_id_q[CTRL_REQ_W+CTRL_TAG_W-1:CTRL_TAG_W],
          tag: r1_id_q[CTRL_TAG_W-1:0],
          data: r1_data_q,
          err: r1_err_q,
          last: r1_last_q
      };
    end
  end

  assign ctl_valid = ctl_valid_q;
  assign ctl_resp  = ctl_resp_q;

  // Direct beat, with the landing beat of its place in the burst
  logic   direct_valid_q;
  dbeat_t direct_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_valid_q <= 1'b0;
    end else begin
      direct_valid_q <= r1_direct_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_direct_hit) begin
      direct_beat_q <= '{
          tag: r1_entry,
          beat: r1_beat,
          err: r1_err_q,
          last: r1_last_q,
          data: r1_data_q
      };
    end
  end

  assign direct_valid = direct_valid_q;
  assign direct_beat  = direct_beat_q;

  // Row beat write stage
  logic                   r2_valid_q;
  logic [ROB_ENTRY_W-1:0] r2_entry_q;
  logic [ ROB_BEAT_W-1:0] r2_beat_q;
  logic [ AXI_DATA_W-1:0] r2_data_q;
  logic                   r2_err_q;
  logic                   r2_last_q;
  logic                   r2_sb_q;
  logic [            2:0] r2_sb_word_q;
  logic [   ROB_SB_W-1:0] r2_sb_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_line_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_line_hit) begin
      r2_entry_q   <= r1_entry;
      r2_beat_q    <= r1_beat;
      r2_data_q    <= r1_data_q;
      r2_err_q     <= r1_err_q;
      r2_last_q    <= r1_last_q;
      r2_sb_q      <= r1_sb;
      r2_sb_word_q <= r1_sb_word;
    end
  end

  assign beat_valid = r2_valid_q;
  assign beat_entry = r2_entry_q;
  assign beat_err   = r2_err_q;
  assign beat_last  = r2_last_q;

  // Data-store banks
  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank
    logic bank_wr_en;

    assign bank_wr_en = r2_valid_q && (r2_beat_q[ROB_BANK_W-1:0] == ROB_BANK_W'(b));

    fsh_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(ROB_BANK_DEPTH)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (bank_wr_en),
        .wr_addr(r2_beat_q[ROB_BEAT_W-1:ROB_BANK_W]),
        .wr_data(r2_data_q),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b])
    );
  end

  // Scale and bias capture
  always_comb begin
    r2_sb_data = '0;
    for (int w = 0; w < SB_WORDS; w++) begin
      if (r2_sb_word_q == 3'(w)) begin
        r2_sb_data = r2_data_q[w*ROB_SB_W+:ROB_SB_W];
      end
    end
  end

  fsh_ram_1r1w #(
      .WIDTH(ROB_SB_W),
      .DEPTH(ROB_ENTRIES)
  ) u_scale_bias (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (r2_valid_q && r2_sb_q),
      .wr_addr(r2_entry_q),
      .wr_data(r2_sb_data),
      .rd_en  (sb_rd_en),
      .rd_addr(sb_rd_addr),
      .rd_data(sb_rd_data)
  );

endmodule
