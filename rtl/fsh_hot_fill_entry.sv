// Hot-row cache fill entry allocation

module fsh_hot_fill_entry
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
#(
    parameter  int HOT_SETS  = DEFAULT_HOT_SETS,
    parameter  int HOT_WAYS  = DEFAULT_HOT_WAYS,
    parameter  int HOT_BEATS = DEFAULT_HOT_BEATS,
    localparam int SET_W     = $clog2(HOT_SETS),
    localparam int WAY_W     = $clog2(HOT_WAYS)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  hot_job_e kind,
    input  logic     clear,
    output logic     idle,

    // Entries in list order
    input  logic                       entry_valid,
    output logic                       entry_ready,
    input  list_entry_t                entry,
    input  logic        [SAMPLE_W-1:0] entry_position,

    // Entry outcome
    output logic                result_valid,
    output logic [CQ_ERR_W-1:0] result_code,
    output logic [SAMPLE_W-1:0] result_position,

    // Tag store
    output logic                    tag_rd_en,
    output logic     [   SET_W-1:0] tag_rd_set,
    input  hot_tag_t [HOT_WAYS-1:0] tag_rd_tag,
    input  logic     [HOT_WAYS-1:0] tag_rd_valid,
    input  logic     [HOT_WAYS-1:0] tag_rd_busy,
    output logic                    tag_wr_en,
    output logic     [   SET_W-1:0] tag_wr_set,
    output logic     [   WAY_W-1:0] tag_wr_way,
    output hot_tag_t                tag_wr_tag,
    input  logic                    side_wr_en,
    output logic                    alloc_en,
    output logic     [   SET_W-1:0] alloc_set,
    output logic     [   WAY_W-1:0] alloc_way,
    output logic                    unpin_en,
    output logic     [   SET_W-1:0] unpin_set,
    output logic     [HOT_WAYS-1:0] unpin_ways,

    // Row allocation
    output logic                      row_alloc,
    input  logic                      row_ready,
    output logic [         SET_W-1:0] row_set,
    output logic [         WAY_W-1:0] row_way,
    output logic [      SAMPLE_W-1:0] row_position,
    output logic [    HOT_BEAT_W-1:0] row_first,
    output logic [     ROW_CNT_W-1:0] row_beats,
    output logic [     ROW_CNT_W-1:0] row_even_beats,
    output logic [               1:0] row_reads,
    output logic [        LINE_W-1:0] row_line,
    output logic                      row_quantized,
    output logic [     ROW_CNT_W-1:0] row_trailer_beat,
    output logic [TRAILER_WORD_W-1:0] row_trailer_word,

    // Fill pointer
    output logic [HOT_BEAT_W:0] fill
);

  localparam int FILL_W = HOT_BEAT_W + 1;

  typedef enum logic [1:0] {
    ENT_IDLE,
    ENT_READ,
    ENT_COMPARE,
    ENT_ACT
  } ent_state_e;

  // Entry pipeline
  ent_state_e                       ent_state_q;
  logic                             entry_take;
  list_entry_t                      ent_q;
  logic        [      SAMPLE_W-1:0] ent_position_q;
  logic        [         SET_W-1:0] ent_set_q;
  logic        [         SET_W-1:0] ent_set;
  logic                             ent_free;

  // Row geometry of the entry
  logic        [    ROW_SIZE_W-1:0] geo_offset;
  logic        [    ROW_SIZE_W-1:0] geo_end;
  logic        [    ROW_SIZE_W-1:0] geo_trailer;
  logic        [     ROW_CNT_W-1:0] geo_beats;
  logic        [       BURST_W-1:0] geo_first_burst;
  logic        [     ROW_CNT_W-1:0] geo_beats_q;
  logic        [     ROW_CNT_W-1:0] geo_even_q;
  logic        [               1:0] geo_reads_q;
  logic        [     ROW_CNT_W-1:0] geo_trailer_beat_q;
  logic        [TRAILER_WORD_W-1:0] geo_trailer_word_q;

  // Set compare
  logic        [      HOT_WAYS-1:0] way_equal;
  logic        [      HOT_WAYS-1:0] way_taken;
  logic        [         WAY_W-1:0] way_free;
  logic                             dup_q;
  logic                             way_free_any_q;
  logic        [         WAY_W-1:0] way_free_q;
  logic                             room_q;
  logic        [      HOT_WAYS-1:0] unpin_match_q;

  // Entry outcome
  logic                             tag_wr_en_q;
  logic        [         SET_W-1:0] tag_wr_set_q;
  logic        [         WAY_W-1:0] tag_wr_way_q;
  hot_tag_t                         tag_wr_tag_q;
  logic                             act_want_alloc;
  logic                             act_stall;
  logic                             act_done;
  logic                             act_alloc;
  logic        [      CQ_ERR_W-1:0] act_code;
  logic        [        FILL_W-1:0] fill_q;

  // Step each entry through read, compare and act
  assign entry_take = entry_valid & entry_ready;
  assign ent_set = SET_W'(hot_set_fold(entry.addr, SET_W));
  assign ent_free = (ent_state_q == ENT_IDLE) | act_done;
  assign entry_ready = ent_free;
  assign idle = (ent_state_q == ENT_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_state_q <= ENT_IDLE;
    end else begin
      case (ent_state_q)
        ENT_IDLE: begin
          if (entry_take) begin
            ent_state_q <= ENT_READ;
          end
        end
        ENT_READ: begin
          if (!side_wr_en && !tag_wr_en_q) begin
            ent_state_q <= ENT_COMPARE;
          end
        end
        ENT_COMPARE: ent_state_q <= ENT_ACT;
        ENT_ACT: begin
          if (act_done) begin
            ent_state_q <= entry_take ? ENT_READ : ENT_IDLE;
          end
        end
        default: ent_state_q <= ENT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (entry_take) begin
      ent_q          <= entry;
      ent_position_q <= entry_position;
      ent_set_q      <= ent_set;
    end
  end

  // Read the set. The tag store takes no read in a cycle with a tag or side
  // write, so a read waits out the previous entry's tag write and the side
  // write of a returning trailer beat.
  assign tag_rd_en = (ent_state_q == ENT_READ) & ~side_wr_en & ~tag_wr_en_q &
      (ent_q.err == ERR_NONE);
  assign tag_rd_set = ent_set_q;

  // Size the row while the set is read
  assign geo_offset = ROW_SIZE_W'({ent_q.addr[1:0], 4'b0000});
  assign geo_end = geo_offset + row_bytes(ent_q.fmt, ent_q.dim);
  assign geo_trailer = geo_offset + row_payload_bytes(ent_q.fmt, ent_q.dim);
  assign geo_beats = ROW_CNT_W'((geo_end + ROW_SIZE_W'(BEAT_BYTES - 1)) >> BEAT_OFFSET_W);
  assign geo_first_burst = burst_beats(
      (geo_beats < ROW_CNT_W'(CTRL_MAX_BEATS)) ? BURST_W'(geo_beats) : BURST_W'(CTRL_MAX_BEATS),
      ent_q.addr[PAGE_LINE_W+1:2]
  );

  always_ff @(posedge clk) begin
    if (ent_state_q == ENT_READ) begin
      geo_beats_q        <= geo_beats;
      geo_even_q         <= geo_beats + ROW_CNT_W'(geo_beats[0]);
      geo_reads_q        <= (geo_beats > ROW_CNT_W'(geo_first_burst)) ? 2'd2 : 2'd1;
      geo_trailer_beat_q <= ROW_CNT_W'(geo_trailer >> BEAT_OFFSET_W);
      geo_trailer_word_q <= geo_trailer[BEAT_OFFSET_W-1:3];
    end
  end

  // Compare the ways without parity
  always_comb begin
    for (int w = 0; w < HOT_WAYS; w++) begin
      way_equal[w] = (tag_rd_tag[w].addr == ent_q.addr) && (tag_rd_tag[w].fmt == ent_q.fmt) &&
          (tag_rd_tag[w].dim == ent_q.dim);
      way_taken[w] = tag_rd_valid[w] | tag_rd_busy[w];
    end
    way_free = '0;
    for (int w = HOT_WAYS - 1; w >= 0; w--) begin
      if (!way_taken[w]) begin
        way_free = WAY_W'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ent_state_q == ENT_COMPARE) begin
      dup_q <= |(way_equal & way_taken);
      way_free_any_q <= ~&way_taken;
      way_free_q <= way_free;
      room_q <= ((FILL_W + 1)'(fill_q) + (FILL_W + 1)'(geo_even_q)) <= (FILL_W + 1)'(HOT_BEATS);
      unpin_match_q <= way_equal & tag_rd_valid;
    end
  end

  // Decide the entry. An allocation waits until the row tracker has a free
  // row slot and an idle row issuer.
  assign act_want_alloc = (kind == HOT_JOB_PIN) & (ent_q.err == ERR_NONE) & ~dup_q &
      way_free_any_q & room_q;
  assign act_stall = act_want_alloc & ~row_ready;
  assign act_done = (ent_state_q == ENT_ACT) & ~act_stall;
  assign act_alloc = act_done & act_want_alloc;

  always_comb begin
    if (ent_q.err != ERR_NONE) begin
      act_code = CQ_ERR_W'(ent_q.err);
    end else if ((kind == HOT_JOB_PIN) && !dup_q && !(way_free_any_q && room_q)) begin
      act_code = CQ_ERR_HOT_FULL;
    end else begin
      act_code = '0;
    end
  end

  assign result_valid = act_done;
  assign result_code = act_code;
  assign result_position = ent_position_q;

  // Write the tag and claim the way from registers, because the tag RAM takes
  // its pins at the falling edge behind the parity tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_en_q <= 1'b0;
    end else begin
      tag_wr_en_q <= act_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (act_alloc) begin
      tag_wr_set_q        <= ent_set_q;
      tag_wr_way_q        <= way_free_q;
      tag_wr_tag_q.addr   <= ent_q.addr;
      tag_wr_tag_q.fmt    <= ent_q.fmt;
      tag_wr_tag_q.dim    <= ent_q.dim;
      tag_wr_tag_q.beat   <= fill_q[HOT_BEAT_W-1:0];
      tag_wr_tag_q.parity <= 1'b0;
    end
  end

  assign tag_wr_en  = tag_wr_en_q;
  assign tag_wr_set = tag_wr_set_q;
  assign tag_wr_way = tag_wr_way_q;
  assign tag_wr_tag = tag_wr_tag_q;
  assign alloc_en   = tag_wr_en_q;
  assign alloc_set  = tag_wr_set_q;
  assign alloc_way  = tag_wr_way_q;

  // Clear matching ways of an unpin entry
  assign unpin_en   = act_done & (kind == HOT_JOB_UNPIN) & (ent_q.err == ERR_NONE);
  assign unpin_set  = ent_set_q;
  assign unpin_ways = unpin_match_q;

  // Advance the fill pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (clear) begin
      fill_q <= '0;
    end else if (act_alloc) begin
      fill_q <= fill_q + FILL_W'(geo_even_q);
    end
  end

  assign fill             = fill_q;

  // Hand the row to the row tracker
  assign row_alloc        = act_alloc;
  assign row_set          = ent_set_q;
  assign row_way          = way_free_q;
  assign row_position     = ent_position_q;
  assign row_first        = fill_q[HOT_BEAT_W-1:0];
  assign row_beats        = geo_beats_q;
  assign row_even_beats   = geo_even_q;
  assign row_reads        = geo_reads_q;
  assign row_line         = ent_q.addr[HOT_TAG_ADDR_W-1:2];
  assign row_quantized    = fmt_quantized(ent_q.fmt);
  assign row_trailer_beat = geo_trailer_beat_q;
  assign row_trailer_word = geo_trailer_word_q;

endmodule
