// Hot-row cache checker

module fsh_hot_chk
  import fsh_pkg::*;
#(
    parameter int HOT_SETS = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS = DEFAULT_HOT_WAYS,
    parameter int HOT_BEATS = DEFAULT_HOT_BEATS,
    parameter int SET_W = 8,
    parameter int WAY_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Unit ports
    input logic                                                idx_hot_row_valid,
    input logic                                                hot_idx_row_ready,
    input rowreq_t                                             idx_hot_row,
    input logic                                                hot_issue_row_valid,
    input logic                                                issue_hot_row_ready,
    input hotreq_t                                             hot_issue_row,
    input logic        [   HOT_BANKS-1:0]                      rob_hot_rd_en,
    input logic        [   HOT_BANKS-1:0][HOT_BANK_ADDR_W-1:0] rob_hot_rd_addr,
    input logic        [   HOT_BANKS-1:0][  HOT_CODEWORDS-1:0] rob_hot_rd_check,
    input logic        [   HOT_BANKS-1:0][     AXI_DATA_W-1:0] hot_rob_rd_data,
    input logic        [   HOT_BANKS-1:0]                      hot_rob_rd_ue,
    input logic                                                grad_hot_upd_valid,
    input gwbeat_t                                             grad_hot_upd,
    input logic        [HOT_COUNTERS-1:0][  HOT_COUNTER_W-1:0] hot_cmd_count,
    input logic        [HOT_COUNTERS-1:0]                      cmd_hot_count_clear,
    input logic                                                cmd_hot_inject_arm,
    input hot_inject_t                                         cmd_hot_inject,
    input logic                                                hot_cmd_inject_done,

    // Tag store port and fill engine
    input logic                                       fill_active,
    input logic                                       lookup_rd_en,
    input logic                                       tags_rd_en,
    input logic                                       tag_wr_en,
    input logic     [                      SET_W-1:0] tag_wr_set,
    input logic     [                      WAY_W-1:0] tag_wr_way,
    input hot_tag_t                                   tag_wr_tag,
    input logic                                       side_wr_en,
    input logic                                       alloc_en,
    input logic     [                      SET_W-1:0] alloc_set,
    input logic     [                      WAY_W-1:0] alloc_way,
    input logic                                       done_en,
    input logic                                       done_ok,
    input logic     [                      SET_W-1:0] done_set,
    input logic     [                      WAY_W-1:0] done_way,
    input logic                                       clear_all,
    input logic                                       data_wr_en,
    input logic     [                 HOT_BEAT_W-1:0] data_wr_beat,
    input logic     [                 AXI_DATA_W-1:0] data_wr_data,
    input logic     [                   HOT_BEAT_W:0] fill_beats,
    input logic     [$clog2(HOT_SETS*HOT_WAYS+1)-1:0] entries,
    input logic                                       upd_rd_en,
    input logic                                       upd_wr_en,
    input logic     [                 HOT_BEAT_W-1:0] upd_wr_beat,
    input logic     [                 AXI_DATA_W-1:0] upd_wr_data,

    // Internals
    input logic                                lookup_compare,
    input logic [  HOT_WAYS-1:0]               lookup_way_match,
    input logic                                fifo_push_valid,
    input logic                                fifo_push_ready,
    input logic [  HOT_SETS-1:0][HOT_WAYS-1:0] tags_valid,
    input logic [  HOT_SETS-1:0][HOT_WAYS-1:0] tags_busy,
    input logic                                data_ram_wr_valid,
    input logic [HOT_BEAT_W-1:0]               data_ram_wr_beat
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes

  // The index fetch holds a refused request, so a lookup is never lost
  a_row_in_hold :
  assert property (idx_hot_row_valid && !hot_idx_row_ready |=> idx_hot_row_valid && $stable(
      idx_hot_row
  ))
  else $error("fsh_hot_chk: row request changed while refused");

  a_row_out_hold :
  assert property (hot_issue_row_valid && !issue_hot_row_ready |=> hot_issue_row_valid && $stable(
      hot_issue_row
  ))
  else $error("fsh_hot_chk: looked-up row request changed while refused");

  // The credits keep the output FIFO from overflowing
  a_fifo_credit :
  assert property (fifo_push_valid |-> fifo_push_ready)
  else $error("fsh_hot_chk: output FIFO written while full");

  // A miss or a pass-through carries no beat and no scale and bias
  a_out_hit_fields :
  assert property (hot_issue_row_valid && !hot_issue_row.hit |->
      hot_issue_row.beat == '0 && hot_issue_row.sb == '0)
  else $error("fsh_hot_chk: request without a hit carries a beat or scale and bias");

  a_out_hit_clean :
  assert property (hot_issue_row_valid && hot_issue_row.hit |->
      !hot_issue_row.req.poison && hot_issue_row.req.hot_lookup)
  else $error("fsh_hot_chk: hit on a poisoned request or one not looked up");

  // Lookup

  a_one_way :
  assert property (lookup_compare |-> $onehot0(lookup_way_match))
  else $error("fsh_hot_chk: ways %b match one lookup", lookup_way_match);

  a_no_lookup_in_fill :
  assert property (!(fill_active && lookup_rd_en))
  else $error("fsh_hot_chk: lookup while the fill engine owns the tag store");

  // Single-port RAMs

  a_tag_rw :
  assert property (!(tags_rd_en && (tag_wr_en || side_wr_en)))
  else $error("fsh_hot_chk: tag store read and written in one cycle");

  a_data_rw :
  assert property (!(data_wr_en && (|rob_hot_rd_en)))
  else $error("fsh_hot_chk: data store read and written in one cycle");

  for (genvar bank = 0; bank < HOT_BANKS; bank++) begin : g_bank_rw
    a_data_ram_rw :
    assert property (!(data_ram_wr_valid && data_ram_wr_beat[ROB_BANK_W-1:0] == ROB_BANK_W'(bank) &&
        rob_hot_rd_en[bank]))
    else $error("fsh_hot_chk: bank %0d read while its write is applied", bank);
  end : g_bank_rw

  // Write-update: only during backward jobs, never beside a lookup, a fill or a read

  a_upd_alone :
  assert property (grad_hot_upd_valid |-> !fill_active)
  else $error("fsh_hot_chk: row update while the fill engine runs");

  a_upd_tag_port :
  assert property (!(upd_rd_en && (lookup_rd_en || fill_active)))
  else $error("fsh_hot_chk: update and lookup or fill read the tag store in one cycle");

  a_upd_data_port :
  assert property (upd_wr_en |-> !data_wr_en && (rob_hot_rd_en == '0))
  else $error("fsh_hot_chk: update write beside a fill write or a data-store read");

  // Fill pointer and data writes

  a_fill_bound :
  assert property (int'(fill_beats) <= HOT_BEATS)
  else $error("fsh_hot_chk: fill pointer %0d beyond %0d beats", fill_beats, HOT_BEATS);

  a_data_wr_allocated :
  assert property (data_wr_en |-> int'(data_wr_beat) < int'(fill_beats))
  else
    $error(
        "fsh_hot_chk: data write of beat %0d above the fill pointer %0d", data_wr_beat, fill_beats
    );

  // Entries

  hot_tag_t shadow_tag[HOT_SETS][HOT_WAYS];
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] tag_written_q;
  logic [HOT_BEATS-1:0] beat_frozen_q;
  hot_tag_t done_tag;
  int done_offset;
  int done_beats;

  // Row size of the completing entry, rounded up to even beats
  always_comb begin
    done_tag = shadow_tag[done_set][done_way];
    if (tag_wr_en && tag_wr_set == done_set && tag_wr_way == done_way) begin
      done_tag = tag_wr_tag;
    end
    done_offset = int'(done_tag.addr[1:0]) * 16;
    done_beats  = (done_offset + int'(row_bytes(done_tag.fmt, done_tag.dim)) + 63) / 64;
    done_beats  = done_beats + (done_beats % 2);
  end

  always_ff @(posedge clk) begin
    if (tag_wr_en) begin
      shadow_tag[tag_wr_set][tag_wr_way] <= tag_wr_tag;
    end
  end

  // Freeze the beats of every entry made valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_written_q <= '0;
      beat_frozen_q <= '0;
    end else if (clear_all) begin
      tag_written_q <= '0;
      beat_frozen_q <= '0;
    end else begin
      if (alloc_en) begin
        tag_written_q[alloc_set][alloc_way] <= 1'b0;
      end
      if (tag_wr_en) begin
        tag_written_q[tag_wr_set][tag_wr_way] <= 1'b1;
      end
      if (done_en && done_ok) begin
        for (int beat = 0; beat < HOT_BEATS; beat++) begin
          if (beat >= int'(done_tag.beat) && beat < int'(done_tag.beat) + done_beats) begin
            beat_frozen_q[beat] <= 1'b1;
          end
        end
      end
    end
  end

  a_data_wr_frozen :
  assert property (data_wr_en && int'(data_wr_beat) < HOT_BEATS |-> !beat_frozen_q[data_wr_beat])
  else $error("fsh_hot_chk: data write into beat %0d of a valid entry", data_wr_beat);

  a_alloc_free :
  assert property (alloc_en |-> !tags_valid[alloc_set][alloc_way] && !tags_busy[alloc_set][alloc_way])
  else $error("fsh_hot_chk: allocation of set %0d way %0d, which is taken", alloc_set, alloc_way);

  a_done_busy :
  assert property (done_en |-> tags_busy[done_set][done_way])
  else
    $error(
        "fsh_hot_chk: completion of set %0d way %0d, which is not being filled", done_set, done_way
    );

  a_done_tagged :
  assert property (done_en && done_ok |-> tag_written_q[done_set][done_way] ||
      (tag_wr_en && tag_wr_set == done_set && tag_wr_way == done_way))
  else
    $error(
        "fsh_hot_chk: set %0d way %0d made valid before its entry was written", done_set, done_way
    );

  a_done_in_store :
  assert property (done_en && done_ok |-> int'(done_tag.beat) + done_beats <= HOT_BEATS)
  else $error("fsh_hot_chk: entry at beat %0d runs past the data store", done_tag.beat);

  // Hits

  logic [HOT_SETS-1:0][HOT_WAYS-1:0] tag_flipped_q;
  logic [SET_W-1:0] hit_set;
  logic [HOT_WAYS-1:0] hit_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_flipped_q <= '0;
    end else if (tag_wr_en) begin
      tag_flipped_q[tag_wr_set][tag_wr_way] <= hot_cmd_inject_done &&
          cmd_hot_inject.target == HOT_INJ_TAG;
    end
  end

  // Skip ways whose entry took an injected flip, because two flipped bits
  // pass the parity check and the entry then holds another row
  always_comb begin
    hit_set = SET_W'(hot_set_fold(hot_issue_row.req.addr[ADDR_W-1:4], SET_W));
    for (int way = 0; way < HOT_WAYS; way++) begin
      hit_entry[way] = tags_valid[hit_set][way] && (tag_flipped_q[hit_set][way] ||
          (shadow_tag[hit_set][way].addr == hot_issue_row.req.addr[ADDR_W-1:4] &&
           shadow_tag[hit_set][way].fmt == hot_issue_row.req.fmt &&
           shadow_tag[hit_set][way].dim == hot_issue_row.req.dim &&
           shadow_tag[hit_set][way].beat == hot_issue_row.beat));
    end
  end

  a_hit_entry :
  assert property (hot_issue_row_valid && hot_issue_row.hit |-> |hit_entry)
  else
    $error(
        "fsh_hot_chk: hit on beat %0d, no valid way of set %0d holds the row", hot_issue_row.beat, hit_set
    );

  // Row updates land on the beats of the valid FP32 entry of the row, from
  // its first beat, and nowhere else. Each input beat is written three
  // cycles later. A set with an injected tag flip is left unchecked.
  localparam int UPD_LAT = 3;

  typedef struct packed {
    logic                  valid;
    logic                  sure;
    logic                  write;
    logic [HOT_BEAT_W-1:0] beat;
    logic [AXI_DATA_W-1:0] data;
  } upd_exp_t;

  upd_exp_t upd_exp;
  int upd_hits;
  upd_exp_t upd_pipe_q[UPD_LAT];
  logic upd_row_hit_q;
  logic upd_row_sure_q;
  int upd_row_base_q;
  int upd_row_next_q;
  int upd_row_beats_q;

  always_comb begin
    logic [SET_W-1:0] set;
    logic flipped;
    int base;
    set = SET_W'(hot_set_fold(grad_hot_upd.addr[ADDR_W-1:4], SET_W));
    upd_hits = 0;
    flipped = 1'b0;
    base = 0;
    for (int way = 0; way < HOT_WAYS; way++) begin
      if (tags_valid[set][way] && tag_flipped_q[set][way]) flipped = 1'b1;
      if (tags_valid[set][way] && !tag_flipped_q[set][way] &&
          shadow_tag[set][way].addr == grad_hot_upd.addr[ADDR_W-1:4] &&
          shadow_tag[set][way].fmt == FMT_FP32 &&
          int'(shadow_tag[set][way].dim) + 1 == int'(grad_hot_upd.beats)) begin
        upd_hits++;
        base = int'(shadow_tag[set][way].beat);
      end
    end
    upd_exp = '0;
    upd_exp.valid = grad_hot_upd_valid;
    upd_exp.data = grad_hot_upd.data;
    if (grad_hot_upd.first) begin
      upd_exp.sure  = !flipped;
      upd_exp.write = upd_hits != 0;
      upd_exp.beat  = HOT_BEAT_W'(base);
    end else begin
      upd_exp.sure  = upd_row_sure_q;
      upd_exp.write = upd_row_hit_q && upd_row_next_q < upd_row_beats_q;
      upd_exp.beat  = HOT_BEAT_W'(upd_row_base_q + upd_row_next_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < UPD_LAT; stage++) upd_pipe_q[stage] <= '0;
      upd_row_hit_q <= 1'b0;
    end else begin
      upd_pipe_q[0] <= upd_exp;
      for (int stage = 1; stage < UPD_LAT; stage++) upd_pipe_q[stage] <= upd_pipe_q[stage-1];
      if (grad_hot_upd_valid) begin
        upd_row_hit_q <= grad_hot_upd.first ? upd_exp.write : upd_row_hit_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grad_hot_upd_valid && grad_hot_upd.first) begin
      upd_row_sure_q  <= upd_exp.sure;
      upd_row_base_q  <= int'(upd_exp.beat);
      upd_row_next_q  <= 1;
      upd_row_beats_q <= int'(grad_hot_upd.beats);
    end else if (grad_hot_upd_valid) begin
      upd_row_next_q <= upd_row_next_q + 1;
    end
  end

  a_upd_one_way :
  assert property (upd_exp.valid && grad_hot_upd.first && upd_exp.sure |->
      upd_hits <= 1)
  else $error("fsh_hot_chk: row update matches more than one way");

  a_upd_write :
  assert property (!upd_pipe_q[UPD_LAT-1].sure ||
      (upd_wr_en == (upd_pipe_q[UPD_LAT-1].valid && upd_pipe_q[UPD_LAT-1].write)))
  else $error("fsh_hot_chk: row update write %0d, expected %0d", upd_wr_en,
              upd_pipe_q[UPD_LAT-1].valid && upd_pipe_q[UPD_LAT-1].write);

  a_upd_beat :
  assert property (upd_wr_en && upd_pipe_q[UPD_LAT-1].sure |->
      upd_wr_beat == upd_pipe_q[UPD_LAT-1].beat && upd_wr_data == upd_pipe_q[UPD_LAT-1].data)
  else $error("fsh_hot_chk: row update wrote beat %0d, expected beat %0d of the hit entry",
              upd_wr_beat, upd_pipe_q[UPD_LAT-1].beat);

  c_upd_write :
  cover property (upd_wr_en);

  a_entries :
  assert property (int'(entries) == $countones(tags_valid))
  else $error("fsh_hot_chk: entry count %0d, %0d ways valid", entries, $countones(tags_valid));

  // Data-store reads

  logic [AXI_DATA_W-1:0] shadow_data[HOT_BEATS];
  logic [HOT_BEATS-1:0] beat_written_q;
  logic [HOT_BANKS-1:0] rd_valid_q;
  logic [HOT_BANKS-1:0][HOT_BEAT_W-1:0] rd_beat_q;
  logic [HOT_BANKS-1:0][HOT_CODEWORDS-1:0] rd_check_q;

  always_ff @(posedge clk) begin
    if (data_wr_en && int'(data_wr_beat) < HOT_BEATS) begin
      shadow_data[data_wr_beat] <= data_wr_data;
    end
    if (upd_wr_en && int'(upd_wr_beat) < HOT_BEATS) begin
      shadow_data[upd_wr_beat] <= upd_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_written_q <= '0;
      rd_valid_q     <= '0;
    end else begin
      if (data_wr_en && int'(data_wr_beat) < HOT_BEATS) begin
        beat_written_q[data_wr_beat] <= 1'b1;
      end
      if (upd_wr_en && int'(upd_wr_beat) < HOT_BEATS) begin
        beat_written_q[upd_wr_beat] <= 1'b1;
      end
      rd_valid_q <= rob_hot_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < HOT_BANKS; bank++) begin
      if (rob_hot_rd_en[bank]) begin
        rd_beat_q[bank]  <= HOT_BEAT_W'({rob_hot_rd_addr[bank], ROB_BANK_W'(bank)});
        rd_check_q[bank] <= rob_hot_rd_check[bank];
      end
    end
  end

  for (genvar bank = 0; bank < HOT_BANKS; bank++) begin : g_bank_rd
    logic rd_known;
    logic [AXI_DATA_W-1:0] rd_expected;
    logic [AXI_DATA_W-1:0] rd_mask;

    assign rd_known = rd_valid_q[bank] && int'(rd_beat_q[bank]) < HOT_BEATS &&
        beat_written_q[rd_beat_q[bank]];
    assign rd_expected = shadow_data[rd_beat_q[bank]];

    always_comb begin
      for (int cw = 0; cw < HOT_CODEWORDS; cw++) begin
        rd_mask[cw*64+:64] = {64{rd_check_q[bank][cw]}};
      end
    end

    a_rd_addr :
    assert property (rob_hot_rd_en[bank] |-> int'(rob_hot_rd_addr[bank]) < HOT_BEATS / HOT_BANKS)
    else $error("fsh_hot_chk: bank %0d read at %0d, beyond the store", bank, rob_hot_rd_addr[bank]);

    // The checked codewords in the cycle after the read hold the beat written
    a_rd_data :
    assert property (rd_known && !hot_rob_rd_ue[bank] |->
        (hot_rob_rd_data[bank] & rd_mask) == (rd_expected & rd_mask))
    else
      $error("fsh_hot_chk: bank %0d read of beat %0d returned other data", bank, rd_beat_q[bank]);

    a_rd_hold :
    assert property (!rob_hot_rd_en[bank] |=> $stable(
        hot_rob_rd_data[bank]
    ) && $stable(
        hot_rob_rd_ue[bank]
    ))
    else $error("fsh_hot_chk: bank %0d read data changed without a read", bank);
  end : g_bank_rd

  // Registers

  for (genvar index = 0; index < HOT_COUNTERS; index++) begin : g_count
    if (index != HOT_CNT_ENTRIES && index != HOT_CNT_BEATS) begin : g_clearable
      a_count_grows :
      assert property (!cmd_hot_count_clear[index] |=> hot_cmd_count[index] >= $past(
          hot_cmd_count[index]
      ))
      else $error("fsh_hot_chk: counter %0d went down without a clear", index);

      a_count_clear :
      assert property (cmd_hot_count_clear[index] |=> hot_cmd_count[index] == '0)
      else $error("fsh_hot_chk: counter %0d not zero after its clear", index);
    end
  end : g_count

  a_count_levels :
  assert property (hot_cmd_count[HOT_CNT_ENTRIES] == HOT_COUNTER_W'(entries) &&
      hot_cmd_count[HOT_CNT_BEATS] == HOT_COUNTER_W'(fill_beats))
  else $error("fsh_hot_chk: entry or beat register differs from its source");

  a_inject_done :
  assert property (hot_cmd_inject_done |-> cmd_hot_inject_arm && cmd_hot_inject.target != 2'd3)
  else $error("fsh_hot_chk: injection applied without an armed target");

endmodule

bind fsh_hot fsh_hot_chk #(
    .HOT_SETS (HOT_SETS),
    .HOT_WAYS (HOT_WAYS),
    .HOT_BEATS(HOT_BEATS),
    .SET_W    (SET_W),
    .WAY_W    (WAY_W)
) u_fsh_hot_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .idx_hot_row_valid  (idx_hot_row_valid),
    .hot_idx_row_ready  (hot_idx_row_ready),
    .idx_hot_row        (idx_hot_row),
    .hot_issue_row_valid(hot_issue_row_valid),
    .issue_hot_row_ready(issue_hot_row_ready),
    .hot_issue_row      (hot_issue_row),
    .rob_hot_rd_en      (rob_hot_rd_en),
    .rob_hot_rd_addr    (rob_hot_rd_addr),
    .rob_hot_rd_check   (rob_hot_rd_check),
    .hot_rob_rd_data    (hot_rob_rd_data),
    .hot_rob_rd_ue      (hot_rob_rd_ue),
    .grad_hot_upd_valid (grad_hot_upd_valid),
    .grad_hot_upd       (grad_hot_upd),
    .hot_cmd_count      (hot_cmd_count),
    .cmd_hot_count_clear(cmd_hot_count_clear),
    .cmd_hot_inject_arm (cmd_hot_inject_arm),
    .cmd_hot_inject     (cmd_hot_inject),
    .hot_cmd_inject_done(hot_cmd_inject_done),
    .fill_active        (fill_active),
    .lookup_rd_en       (lookup_rd_en),
    .tags_rd_en         (tags_rd_en),
    .tag_wr_en          (fill_tag_wr_en),
    .tag_wr_set         (fill_tag_wr_set),
    .tag_wr_way         (fill_tag_wr_way),
    .tag_wr_tag         (fill_tag_wr_tag),
    .side_wr_en         (fill_side_wr_en),
    .alloc_en           (fill_alloc_en),
    .alloc_set          (fill_alloc_set),
    .alloc_way          (fill_alloc_way),
    .done_en            (fill_done_en),
    .done_ok            (fill_done_ok),
    .done_set           (fill_done_set),
    .done_way           (fill_done_way),
    .clear_all          (fill_clear_all),
    .data_wr_en         (fill_data_wr_en),
    .data_wr_beat       (fill_data_wr_beat),
    .data_wr_data       (fill_data_wr_data),
    .fill_beats         (fill_beats),
    .entries            (tags_entries),
    .upd_rd_en          (upd_rd_en),
    .upd_wr_en          (upd_data_wr_en),
    .upd_wr_beat        (upd_data_wr_beat),
    .upd_wr_data        (upd_data_wr_data),
    .lookup_compare     (u_lookup.s2_look_q),
    .lookup_way_match   (u_lookup.way_match),
    .fifo_push_valid    (u_lookup.s3_valid_q),
    .fifo_push_ready    (u_lookup.fifo_push_ready),
    .tags_valid         (u_tags.valid_q),
    .tags_busy          (u_tags.busy_q),
    .data_ram_wr_valid  (u_data.wr_valid_q),
    .data_ram_wr_beat   (u_data.wr_beat_q)
);
