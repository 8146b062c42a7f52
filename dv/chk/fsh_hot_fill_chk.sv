// Hot-row cache fill engine checker

module fsh_hot_fill_chk
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
#(
    parameter int HOT_SETS = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS = DEFAULT_HOT_WAYS,
    parameter int HOT_BEATS = DEFAULT_HOT_BEATS,
    parameter int SET_W = 8,
    parameter int WAY_W = 2,
    localparam int SLOT_BITS = SET_W + WAY_W + SAMPLE_W + HOT_BEAT_W + 2 * ROW_CNT_W + 1 +
        TRAILER_WORD_W
) (
    input logic clk,
    input logic rst_n,

    // Job and control-read ports
    input logic                   job_valid,
    input logic                   job_ready,
    input logic                   active,
    input logic                   end_valid,
    input logic                   creq_valid,
    input logic                   creq_ready,
    input creq_t                  creq,
    input logic                   resp_take,
    input logic  [CTRL_TAG_W-1:0] resp_tag,
    input logic                   resp_last,

    // Tag and data store ports
    input logic                  tag_rd_en,
    input logic                  tag_wr_en,
    input logic                  side_wr_en,
    input logic                  alloc_en,
    input logic                  unpin_en,
    input logic                  clear_all,
    input logic                  data_wr_en,
    input logic [HOT_BEAT_W-1:0] data_wr_beat,
    input logic [  HOT_BEAT_W:0] fill,

    // Valid and busy bits of the tag store
    input logic [HOT_SETS-1:0][HOT_WAYS-1:0] tags_valid,
    input logic [HOT_SETS-1:0][HOT_WAYS-1:0] tags_busy,

    // Job state and control-read tags
    input hot_job_e                       kind,
    input logic                           end_pending,
    input logic                           clear_pending,
    input logic       [     SAMPLE_W-1:0] count,
    input logic       [     SAMPLE_W-1:0] list_position,
    input logic                           list_done,
    input logic       [2**CTRL_TAG_W-1:0] tag_busy,
    input tag_entry_t [2**CTRL_TAG_W-1:0] tag_table,

    // Entry pipeline
    input logic        [          1:0] entry_state,
    input list_entry_t                 entry,
    input logic        [    SET_W-1:0] entry_set,
    input logic        [ROW_CNT_W-1:0] entry_beats,
    input logic        [ROW_CNT_W-1:0] entry_even_beats,
    input logic        [          1:0] entry_reads,
    input logic                        entry_dup,
    input logic                        entry_way_free_any,
    input logic        [    WAY_W-1:0] entry_way_free,
    input logic                        entry_room,
    input hot_tag_t    [ HOT_WAYS-1:0] entry_rd_tag,
    input logic        [ HOT_WAYS-1:0] entry_rd_valid,
    input logic        [ HOT_WAYS-1:0] entry_rd_busy,
    input logic        [    SET_W-1:0] tag_wr_set,
    input logic        [    WAY_W-1:0] tag_wr_way,
    input hot_tag_t                    tag_wr_tag,

    // Row tracker
    input logic [ ROW_SLOTS-1:0][SLOT_BITS-1:0] slot_bits,
    input logic [ ROW_SLOTS-1:0][          1:0] slot_reads,
    input logic [ ROW_SLOTS-1:0]                slot_pad,
    input logic [ ROW_SLOTS-1:0]                slot_done,
    input logic [ ROW_SLOTS-1:0]                slot_idle,
    input logic                                 report_any,
    input logic [    SLOT_W-1:0]                report_slot,
    input logic                                 row_valid,
    input logic [    LINE_W-1:0]                row_line,
    input logic [ ROW_CNT_W-1:0]                row_left,
    input logic [    SLOT_W-1:0]                row_slot,
    input logic [HOT_BEAT_W-1:0]                row_beat,
    input logic [ ROW_CNT_W-1:0]                row_index,
    input logic                                 beat_valid,
    input logic                                 beat_row,
    input logic [    SLOT_W-1:0]                beat_slot,
    input logic                                 beat_last,
    input logic [    SLOT_W-1:0]                data_wr_slot,
    input logic                                 done_valid,
    input logic [     SET_W-1:0]                done_set,
    input logic [     WAY_W-1:0]                done_way
);

  localparam int TAGS = 2 ** CTRL_TAG_W;
  localparam int BEAT_FIELD_W = HOT_BEAT_W + 1;

  localparam logic [1:0] ENTRY_IDLE = 2'd0;
  localparam logic [1:0] ENTRY_READ = 2'd1;
  localparam logic [1:0] ENTRY_COMPARE = 2'd2;
  localparam logic [1:0] ENTRY_ACT = 2'd3;

  // Row slot as the row tracker holds it, field for field
  typedef struct packed {
    logic [SET_W-1:0]          set;
    logic [WAY_W-1:0]          way;
    logic [SAMPLE_W-1:0]       position;
    logic [HOT_BEAT_W-1:0]     first;
    logic [ROW_CNT_W-1:0]      beats;
    logic                      quantized;
    logic [ROW_CNT_W-1:0]      trailer_beat;
    logic [TRAILER_WORD_W-1:0] trailer_word;
  } slot_t;

  slot_t [ROW_SLOTS-1:0] slots;

  assign slots = slot_bits;

  // Beats of a row from the row sizes of the interface, offset by its 16-byte start
  function automatic logic [ROW_CNT_W-1:0] row_beats(list_entry_t row);
    logic [11:0] elements;
    logic [11:0] size;
    elements = (12'(row.dim) + 12'd1) * 12'd16;
    case (row.fmt)
      FMT_FP32: size = elements * 12'd4;
      FMT_FP16, FMT_BF16: size = elements * 12'd2;
      FMT_INT8: size = elements + 12'd8;
      FMT_INT4: size = elements / 12'd2 + 12'd8;
      default: size = elements;
    endcase
    return ROW_CNT_W'((12'(row.addr[1:0]) * 12'd16 + size + 12'd63) / 12'd64);
  endfunction

  // First read of a run of beats, at most 16 and never across 4 KB
  function automatic logic [ROW_CNT_W-1:0] burst_of(logic [ROW_CNT_W-1:0] left,
                                                    logic [LINE_W-1:0] line);
    logic [PAGE_LINE_W:0] room;
    room = (PAGE_LINE_W + 1)'(PAGE_LINES) - (PAGE_LINE_W + 1)'(line[PAGE_LINE_W-1:0]);
    burst_of = left;
    if (burst_of > ROW_CNT_W'(CTRL_MAX_BEATS)) burst_of = ROW_CNT_W'(CTRL_MAX_BEATS);
    if (BEAT_FIELD_W'(burst_of) > BEAT_FIELD_W'(room)) burst_of = ROW_CNT_W'(room);
  endfunction

  // Reads left for a run of beats, which never needs more than two
  function automatic logic [1:0] reads_of(logic [ROW_CNT_W-1:0] left, logic [LINE_W-1:0] line);
    if (left == '0) return 2'd0;
    return (left > burst_of(left, line)) ? 2'd2 : 2'd1;
  endfunction

  // Track outstanding tags and their beats from the interface alone
  logic [TAGS-1:0] outstanding_q;
  logic [TAGS-1:0][AXI_LEN_W:0] remaining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      remaining_q   <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (creq_valid && creq_ready && (creq.tag == CTRL_TAG_W'(t))) begin
          outstanding_q[t] <= 1'b1;
          remaining_q[t]   <= (AXI_LEN_W + 1)'(creq.len) + (AXI_LEN_W + 1)'(1);
        end else if (resp_take && (resp_tag == CTRL_TAG_W'(t))) begin
          remaining_q[t] <= remaining_q[t] - (AXI_LEN_W + 1)'(1);
          if (resp_last) begin
            outstanding_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  // Keep the beats of the row being reported
  logic [HOT_BEAT_W-1:0] done_first_q;
  logic [ ROW_CNT_W-1:0] done_beats_q;

  always_ff @(posedge clk) begin
    if (report_any) begin
      done_first_q <= slots[report_slot].first;
      done_beats_q <= slots[report_slot].beats;
    end
  end

  // Keep the beats of every row completed since the last unpin-all
  logic [HOT_BEATS-1:0] beat_done_q;
  logic [HOT_BEATS-1:0] done_mask;

  assign done_mask = ((HOT_BEATS'(1) << done_beats_q) - HOT_BEATS'(1)) << done_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_done_q <= '0;
    end else if (clear_all) begin
      beat_done_q <= '0;
    end else if (done_valid) begin
      beat_done_q <= beat_done_q | done_mask;
    end
  end

  // Slot and tag views

  logic [ROW_SLOTS-1:0] slot_live;
  logic [ROW_SLOTS-1:0][BEAT_FIELD_W-1:0] slot_end;
  logic [ROW_SLOTS-1:0] slot_pending;
  logic [TAGS-1:0][AXI_LEN_W:0] tag_left;
  logic [1:0] row_reads;
  logic [HOT_WAYS-1:0] entry_taken;
  logic [HOT_WAYS-1:0] entry_equal;
  logic [ROW_CNT_W-1:0] entry_size;

  always_comb begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      slot_live[s] = !slot_idle[s];
      slot_end[s] = BEAT_FIELD_W'(slots[s].first) + BEAT_FIELD_W'(slots[s].beats);
      slot_pending[s] = tag_wr_en && slots[s].set == tag_wr_set && slots[s].way == tag_wr_way;
    end
    for (int t = 0; t < TAGS; t++) begin
      tag_left[t] = outstanding_q[t] ? remaining_q[t] : (AXI_LEN_W + 1)'(creq.len) + (AXI_LEN_W + 1)'(1);
    end
    row_reads   = row_valid ? reads_of(row_left, row_line) : 2'd0;
    entry_taken = tags_valid[entry_set] | tags_busy[entry_set];
    for (int way = 0; way < HOT_WAYS; way++) begin
      entry_equal[way] = entry_rd_tag[way].addr == entry.addr && entry_rd_tag[way].fmt == entry.fmt &&
          entry_rd_tag[way].dim == entry.dim;
    end
  end

  // Invariants

  logic fill_idle;
  logic job_ok;
  logic tags_ok;
  logic [TAGS-1:0] tag_range_ok;
  logic [ROW_SLOTS-1:0] slot_reads_ok;
  logic [ROW_SLOTS-1:0] slot_shape_ok;
  logic [ROW_SLOTS-1:0] slot_apart_ok;
  logic [ROW_SLOTS-1:0] slot_busy_ok;
  logic [ROW_SLOTS-1:0] slot_done_ok;
  logic row_ok;
  logic row_pending_ok;
  logic data_ok;
  logic done_ok;
  logic entry_wait_ok;
  logic entry_row_ok;
  logic entry_read_ok;
  logic entry_compare_ok;

  always_comb begin
    // Nothing runs outside a job, at its end or in the cycle that clears the store
    fill_idle = entry_state == ENTRY_IDLE && !tag_wr_en && slot_live == '0 && !row_valid &&
        !beat_valid && !data_wr_en && !done_valid && !side_wr_en && tag_busy == '0 && !creq_valid;
    job_ok = (active && !end_pending && !clear_pending) || fill_idle;
    if (!active) begin
      job_ok &= list_done && !end_pending && !clear_pending;
    end
    if (end_pending) begin
      job_ok &= list_done && list_position == count;
    end

    // A tag is busy from its request to its last beat
    tags_ok = tag_busy == (outstanding_q | (creq_valid ? TAGS'(1) << creq.tag : '0)) &&
        !(creq_valid && outstanding_q[creq.tag]) &&
        (!creq_valid || creq.len < AXI_LEN_W'(CTRL_MAX_BEATS));
    for (int t = 0; t < TAGS; t++) begin
      if (outstanding_q[t]) begin
        tags_ok &= remaining_q[t] != '0 && int'(remaining_q[t]) <= CTRL_MAX_BEATS;
      end
    end

    // Every beat of a row read lands in its slot's beats
    for (int t = 0; t < TAGS; t++) begin
      tag_range_ok[t] = !(tag_busy[t] && tag_table[t].row) ||
          (slot_live[tag_table[t].slot] && tag_table[t].beat >= slots[tag_table[t].slot].first &&
           BEAT_FIELD_W'(tag_table[t].beat) + BEAT_FIELD_W'(tag_left[t]) <=
           slot_end[tag_table[t].slot]);
    end

    // A slot counts its reads not yet returned
    for (int s = 0; s < ROW_SLOTS; s++) begin
      logic [5:0] expected;
      expected = '0;
      for (int t = 0; t < TAGS; t++) begin
        expected += 6'(tag_busy[t] && tag_table[t].row && tag_table[t].slot == SLOT_W'(s));
      end
      expected += 6'(beat_valid && beat_row && beat_last && beat_slot == SLOT_W'(s));
      expected += (row_valid && row_slot == SLOT_W'(s)) ? 6'(row_reads) : '0;
      slot_reads_ok[s] = 6'(slot_reads[s]) == expected;
      slot_done_ok[s]  = !slot_live[s] || (slot_done[s] == (slot_reads[s] == '0));
    end

    // Live slots hold even runs below the fill pointer, apart from each other
    for (int s = 0; s < ROW_SLOTS; s++) begin
      slot_shape_ok[s] = !slot_live[s] || (!slots[s].beats[0] && slots[s].beats != '0 &&
                                           slot_end[s] <= fill);
      slot_apart_ok[s] = 1'b1;
      for (int other = 0; other < ROW_SLOTS; other++) begin
        if (other != s && slot_live[s] && slot_live[other]) begin
          slot_apart_ok[s] &= {slots[s].set, slots[s].way} != {slots[other].set, slots[other].way} &&
              (slot_end[s] <= BEAT_FIELD_W'(slots[other].first) ||
               slot_end[other] <= BEAT_FIELD_W'(slots[s].first));
        end
      end
      slot_busy_ok[s] = !slot_live[s] || tags_busy[slots[s].set][slots[s].way] || slot_pending[s];
    end

    // The row issuer works inside its slot, and the second read is the last
    row_ok = !row_valid || (slot_live[row_slot] && row_left != '0 && row_beat >= slots[row_slot].first &&
                            BEAT_FIELD_W'(row_beat) + BEAT_FIELD_W'(row_left) <= slot_end[row_slot] &&
                            int'(row_left) <= CTRL_MAX_BEATS + 1 &&
                            (row_index == '0 || reads_of(row_left, row_line) == 2'd1));

    // A tag write in flight belongs to the row just taken
    row_pending_ok = !tag_wr_en || (row_valid && row_index == '0 && slot_live[row_slot] &&
                                    slots[row_slot].set == tag_wr_set &&
                                    slots[row_slot].way == tag_wr_way &&
                                    slots[row_slot].first == tag_wr_tag.beat);

    // Data writes stay inside a live slot
    data_ok = !data_wr_en || (slot_live[data_wr_slot] && data_wr_beat >= slots[data_wr_slot].first &&
                              BEAT_FIELD_W'(data_wr_beat) < slot_end[data_wr_slot]);

    // A completion names a busy way that no live slot holds, and beats apart from theirs
    done_ok = !done_valid || (tags_busy[done_set][done_way] &&
                              BEAT_FIELD_W'(done_first_q) + BEAT_FIELD_W'(done_beats_q) <= fill);
    for (int s = 0; s < ROW_SLOTS; s++) begin
      if (done_valid && slot_live[s]) begin
        done_ok &= {slots[s].set, slots[s].way} != {done_set, done_way} &&
            (slot_end[s] <= BEAT_FIELD_W'(done_first_q) ||
             BEAT_FIELD_W'(done_first_q) + BEAT_FIELD_W'(done_beats_q) <= BEAT_FIELD_W'(slots[s].first));
      end
    end
    done_ok &= (beat_done_q >> fill) == '0;
    for (int s = 0; s < ROW_SLOTS; s++) begin
      done_ok &= !slot_live[s] ||
          ((beat_done_q >> slots[s].first) & ((HOT_BEATS'(1) << slots[s].beats) - HOT_BEATS'(1))) == '0;
    end

    // An entry reads its set only after the previous entry's tag write
    entry_wait_ok = !tag_wr_en || entry_state == ENTRY_IDLE || entry_state == ENTRY_READ;

    // The row sizes of a checked entry
    entry_size = row_beats(entry);
    entry_row_ok = 1'b1;
    if (entry_state != ENTRY_IDLE && entry.err == ERR_NONE) begin
      entry_row_ok = entry_set == SET_W'(hot_set_fold(entry.addr, SET_W));
    end
    if (entry_state[1] && entry.err == ERR_NONE) begin
      entry_row_ok &= entry_beats == entry_size &&
          entry_even_beats == entry_size + ROW_CNT_W'(entry_size[0]) &&
          entry_reads == reads_of(entry_size, entry.addr[HOT_TAG_ADDR_W-1:2]);
    end

    // The set read holds the ways taken now, and nothing changes them until the entry acts
    entry_read_ok = 1'b1;
    entry_compare_ok = 1'b1;
    if (kind == HOT_JOB_PIN && entry.err == ERR_NONE) begin
      if (entry_state == ENTRY_COMPARE) begin
        entry_read_ok = (entry_rd_valid | entry_rd_busy) == entry_taken;
      end
      if (entry_state == ENTRY_ACT) begin
        entry_compare_ok = entry_dup == |(entry_equal & entry_taken) &&
            entry_way_free_any == !(&entry_taken) &&
            (!entry_way_free_any || !entry_taken[entry_way_free]) &&
            entry_room == (int'(fill) + int'(entry_even_beats) <= HOT_BEATS);
      end
    end
  end

`ifdef FORMAL
  // Immediate forms for the proof, which holds reset only in its first cycle
  always_comb begin : immediate
    if (rst_n) begin
      a_fill_job : assert (job_ok);
      a_fill_tags : assert (tags_ok);
      a_fill_tag_range : assert (&tag_range_ok);
      a_fill_slot_reads : assert (&slot_reads_ok);
      a_fill_slot_done : assert (&slot_done_ok);
      a_fill_slot_shape : assert (&slot_shape_ok);
      a_fill_slot_apart : assert (&slot_apart_ok);
      a_fill_slot_busy : assert (&slot_busy_ok);
      a_fill_row : assert (row_ok);
      a_fill_row_pending : assert (row_pending_ok);
      a_fill_data : assert (data_ok);
      a_fill_done : assert (done_ok);
      a_fill_entry_wait : assert (entry_wait_ok);
      a_fill_entry_row : assert (entry_row_ok);
      a_fill_entry_read : assert (entry_read_ok);
      a_fill_entry_compare : assert (entry_compare_ok);
      a_fill_max : assert (int'(fill) <= HOT_BEATS && !fill[0]);
    end
  end
`else
  // Same invariants in concurrent form for simulation, from the first reset on
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_fill_job :
  assert property (job_ok)
  else $error("fsh_hot_fill_chk: work outside a job or at its end");

  a_fill_tags :
  assert property (tags_ok)
  else $error("fsh_hot_fill_chk: busy tags %b, outstanding %b", tag_busy, outstanding_q);

  a_fill_tag_range :
  assert property (&tag_range_ok)
  else $error("fsh_hot_fill_chk: row read of tags %b runs outside its slot", ~tag_range_ok);

  a_fill_slot_reads :
  assert property (&slot_reads_ok)
  else $error("fsh_hot_fill_chk: slots %b count other reads than outstanding", ~slot_reads_ok);

  a_fill_slot_done :
  assert property (&slot_done_ok)
  else $error("fsh_hot_fill_chk: slots %b done with reads left", ~slot_done_ok);

  a_fill_slot_shape :
  assert property (&slot_shape_ok)
  else $error("fsh_hot_fill_chk: slots %b odd, empty or past fill %0d", ~slot_shape_ok, fill);

  a_fill_slot_apart :
  assert property (&slot_apart_ok)
  else $error("fsh_hot_fill_chk: slots %b share a way or beats", ~slot_apart_ok);

  a_fill_slot_busy :
  assert property (&slot_busy_ok)
  else $error("fsh_hot_fill_chk: slots %b fill a way that is not busy", ~slot_busy_ok);

  a_fill_row :
  assert property (row_ok)
  else
    $error(
        "fsh_hot_fill_chk: row issuer at beat %0d with %0d left outside slot %0d",
        row_beat,
        row_left,
        row_slot
    );

  a_fill_row_pending :
  assert property (row_pending_ok)
  else
    $error(
        "fsh_hot_fill_chk: tag write of set %0d way %0d without its row", tag_wr_set, tag_wr_way
    );

  a_fill_data :
  assert property (data_ok)
  else
    $error("fsh_hot_fill_chk: beat %0d written outside live slot %0d", data_wr_beat, data_wr_slot);

  a_fill_done :
  assert property (done_ok)
  else
    $error(
        "fsh_hot_fill_chk: completion of set %0d way %0d clashes with a live slot",
        done_set,
        done_way
    );

  a_fill_entry_wait :
  assert property (entry_wait_ok)
  else $error("fsh_hot_fill_chk: tag write while an entry compares");

  a_fill_entry_row :
  assert property (entry_row_ok)
  else $error("fsh_hot_fill_chk: entry of %0d beats sized as %0d", entry_size, entry_beats);

  a_fill_entry_read :
  assert property (entry_read_ok)
  else $error("fsh_hot_fill_chk: set read of set %0d holds stale ways", entry_set);

  a_fill_entry_compare :
  assert property (entry_compare_ok)
  else $error("fsh_hot_fill_chk: decision of set %0d differs from its ways", entry_set);

  a_fill_max :
  assert property (int'(fill) <= HOT_BEATS && !fill[0])
  else $error("fsh_hot_fill_chk: fill %0d odd or past %0d beats", fill, HOT_BEATS);

  // Control reads
  a_tag_reissued :
  assert property (creq_valid && creq_ready |-> !outstanding_q[creq.tag])
  else $error("fsh_hot_fill_chk: tag %0d issued while outstanding", creq.tag);

  a_resp_outstanding :
  assert property (resp_take |-> outstanding_q[resp_tag] &&
      (resp_last == (remaining_q[resp_tag] == (AXI_LEN_W + 1)'(1))))
  else
    $error("fsh_hot_fill_chk: beat for tag %0d not outstanding or of the wrong length", resp_tag);

  a_creq_stable :
  assert property (creq_valid && !creq_ready |=> creq_valid && $stable(creq))
  else $error("fsh_hot_fill_chk: control read changed before it was taken");

  a_creq_shape :
  assert property (creq_valid |-> (creq.len < AXI_LEN_W'(CTRL_MAX_BEATS)) &&
      (creq.addr[BEAT_OFFSET_W-1:0] == '0) &&
      (int'(creq.addr[BEAT_OFFSET_W+:PAGE_LINE_W]) + int'(creq.len) < PAGE_LINES))
  else $error("fsh_hot_fill_chk: control read at %h of %0d beats", creq.addr, creq.len + 1);

  // Job boundaries
  a_job_while_idle :
  assert property (job_valid && job_ready |-> !active)
  else $error("fsh_hot_fill_chk: job accepted while one runs");

  a_end_drained :
  assert property (end_valid |-> active && (outstanding_q == '0))
  else $error("fsh_hot_fill_chk: job ended with reads %b outstanding", outstanding_q);

  a_updates_active :
  assert property (tag_rd_en || tag_wr_en || side_wr_en || alloc_en || unpin_en || clear_all ||
                   data_wr_en |-> active)
  else $error("fsh_hot_fill_chk: cache update outside a job");

  // Single-port tag and side RAMs
  a_tag_read_alone :
  assert property (tag_rd_en |-> !tag_wr_en && !side_wr_en)
  else $error("fsh_hot_fill_chk: tag read in a cycle with a tag or side write");

  // Data writes stay below the fill pointer
  a_data_below_fill :
  assert property (data_wr_en |-> int'(data_wr_beat) < int'(fill))
  else $error("fsh_hot_fill_chk: beat %0d written at or past fill %0d", data_wr_beat, fill);
`endif

endmodule

// Bound in the cache, so that the checker sees the tag store's valid and busy bits
bind fsh_hot fsh_hot_fill_chk #(
    .HOT_SETS (HOT_SETS),
    .HOT_WAYS (HOT_WAYS),
    .HOT_BEATS(HOT_BEATS),
    .SET_W    (SET_W),
    .WAY_W    (WAY_W)
) u_fsh_hot_fill_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (cmd_hot_job_valid),
    .job_ready         (hot_cmd_job_ready),
    .active            (fill_active),
    .end_valid         (hot_cmd_end_valid),
    .creq_valid        (hot_cmd_creq_valid),
    .creq_ready        (cmd_hot_creq_ready),
    .creq              (hot_cmd_creq),
    .resp_take         (u_fill.resp_take),
    .resp_tag          (rob_ctl_resp.tag),
    .resp_last         (rob_ctl_resp.last),
    .tag_rd_en         (fill_tag_rd_en),
    .tag_wr_en         (fill_tag_wr_en),
    .side_wr_en        (fill_side_wr_en),
    .alloc_en          (fill_alloc_en),
    .unpin_en          (fill_unpin_en),
    .clear_all         (fill_clear_all),
    .data_wr_en        (fill_data_wr_en),
    .data_wr_beat      (fill_data_wr_beat),
    .fill              (fill_beats),
    .tags_valid        (u_tags.valid_q),
    .tags_busy         (u_tags.busy_q),
    .kind              (u_fill.kind_q),
    .end_pending       (u_fill.end_q),
    .clear_pending     (u_fill.clear_q),
    .count             (u_fill.count_q),
    .list_position     (u_fill.list_entry_position),
    .list_done         (u_fill.list_issue_done),
    .tag_busy          (u_fill.tag_busy_q),
    .tag_table         (u_fill.tag_table_q),
    .entry_state       (u_fill.u_entry.ent_state_q),
    .entry             (u_fill.u_entry.ent_q),
    .entry_set         (u_fill.u_entry.ent_set_q),
    .entry_beats       (u_fill.u_entry.geo_beats_q),
    .entry_even_beats  (u_fill.u_entry.geo_even_q),
    .entry_reads       (u_fill.u_entry.geo_reads_q),
    .entry_dup         (u_fill.u_entry.dup_q),
    .entry_way_free_any(u_fill.u_entry.way_free_any_q),
    .entry_way_free    (u_fill.u_entry.way_free_q),
    .entry_room        (u_fill.u_entry.room_q),
    .entry_rd_tag      (tags_rd_tag),
    .entry_rd_valid    (tags_rd_valid),
    .entry_rd_busy     (tags_rd_busy),
    .tag_wr_set        (fill_tag_wr_set),
    .tag_wr_way        (fill_tag_wr_way),
    .tag_wr_tag        (fill_tag_wr_tag),
    .slot_bits         (u_fill.u_rows.slot_q),
    .slot_reads        (u_fill.u_rows.slot_reads_q),
    .slot_pad          (u_fill.u_rows.slot_pad_q),
    .slot_done         (u_fill.u_rows.slot_done_q),
    .slot_idle         (u_fill.u_rows.slot_idle),
    .report_any        (u_fill.u_rows.report_any),
    .report_slot       (u_fill.u_rows.report_slot),
    .row_valid         (u_fill.u_rows.row_valid_q),
    .row_line          (u_fill.u_rows.row_line_q),
    .row_left          (u_fill.u_rows.row_left_q),
    .row_slot          (u_fill.u_rows.row_slot_q),
    .row_beat          (u_fill.u_rows.row_beat_q),
    .row_index         (u_fill.u_rows.row_index_q),
    .beat_valid        (u_fill.u_rows.beat_valid_q),
    .beat_row          (u_fill.u_rows.beat_row_q),
    .beat_slot         (u_fill.u_rows.beat_slot_q),
    .beat_last         (u_fill.u_rows.beat_last_q),
    .data_wr_slot      (u_fill.u_rows.data_wr_slot_q),
    .done_valid        (fill_done_en),
    .done_set          (fill_done_set),
    .done_way          (fill_done_way)
);
