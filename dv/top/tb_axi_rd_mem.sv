// Behavioural AXI4 read memory

module tb_axi_rd_mem
  import fsh_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int PORT = 0,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [    ADDR_W-1:0] araddr,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [ AXI_LEN_W-1:0] arlen,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  // Longest wait for an owed stray beat, in cycles with a burst open on the port
  localparam int STRAY_GAP = 400;

  typedef struct {
    int unsigned serial;
    addr_t       addr;
    bit [6:0]    id;
    int unsigned len;
    int unsigned beat;
    longint      due;
    bit          delayed;
    int unsigned overtaken;
  } burst_t;

  burst_t bursts[$];
  int unsigned next_serial;
  int unsigned current_serial;
  bit current_valid;
  bit current_stray;
  longint cycle;
  longint beats_returned;
  int unsigned outstanding;
  int unsigned strays_sent;
  bit stray_drawn;
  int unsigned stray_wait;

  // Control reads wait for their requester from the first cycle of ARVALID
  bit ar_waiting;
  longint ar_wait_start;

  function automatic int find_burst(int unsigned serial);
    foreach (bursts[k]) if (bursts[k].serial == serial) return k;
    return -1;
  endfunction

  function automatic bit id_open(bit [6:0] id);
    foreach (bursts[k]) if (bursts[k].id == id) return 1'b1;
    return 1'b0;
  endfunction

  // A burst may return once due and when no older burst of its ID is open
  function automatic int pick_burst();
    int choices[$];
    bit [127:0] id_seen;
    bit current_ok;
    id_seen = '0;
    current_ok = 1'b0;
    foreach (bursts[k]) begin
      if (!id_seen[bursts[k].id] && bursts[k].due <= cycle) begin
        choices.push_back(k);
        if (current_valid && bursts[k].serial == current_serial) current_ok = 1'b1;
      end
      id_seen[bursts[k].id] = 1'b1;
    end
    if (choices.size() == 0) return -1;
    if (current_ok && $urandom_range(99) >= rd_interleave) return find_burst(current_serial);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // Count the later bursts that pass a delayed one, and log the delayed one when it ends
  function automatic void finish_burst(int index);
    foreach (bursts[k]) begin
      if (bursts[k].delayed && bursts[k].serial < bursts[index].serial) bursts[k].overtaken++;
    end
    if (bursts[index].delayed)
      $display("top: port %0d: delayed burst 0x%012h ID 0x%02h done at cycle %0d after %0d later bursts",
               PORT, bursts[index].addr, bursts[index].id, tb_cycle, bursts[index].overtaken);
  endfunction

  // Free IDs of one kind, row IDs below IDS_PER_PORT or control IDs
  function automatic void free_ids(bit control, ref bit [6:0] ids[$]);
    ids.delete();
    for (int k = 0; k < (control ? 64 : IDS_PER_PORT); k++)
      if (!id_open({control, 6'(k)})) ids.push_back({control, 6'(k)});
  endfunction

  // An ID with no burst open, row IDs and control IDs in turn on port 0, or -1 when every one is
  // open. Control IDs are used on port 0 only, where control reads go
  function automatic int stray_id();
    bit [6:0] ids[$];
    bit control;
    control = PORT == 0 && strays_sent % 2 == 1;
    free_ids(control, ids);
    if (ids.size() == 0 && PORT == 0) free_ids(!control, ids);
    if (ids.size() == 0) return -1;
    return int'(ids[$urandom_range(ids.size() - 1)]);
  endfunction

  // Record the request cycle of control reads and the issue cycle of row bursts
  task automatic record_address();
    if (arvalid && !ar_waiting) begin
      ar_waiting = 1'b1;
      ar_wait_start = tb_cycle;
    end
    if (arvalid && arready) begin
      addr_t addr;
      addr = addr_t'(araddr);
      if (arid[6]) begin
        for (int k = 0; k <= int'(arlen); k++) begin
          addr_t beat;
          beat = addr + addr_t'(k) * BEAT_BYTES;
          ctl_request_cycles[beat].push_back(ar_wait_start);
          ctl_accept_cycles[beat].push_back(tb_cycle);
          if (beat >= ring_base && beat < ring_base + addr_t'(ring_size) * BEAT_BYTES)
            desc_fetches++;
        end
      end else begin
        int job;
        record_burst(addr, int'(arlen) + 1);
        grad_check_read(addr, int'(arlen) + 1, ar_wait_start, PORT);
        job = row_job_of(addr);
        if (job >= 0) begin
          if (!job_first_row_cycle.exists(job)) job_first_row_cycle[job] = tb_cycle;
          job_last_row_cycle[job] = tb_cycle;
        end
      end
      ar_waiting = 1'b0;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts.delete();
      outstanding = 0;
      rd_outstanding[PORT] = 0;
      current_valid = 1'b0;
      current_stray = 1'b0;
      stray_drawn = 1'b0;
      ar_waiting = 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rid     <= '0;
      rresp   <= '0;
      rdata   <= '0;
    end else begin
      bit stray_now;
      bit stray_owed;
      bit last_beat;
      int id;
      cycle++;

      // Retire the beat taken this edge
      if (rvalid && rready) begin
        if (current_stray) begin
          current_stray = 1'b0;
          if (PORT == stray_r_port) stray_r_now = 1'b0;
        end else begin
          int index;
          index = find_burst(current_serial);
          beats_returned++;
          bursts[index].beat++;
          if (bursts[index].beat > bursts[index].len) begin
            finish_burst(index);
            bursts.delete(index);
            current_valid = 1'b0;
          end
        end
      end

      // Accept an address, late when a beat of it is delayed
      record_address();
      if (arvalid && arready) begin
        burst_t burst;
        burst.serial = next_serial++;
        burst.addr = addr_t'(araddr);
        burst.id = arid;
        burst.len = arlen;
        burst.beat = 0;
        burst.delayed = 1'b0;
        burst.overtaken = 0;
        burst.due = cycle + longint'($urandom_range(rd_lat_max, rd_lat_min));
        for (int k = 0; k <= int'(arlen); k++) begin
          addr_t beat;
          beat = burst.addr + addr_t'(k) * BEAT_BYTES;
          if (rd_delay.exists(beat) && cycle + longint'(rd_delay[beat]) > burst.due) begin
            burst.due = cycle + longint'(rd_delay[beat]);
            burst.delayed = 1'b1;
          end
        end
        bursts.push_back(burst);
      end
      outstanding = bursts.size();
      rd_outstanding[PORT] = outstanding;

      // Count down the wait of the next owed stray beat while a burst is open
      stray_owed = stray_enable && stray_r_done < stray_r_wanted;
      stray_countdown(stray_owed, bursts.size() != 0, STRAY_GAP, stray_drawn, stray_wait);

      // A stray beat goes out with ARREADY low, so no burst of its ID can open at the same edge.
      // In traffic it goes out in the first cycle after its wait with a burst open and a free ID.
      // Once every descriptor has been read, the last beat of the port's only open burst may end
      // the traffic, so an owed stray goes ahead of it
      last_beat = bursts.size() == 1 && bursts[0].due <= cycle && bursts[0].beat == bursts[0].len;
      id = -1;
      if (PORT == stray_r_port && stray_r_now) begin
        id = stray_r_id >= 0 ? stray_r_id : stray_id();
      end else if (stray_owed && bursts.size() != 0 && !(rvalid && !rready) &&
                   (stray_wait == 0 || (desc_fetches >= num_jobs && last_beat))) begin
        id = stray_id();
      end
      stray_now = !(rvalid && !rready) && id >= 0;
      arready <= !stray_now && $urandom_range(99) >= rd_ar_stall;

      // Offer the next beat unless one is still waiting
      if (stray_now) begin
        current_stray = 1'b1;
        strays_sent++;
        if (!(PORT == stray_r_port && stray_r_now)) begin
          stray_r_done++;
          stray_drawn = 1'b0;
          $display("top: stray R beat %0d of %0d on port %0d, ID 0x%02h, cycle %0d, %0d open",
                   stray_r_done, stray_r_wanted, PORT, id, tb_cycle, bursts.size());
        end
        rvalid <= 1'b1;
        rid    <= 7'(id);
        rdata  <= {16{$urandom}};
        rresp  <= 2'b00;
        rlast  <= 1'b1;
      end else if (!(rvalid && !rready)) begin
        int index;
        index = ($urandom_range(99) < rd_r_gap) ? -1 : pick_burst();
        if (index < 0) begin
          rvalid <= 1'b0;
        end else begin
          beat_t data;
          bit [1:0] resp;
          current_serial = bursts[index].serial;
          current_valid  = 1'b1;
          read_beat(bursts[index].addr + addr_t'(bursts[index].beat) * BEAT_BYTES, PORT, data,
                    resp);
          rvalid <= 1'b1;
          rid    <= bursts[index].id;
          rdata  <= data;
          rresp  <= resp;
          rlast  <= bursts[index].beat == bursts[index].len;
        end
      end
    end
  end

endmodule
