// Behavioural AXI4 read memory

module tb_axi_rd_mem
  import fsh_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int PORT = 0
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

  typedef struct {
    int unsigned serial;
    addr_t       addr;
    bit [6:0]    id;
    int unsigned len;
    int unsigned beat;
    longint      due;
  } burst_t;

  burst_t bursts[$];
  int unsigned next_serial;
  int unsigned current_serial;
  bit current_valid;
  longint cycle;
  longint beats_returned;
  int unsigned outstanding;

  function automatic int find_burst(int unsigned serial);
    foreach (bursts[k]) if (bursts[k].serial == serial) return k;
    return -1;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts.delete();
      outstanding   = 0;
      current_valid = 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rid     <= '0;
      rresp   <= '0;
      rdata   <= '0;
    end else begin
      cycle++;

      // Retire the beat taken this edge
      if (rvalid && rready) begin
        int index;
        index = find_burst(current_serial);
        beats_returned++;
        bursts[index].beat++;
        if (bursts[index].beat > bursts[index].len) begin
          bursts.delete(index);
          current_valid = 1'b0;
        end
      end

      // Accept an address
      if (arvalid && arready) begin
        burst_t burst;
        burst.serial = next_serial++;
        burst.addr = addr_t'(araddr);
        burst.id = arid;
        burst.len = arlen;
        burst.beat = 0;
        burst.due = cycle + longint'($urandom_range(rd_lat_max, rd_lat_min));
        bursts.push_back(burst);
      end
      outstanding = bursts.size();
      arready <= $urandom_range(99) >= rd_ar_stall;

      // Offer the next beat unless one is still waiting
      if (!(rvalid && !rready)) begin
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
