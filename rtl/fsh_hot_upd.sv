// Hot-row cache write-update

module fsh_hot_upd
  import fsh_pkg::*;
#(
    parameter int HOT_SETS = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS = DEFAULT_HOT_WAYS,
    localparam int SET_W = $clog2(HOT_SETS)
) (
    input logic clk,
    input logic rst_n,

    // Copy of the rows the output writer takes
    input logic    grad_hot_upd_valid,
    // Sample, feature and the last flag of a row beat are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input gwbeat_t grad_hot_upd,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag store read
    output logic                    tag_rd_en,
    output logic     [   SET_W-1:0] tag_rd_set,
    // The parity bit arrives checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  hot_tag_t [HOT_WAYS-1:0] tag_rd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [HOT_WAYS-1:0] tag_rd_parity_ok,
    input  logic     [HOT_WAYS-1:0] tag_rd_valid,

    // Data store write
    output logic                  data_wr_en,
    output logic [HOT_BEAT_W-1:0] data_wr_beat,
    output logic [AXI_DATA_W-1:0] data_wr_data,

    // Counter pulse, one a row updated
    output logic count_updated
);

  // Stage 1: register the beat

  logic u1_valid_q;
  logic u1_first_q;
  logic [HOT_TAG_ADDR_W-1:0] u1_addr_q;
  logic [ROW_BEATS_W-1:0] u1_beats_q;
  logic [AXI_DATA_W-1:0] u1_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
    end else begin
      u1_valid_q <= grad_hot_upd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grad_hot_upd_valid) begin
      u1_first_q <= grad_hot_upd.first;
      u1_addr_q  <= grad_hot_upd.addr[ADDR_W-1:4];
      u1_beats_q <= grad_hot_upd.beats;
      u1_data_q  <= grad_hot_upd.data;
    end
  end

  // Stage 2: read the set on a row's first beat

  logic u2_valid_q;
  logic u2_first_q;
  logic [HOT_TAG_ADDR_W-1:0] u2_addr_q;
  logic [ROW_BEATS_W-1:0] u2_beats_q;
  logic [AXI_DATA_W-1:0] u2_data_q;

  assign tag_rd_en  = u1_valid_q && u1_first_q;
  assign tag_rd_set = SET_W'(hot_set_fold(u1_addr_q, SET_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
    end else begin
      u2_valid_q <= u1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_valid_q) begin
      u2_first_q <= u1_first_q;
      u2_addr_q  <= u1_addr_q;
      u2_beats_q <= u1_beats_q;
      u2_data_q  <= u1_data_q;
    end
  end

  // Stage 3: compare as a lookup of an FP32 row does, then place each beat

  logic [HOT_WAYS-1:0] way_match;
  logic [HOT_WAYS-1:0] way_select;
  logic [HOT_BEAT_W-1:0] hit_beat;
  logic [DIM_W-1:0] u2_dim;
  logic row_hit_q;
  logic [HOT_BEAT_W-1:0] row_base_q;
  logic [ROW_BEATS_W-1:0] row_next_q;
  logic [ROW_BEATS_W-1:0] row_beats_q;
  logic beat_hit;
  logic [HOT_BEAT_W-1:0] beat_base;
  logic [ROW_BEATS_W-1:0] beat_offset;
  logic [ROW_BEATS_W-1:0] beat_count;

  assign u2_dim = DIM_W'(u2_beats_q - ROW_BEATS_W'(1));

  always_comb begin
    for (int way = 0; way < HOT_WAYS; way++) begin
      way_match[way] = tag_rd_valid[way] && tag_rd_parity_ok[way] &&
          tag_rd_tag[way].addr == u2_addr_q && tag_rd_tag[way].fmt == FMT_FP32 &&
          tag_rd_tag[way].dim == u2_dim;
    end
  end

  always_comb begin
    way_select = '0;
    for (int way = HOT_WAYS - 1; way >= 0; way--) begin
      if (way_match[way]) begin
        way_select = HOT_WAYS'(1) << way;
      end
    end
  end

  always_comb begin
    hit_beat = '0;
    for (int way = 0; way < HOT_WAYS; way++) begin
      hit_beat |= tag_rd_tag[way].beat & {HOT_BEAT_W{way_select[way]}};
    end
  end

  // Write no beat past the row's count, so an entry's neighbours stay intact
  assign beat_hit    = u2_first_q ? (|way_match) : (row_hit_q && row_next_q < row_beats_q);
  assign beat_base   = u2_first_q ? hit_beat : row_base_q;
  assign beat_offset = u2_first_q ? '0 : row_next_q;
  assign beat_count  = u2_first_q ? u2_beats_q : row_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_hit_q <= 1'b0;
    end else if (u2_valid_q) begin
      row_hit_q <= beat_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_valid_q) begin
      row_base_q  <= beat_base;
      row_next_q  <= beat_offset + ROW_BEATS_W'(1);
      row_beats_q <= beat_count;
    end
  end

  // Stage 4: write the beat into the entry

  logic u3_write_q;
  logic u3_count_q;
  logic [HOT_BEAT_W-1:0] u3_base_q;
  logic [ROW_BEATS_W-1:0] u3_offset_q;
  logic [AXI_DATA_W-1:0] u3_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u3_write_q <= 1'b0;
      u3_count_q <= 1'b0;
    end else begin
      u3_write_q <= u2_valid_q && beat_hit;
      u3_count_q <= u2_valid_q && u2_first_q && beat_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_valid_q) begin
      u3_base_q   <= beat_base;
      u3_offset_q <= beat_offset;
      u3_data_q   <= u2_data_q;
    end
  end

  assign data_wr_en    = u3_write_q;
  assign data_wr_beat  = u3_base_q + HOT_BEAT_W'(u3_offset_q);
  assign data_wr_data  = u3_data_q;
  assign count_updated = u3_count_q;

endmodule
