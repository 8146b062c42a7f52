// Hot-row cache tag store checks

module fml_hot_chk
  import fsh_pkg::*;
#(
    parameter  int HOT_SETS  = 4,
    parameter  int HOT_WAYS  = 2,
    parameter  int HOT_BEATS = 16,
    localparam int SET_W     = $clog2(HOT_SETS),
    localparam int WAY_W     = $clog2(HOT_WAYS)
) (
    input logic clk,
    input logic rst_n,

    // Looked-up requests leaving the cache
    input logic    hot_issue_row_valid,
    input hotreq_t hot_issue_row,

    // Tag store updates
    input logic                   tag_wr_en,
    input logic     [SET_W-1:0]   tag_wr_set,
    input logic     [WAY_W-1:0]   tag_wr_way,
    input hot_tag_t               tag_wr_tag,
    input logic                   alloc_en,
    input logic     [SET_W-1:0]   alloc_set,
    input logic     [WAY_W-1:0]   alloc_way,
    input logic                   done_en,
    input logic                   done_ok,
    input logic     [SET_W-1:0]   done_set,
    input logic     [WAY_W-1:0]   done_way,
    input logic                   unpin_en,
    input logic     [SET_W-1:0]   unpin_set,
    input logic     [HOT_WAYS-1:0] unpin_ways,
    input logic                   clear_all,
    input logic                   inject_arm,
    input hot_inject_t            inject,

    // Valid and busy bits of the tag store
    input logic [HOT_SETS-1:0][HOT_WAYS-1:0] tags_valid,
    input logic [HOT_SETS-1:0][HOT_WAYS-1:0] tags_busy,

    // Data-store writes
    input logic                  data_wr_en,
    input logic [HOT_BEAT_W-1:0] data_wr_beat
);

  typedef struct packed {
    logic [HOT_TAG_ADDR_W-1:0] addr;
    fmt_e                      fmt;
    logic [DIM_W-1:0]          dim;
  } row_key_t;

  // Set of a row, every address bit folded onto bit i mod s
  function automatic logic [SET_W-1:0] set_of(logic [HOT_TAG_ADDR_W-1:0] addr);
    set_of = '0;
    for (int i = 0; i < HOT_TAG_ADDR_W; i++) begin
      set_of[i%SET_W] ^= addr[i];
    end
  endfunction

  // Beats a row occupies, from the row sizes of the interface, rounded up to even
  function automatic int row_span(row_key_t key);
    int elements;
    int size;
    int beats;
    elements = (int'(key.dim) + 1) * 16;
    case (key.fmt)
      FMT_FP32: size = 4 * elements;
      FMT_FP16, FMT_BF16: size = 2 * elements;
      FMT_INT8: size = elements + 8;
      FMT_INT4: size = elements / 2 + 8;
      default: size = elements;
    endcase
    beats = (int'(key.addr[1:0]) * 16 + size + 63) / 64;
    return beats + beats % 2;
  endfunction

  // Entries as written and made valid

  row_key_t [HOT_SETS-1:0][HOT_WAYS-1:0] key_q;
  logic [HOT_SETS-1:0][HOT_WAYS-1:0][HOT_BEAT_W-1:0] first_q;
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] valid_q;
  logic [HOT_BEATS-1:0] frozen_q;
  row_key_t done_key;
  int done_first;
  int done_span;

  // Mark an entry written with an injected flip, because the fill engine
  // compares entries without parity and may then pin its row again
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] flipped_q;
  logic tag_wr_flip;

  assign tag_wr_flip = inject_arm && inject.target == HOT_INJ_TAG &&
      (int'(inject.bit0) < $bits(hot_tag_t) || (inject.two && int'(inject.bit1) < $bits(hot_tag_t)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flipped_q <= '0;
    end else if (tag_wr_en) begin
      flipped_q[tag_wr_set][tag_wr_way] <= tag_wr_flip;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_wr_en) begin
      key_q[tag_wr_set][tag_wr_way]   <= '{addr: tag_wr_tag.addr, fmt: tag_wr_tag.fmt, dim: tag_wr_tag.dim};
      first_q[tag_wr_set][tag_wr_way] <= tag_wr_tag.beat;
    end
  end

  assign done_key   = key_q[done_set][done_way];
  assign done_first = int'(first_q[done_set][done_way]);
  assign done_span  = row_span(done_key);

  // Keep the beats of every entry made valid until the next unpin-all,
  // because unpinned rows do not give their beats back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      frozen_q <= '0;
    end else if (clear_all) begin
      valid_q  <= '0;
      frozen_q <= '0;
    end else begin
      for (int set = 0; set < HOT_SETS; set++) begin
        for (int way = 0; way < HOT_WAYS; way++) begin
          if (done_en && done_ok && done_set == SET_W'(set) && done_way == WAY_W'(way)) begin
            valid_q[set][way] <= 1'b1;
          end
          if (unpin_en && unpin_set == SET_W'(set) && unpin_ways[way]) begin
            valid_q[set][way] <= 1'b0;
          end
        end
      end
      if (done_en && done_ok) begin
        for (int beat = 0; beat < HOT_BEATS; beat++) begin
          if (beat >= done_first && beat < done_first + done_span) begin
            frozen_q[beat] <= 1'b1;
          end
        end
      end
    end
  end

  // Compare each request leaving the cache with the entries of its set. A
  // valid entry that took a flip may hold any row.

  row_key_t out_key;
  logic [SET_W-1:0] out_set;
  logic out_looked;
  logic [HOT_WAYS-1:0] out_equal;
  logic [HOT_WAYS-1:0] out_beat;
  logic [HOT_WAYS-1:0] out_flipped;
  logic hit_ok;
  logic one_way_ok;
  logic write_ok;

  always_comb begin
    out_key = '{
        addr: hot_issue_row.req.addr[ADDR_W-1:4],
        fmt: hot_issue_row.req.fmt,
        dim: hot_issue_row.req.dim
    };
    out_set = set_of(out_key.addr);
    out_looked = hot_issue_row_valid && hot_issue_row.req.hot_lookup && !hot_issue_row.req.poison;
    for (int way = 0; way < HOT_WAYS; way++) begin
      out_equal[way] = valid_q[out_set][way] && !flipped_q[out_set][way] &&
          key_q[out_set][way] == out_key;
      out_beat[way] = first_q[out_set][way] == hot_issue_row.beat;
    end
    out_flipped = valid_q[out_set] & flipped_q[out_set];
    hit_ok = !(hot_issue_row_valid && hot_issue_row.hit) ||
        (out_looked && (|(out_equal & out_beat) || out_flipped != '0));
    one_way_ok = !out_looked || (out_equal & (out_equal - 1'b1)) == '0;
    write_ok = !data_wr_en || (int'(data_wr_beat) < HOT_BEATS && !frozen_q[data_wr_beat]);
  end

  // Allocate only a free way, together with its entry, and never a second
  // entry of a row in a set. Complete only a way being filled.
  row_key_t alloc_key;
  logic [HOT_WAYS-1:0] alloc_taken;
  logic [HOT_WAYS-1:0] alloc_twin;
  logic alloc_ok;
  logic done_ok_busy;

  always_comb begin
    alloc_key = '{addr: tag_wr_tag.addr, fmt: tag_wr_tag.fmt, dim: tag_wr_tag.dim};
    alloc_taken = tags_valid[alloc_set] | tags_busy[alloc_set];
    for (int way = 0; way < HOT_WAYS; way++) begin
      alloc_twin[way] = alloc_taken[way] && !flipped_q[alloc_set][way] &&
          key_q[alloc_set][way] == alloc_key;
    end
    alloc_ok = tag_wr_en == alloc_en && (!alloc_en || (tag_wr_set == alloc_set &&
        tag_wr_way == alloc_way && !alloc_taken[alloc_way] && alloc_twin == '0));
    done_ok_busy = !done_en || tags_busy[done_set][done_way];
  end

  always_comb begin : immediate
    if (rst_n) begin
      a_hot_hit : assert (hit_ok);
      a_hot_one_way : assert (one_way_ok);
      a_hot_write_free : assert (write_ok);
      a_hot_alloc_free : assert (alloc_ok);
      a_hot_done_busy : assert (done_ok_busy);
    end
  end

`ifndef FORMAL
  // Same properties in concurrent form for simulation
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_hot_hit :
  assert property (hit_ok)
  else $error("fml_hot_chk: hit on beat %0d without a valid entry of that row", hot_issue_row.beat);

  a_hot_one_way :
  assert property (one_way_ok)
  else $error("fml_hot_chk: ways %b of set %0d hold the looked-up row", out_equal, out_set);

  a_hot_write_free :
  assert property (write_ok)
  else $error("fml_hot_chk: data write into beat %0d of an entry made valid", data_wr_beat);

  a_hot_alloc_free :
  assert property (alloc_ok)
  else $error("fml_hot_chk: allocation of set %0d way %0d, taken or a second entry", alloc_set, alloc_way);

  a_hot_done_busy :
  assert property (done_ok_busy)
  else $error("fml_hot_chk: completion of set %0d way %0d, not being filled", done_set, done_way);
`endif

endmodule
