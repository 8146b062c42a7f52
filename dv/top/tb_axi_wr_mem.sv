// Behavioural AXI4 write memory

module tb_axi_wr_mem
  import fsh_pkg::*;
  import tb_top_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp
);

  typedef struct {
    addr_t       addr;
    bit [6:0]    id;
    int unsigned len;
  } aw_t;

  typedef struct {
    beat_t     data;
    bit [63:0] strb;
    bit        last;
  } w_t;

  typedef struct {
    addr_t    addr;
    bit [6:0] id;
    bit [1:0] resp;
    longint   due;
  } b_t;

  aw_t addresses[$];
  w_t beats[$];
  b_t responses[$];
  longint cycle;
  longint last_due;
  int unsigned outstanding;
  longint bursts_written;

  // Count the W beats of the oldest burst, up to its WLAST
  function automatic int burst_beats_ready();
    foreach (beats[k]) if (beats[k].last) return k + 1;
    return 0;
  endfunction

  // Store one burst and queue its response
  function automatic void complete_burst();
    aw_t aw;
    b_t  b;
    int  count;
    aw = addresses.pop_front();
    count = burst_beats_ready();
    if (count != int'(aw.len) + 1)
      report_error($sformatf(
                   "write burst at 0x%012h has %0d beats, AWLEN %0d", aw.addr, count, aw.len));
    b.addr = aw.addr;
    b.id   = aw.id;
    b.resp = 2'b00;
    for (int k = 0; k < count; k++) begin
      w_t w;
      addr_t addr;
      beat_t merged;
      w = beats.pop_front();
      addr = aw.addr + addr_t'(k) * BEAT_BYTES;
      merged = written_image.exists(addr) ? written_image[addr] : '0;
      for (int i = 0; i < BEAT_BYTES; i++) if (w.strb[i]) merged[8*i+:8] = w.data[8*i+:8];
      written_image[addr] = merged;
      written_count[addr] = written_count.exists(addr) ? written_count[addr] + 1 : 1;
      if (wr_resp.exists(addr) && b.resp == 2'b00) b.resp = wr_resp[addr];
    end
    b.due = cycle + longint'($urandom_range(wr_b_max, wr_b_min));
    if (b.due < last_due) b.due = last_due;
    last_due = b.due;
    responses.push_back(b);
    bursts_written++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses.delete();
      beats.delete();
      responses.delete();
      outstanding = 0;
      last_due = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      cycle++;

      // Response taken this edge
      if (bvalid && bready) begin
        b_t b;
        int job;
        b = responses.pop_front();
        outstanding--;
        job = job_of(b.addr);
        if (job >= 0) job_last_b_cycle[job] = tb_cycle;
      end

      // Address and data
      if (awvalid && awready) begin
        aw_t aw;
        aw.addr = addr_t'(awaddr);
        aw.id   = awid;
        aw.len  = awlen;
        addresses.push_back(aw);
        outstanding++;
      end
      if (wvalid && wready) begin
        w_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        beats.push_back(w);
      end
      while (addresses.size() != 0 && burst_beats_ready() != 0) complete_burst();

      awready <= $urandom_range(99) >= wr_aw_stall;
      wready  <= $urandom_range(99) >= wr_w_stall;

      // Offer the oldest due response
      if (!(bvalid && !bready)) begin
        if (responses.size() != 0 && responses[0].due <= cycle) begin
          bvalid <= 1'b1;
          bid    <= responses[0].id;
          bresp  <= responses[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
