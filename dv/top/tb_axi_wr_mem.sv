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
    addr_t       addr;
    int unsigned beats;
    bit [6:0]    id;
    bit [1:0]    resp;
    longint      due;
    int          grad_row;
  } b_t;

  // Longest wait for an owed stray response, in cycles with a write open
  localparam int STRAY_GAP = 400;

  aw_t addresses[$];
  w_t beats[$];
  b_t responses[$];
  longint cycle;
  longint last_due;
  int unsigned outstanding;
  longint bursts_written;
  bit b_stray;
  bit stray_drawn;
  int unsigned stray_wait;

  // Responses of a held job wait until the testbench releases them
  function automatic bit held(b_t b);
    return b_hold_active && job_of(b.addr) == b_hold_job;
  endfunction

  // Space the waiting responses apart, so a response taken for the wrong burst moves the end
  // stamp of its job
  function automatic void space_responses(int unsigned gap);
    foreach (responses[k]) begin
      if (responses[k].due < cycle + longint'(gap) * (k + 1))
        responses[k].due = cycle + longint'(gap) * (k + 1);
      if (responses[k].due > last_due) last_due = responses[k].due;
    end
  endfunction

  // Count the W beats of the oldest burst, up to its WLAST
  function automatic int burst_beats_ready();
    foreach (beats[k]) if (beats[k].last) return k + 1;
    return 0;
  endfunction

  // Store one burst and queue its response. A burst outside every gather output area is a row
  // of a backward job, which goes into the memory image, so later reads see it.
  function automatic void complete_burst();
    aw_t aw;
    b_t  b;
    int  count;
    bit  grad;
    bit  strobes_full;
    beat_t row_beats[$];
    aw = addresses.pop_front();
    count = burst_beats_ready();
    if (count != int'(aw.len) + 1)
      report_error($sformatf(
                   "write burst at 0x%012h has %0d beats, AWLEN %0d", aw.addr, count, aw.len));
    b.addr  = aw.addr;
    b.beats = count;
    b.id    = aw.id;
    b.resp  = 2'b00;
    b.grad_row = -1;
    grad = job_of(aw.addr) < 0;
    strobes_full = 1'b1;
    for (int k = 0; k < count; k++) begin
      w_t w;
      addr_t addr;
      beat_t merged;
      w = beats.pop_front();
      addr = aw.addr + addr_t'(k) * BEAT_BYTES;
      if (wr_resp.exists(addr) && b.resp == 2'b00) b.resp = wr_resp[addr];
      if (grad) begin
        merged = mem_image.exists(addr) ? mem_image[addr] : '0;
        for (int i = 0; i < BEAT_BYTES; i++) if (w.strb[i]) merged[8*i+:8] = w.data[8*i+:8];
        row_beats.push_back(merged);
        strobes_full &= &w.strb;
        continue;
      end
      merged = written_image.exists(addr) ? written_image[addr] : '0;
      for (int i = 0; i < BEAT_BYTES; i++) if (w.strb[i]) merged[8*i+:8] = w.data[8*i+:8];
      written_image[addr] = merged;
      written_count[addr] = written_count.exists(addr) ? written_count[addr] + 1 : 1;
      written_cycle[addr] = tb_cycle;
    end
    if (grad) b.grad_row = grad_write_burst(aw.addr, row_beats, strobes_full);
    b.due = cycle + longint'((grad && grad_b_delay != 0) ? grad_b_delay :
                             $urandom_range(wr_b_max, wr_b_min));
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
      wr_outstanding = 0;
      last_due = 0;
      b_stray = 1'b0;
      stray_drawn = 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      bit stray_now;
      bit stray_idle;
      bit stray_owed;
      bit offer;
      cycle++;

      // Response taken this edge
      if (bvalid && bready && b_stray) begin
        b_stray = 1'b0;
        stray_b_now = 1'b0;
      end else if (bvalid && bready) begin
        b_t b;
        int job;
        b = responses.pop_front();
        outstanding--;
        job = job_of(b.addr);
        if (b.grad_row >= 0) begin
          grad_write_response(b.grad_row, b.beats);
        end else if (job >= 0) begin
          job_last_b_cycle[job] = tb_cycle;
          job_b_beats[job] = job_b_beats.exists(job) ? job_b_beats[job] + b.beats : b.beats;
        end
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
      wr_outstanding = outstanding;

      // Count down the wait of the next owed stray response while a write is open
      stray_owed = stray_enable && stray_b_done < stray_b_wanted;
      stray_countdown(stray_owed, outstanding != 0, STRAY_GAP, stray_drawn, stray_wait);

      // In traffic a stray response goes out in the first cycle after its wait with a write open
      // and no response offered, and carries a nonzero ID. Once every output beat has been
      // written only the last responses are left, so an owed stray waits no longer and goes
      // ahead of an offered response. With no write open it carries ID 0 and goes out with
      // AWREADY low, so no write can open at the same edge
      stray_idle = stray_b_now && outstanding == 0 && addresses.size() == 0;
      offer = responses.size() != 0 && responses[0].due <= cycle && !held(responses[0]);
      stray_now = !(bvalid && !bready) && ((stray_idle && !offer) ||
          (stray_owed && outstanding != 0 &&
           ((stray_wait == 0 && !offer) || written_count.size() >= expect_image.size())));
      awready <= !stray_now && $urandom_range(99) >= wr_aw_stall;
      wready  <= $urandom_range(99) >= wr_w_stall;

      // Offer the oldest due response
      if (stray_now) begin
        b_stray = 1'b1;
        bvalid <= 1'b1;
        if (stray_idle && stray_b_id >= 0) bid <= 7'(stray_b_id);
        else bid <= stray_idle ? 7'd0 : 7'($urandom_range(127, 1));
        if (!stray_idle) begin
          stray_b_done++;
          stray_drawn = 1'b0;
          $display("top: stray B response %0d of %0d, cycle %0d, %0d writes open", stray_b_done,
                   stray_b_wanted, tb_cycle, outstanding);
        end
        bresp  <= 2'b00;
      end else if (!(bvalid && !bready)) begin
        if (offer) begin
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
