// Index or weight list fetch

module fsh_idx_list
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
#(
    parameter logic [CTRL_REQ_W-1:0] REQUESTER = CREQ_INDICES,
    parameter int SLOTS = 128,
    parameter int ORDER_DEPTH = 64,
    parameter int DESC_DEPTH = 256
) (
    input logic clk,
    input logic rst_n,

    // Bag ranges in bag order
    input  logic    range_valid,
    output logic    range_ready,
    input  lrange_t range,

    // Control reads
    output logic   creq_valid,
    input  logic   creq_ready,
    output creq_t  creq,
    input  logic   resp_valid,
    input  cresp_t resp,

    // Entries in bag order
    output logic    entry_valid,
    input  logic    entry_ready,
    output lentry_t entry
);

  localparam int TABLES = 2 ** TABLE_W;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int TAG_W = CTRL_TAG_W;
  localparam int READ_BEATS_W = 5;
  localparam int PAGE_LEFT_W = PAGE_BEATS_W + 1;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int POS_END_W = LIST_POS_W + 1;
  localparam int ENTRY_SEL_W = BLOCK_OFFSET_W;
  localparam logic [ENTRY_SEL_W-1:0] LAST_NARROW = ENTRY_SEL_W'(15);
  localparam logic [ENTRY_SEL_W-1:0] LAST_WIDE = ENTRY_SEL_W'(7);

  // Range preparation, four stages
  logic                       prep_valid_q1;
  lrange_t                    prep_range_q1;
  logic                       prep_valid_q2;
  logic                       prep_first_q2;
  logic                       prep_chain_q2;
  logic    [     TABLE_W-1:0] prep_table_q2;
  logic                       prep_wide_q2;
  logic    [   BAG_LEN_W-1:0] prep_len_q2;
  logic    [      ADDR_W-1:0] prep_base_q2;
  logic    [      ADDR_W-1:0] prep_start_byte_q2;
  logic    [   POS_END_W-1:0] prep_pos_last_q2;
  logic                       prep_valid_q3;
  logic                       prep_first_q3;
  logic                       prep_shared_q3;
  logic    [     TABLE_W-1:0] prep_table_q3;
  logic                       prep_wide_q3;
  logic    [   BAG_LEN_W-1:0] prep_len_q3;
  logic    [ BEAT_ADDR_W-1:0] prep_first_beat_q3;
  logic    [ BEAT_ADDR_W-1:0] prep_last_beat_q3;
  logic    [ ENTRY_SEL_W-1:0] prep_entry_q3;
  logic                       prep_valid_q4;
  ldesc_t                     prep_desc_q4;
  logic    [ LIST_SPAN_W-1:0] prep_count_q4;
  logic    [ BEAT_ADDR_W-1:0] prep_beat_q4;
  logic                       prep_contig_q4;

  // Last range that added beats
  logic    [ BEAT_ADDR_W-1:0] prev_last_beat_q;
  logic    [ BEAT_ADDR_W-1:0] prev_next_beat_q;

  // Beats still to be read
  logic    [ BEAT_ADDR_W-1:0] pend_beat_q;
  logic    [ LIST_SPAN_W-1:0] pend_left_q;
  logic    [ LIST_SPAN_W-1:0] pend_left_d;

  // Tags, beat order and data slots
  logic    [   CTRL_TAGS-1:0] tag_busy_q;
  logic    [     ORDER_W-1:0] tag_order_q        [  CTRL_TAGS];
  logic    [     ORDER_W-1:0] order_alloc_q;
  logic    [ ORDER_CNT_W-1:0] order_free_q;
  logic    [ ORDER_DEPTH-1:0] order_valid_q;
  logic    [      SLOT_W-1:0] order_slot_q       [ORDER_DEPTH];
  logic    [       SLOTS-1:0] slot_map_q;
  logic    [  SLOT_CNT_W-1:0] slot_free_q;
  logic    [       SLOTS-1:0] slot_err_q;

  // Beats held for the next bag of their table
  logic    [      TABLES-1:0] held_valid_q;
  logic    [      SLOT_W-1:0] held_slot_q        [     TABLES];
  logic    [       SLOTS-1:0] held_map_q;
  logic    [  SLOT_CNT_W-1:0] held_count_q;

  // Consumer
  logic                       cons_active_q;
  logic    [   BAG_LEN_W-1:0] cons_left_q;
  logic    [ ENTRY_SEL_W-1:0] cons_entry_q;
  logic                       cons_wide_q;
  logic    [     TABLE_W-1:0] cons_table_q;
  logic                       cons_have_q;
  logic    [      SLOT_W-1:0] cons_slot_q;
  logic    [     ORDER_W-1:0] cons_order_q;
  logic                       cons_rd_q1;
  logic    [ ENTRY_SEL_W-1:0] cons_entry_q1;
  logic                       cons_wide_q1;
  logic                       cons_err_q1;

  logic                       prep_adv;
  logic                       prep_go;
  logic    [   POS_END_W-1:0] pos_last;
  logic    [      ADDR_W-1:0] start_byte;
  logic    [ BEAT_ADDR_W-1:0] last_beat;
  logic                       contig;
  logic                       adds_beats;
  logic    [ BEAT_ADDR_W-1:0] span;
  logic                       desc_push_ready;
  logic                       desc_valid;
  logic                       desc_pop;
  ldesc_t                     desc;

  logic    [ PAGE_LEFT_W-1:0] page_left;
  logic    [READ_BEATS_W-1:0] read_beats;
  logic    [       TAG_W-1:0] tag_pick;
  logic                       tag_free;
  logic                       issue_fire;
  creq_t                      creq_push;
  logic                       creq_push_ready;

  logic                       resp_mine;
  logic    [     ORDER_W-1:0] resp_order;
  logic    [      SLOT_W-1:0] resp_slot;

  logic                       cons_load;
  logic    [   BAG_LEN_W-1:0] cons_left;
  logic    [ ENTRY_SEL_W-1:0] cons_entry;
  logic                       cons_wide;
  logic    [     TABLE_W-1:0] cons_table;
  logic                       cons_have;
  logic                       cons_pop_order;
  logic    [      SLOT_W-1:0] cons_slot;
  logic                       cons_slot_ok;
  logic                       cons_fire;
  logic                       cons_beat_end;
  logic                       cons_range_end;
  logic                       cons_hold;
  logic                       cons_mass_free;
  logic                       cons_free_held;
  logic                       cons_unhold;
  logic    [      SLOT_W-1:0] cons_held_slot;
  logic    [  SLOT_CNT_W-1:0] slot_frees;
  logic    [ OUT_LEVEL_W-1:0] out_level;
  logic                       out_credit;
  logic    [  AXI_DATA_W-1:0] ring_rd_data;
  lentry_t                    entry_push;

  // Stage 1, last position and first byte
  assign prep_adv = ~prep_valid_q4 | prep_go;
  assign range_ready = prep_adv;

  assign pos_last = POS_END_W'(prep_range_q1.start) + POS_END_W'(prep_range_q1.len) - POS_END_W'(1);
  assign start_byte = prep_range_q1.base + (prep_range_q1.wide ?
      (ADDR_W'(prep_range_q1.start) << 3) : (ADDR_W'(prep_range_q1.start) << 2));

  // Stage 2, beat of the last entry
  assign last_beat = BEAT_ADDR_W'((prep_base_q2 + (prep_wide_q2 ? (ADDR_W'(prep_pos_last_q2) << 3) :
      (ADDR_W'(prep_pos_last_q2) << 2))) >> BEAT_OFFSET_W);

  // Stage 3, follow on from the beats already queued
  assign contig = ~prep_first_q3 & (prep_shared_q3 ? (prep_first_beat_q3 == prev_last_beat_q) :
      (prep_first_beat_q3 == prev_next_beat_q));
  assign span = prep_last_beat_q3 - prep_first_beat_q3;
  assign adds_beats = ~prep_shared_q3 | (span != '0);

  // Stage 4, queue the range and extend or start the pending beats. A range adds at most
  // 2^29 + 1 beats, so extending only below 2^31 keeps the count from wrapping.
  assign prep_go = desc_push_ready & ((prep_count_q4 == '0) || (pend_left_q == '0) ||
      (prep_contig_q4 && !pend_left_q[LIST_SPAN_W-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q1 <= 1'b0;
      prep_valid_q2 <= 1'b0;
      prep_valid_q3 <= 1'b0;
      prep_valid_q4 <= 1'b0;
    end else if (prep_adv) begin
      prep_valid_q1 <= range_valid;
      prep_valid_q2 <= prep_valid_q1;
      prep_valid_q3 <= prep_valid_q2;
      prep_valid_q4 <= prep_valid_q3;
    end
  end

  // A range that continues its table's last range mid-beat shares that beat
  always_ff @(posedge clk) begin
    if (prep_adv) begin
      prep_range_q1 <= range;

      prep_first_q2 <= prep_range_q1.first;
      prep_chain_q2 <= prep_range_q1.chain;
      prep_table_q2 <= prep_range_q1.table_index;
      prep_wide_q2 <= prep_range_q1.wide;
      prep_len_q2 <= prep_range_q1.len;
      prep_base_q2 <= prep_range_q1.base;
      prep_start_byte_q2 <= start_byte;
      prep_pos_last_q2 <= pos_last;

      prep_first_q3 <= prep_first_q2;
      prep_shared_q3 <= prep_chain_q2 & (prep_start_byte_q2[BEAT_OFFSET_W-1:0] != '0);
      prep_table_q3 <= prep_table_q2;
      prep_wide_q3 <= prep_wide_q2;
      prep_len_q3 <= prep_len_q2;
      prep_first_beat_q3 <= prep_start_byte_q2[ADDR_W-1:BEAT_OFFSET_W];
      prep_last_beat_q3 <= last_beat;
      prep_entry_q3      <= prep_wide_q2 ?
          ENTRY_SEL_W'(prep_start_byte_q2[BEAT_OFFSET_W-1:3]) :
          ENTRY_SEL_W'(prep_start_byte_q2[BEAT_OFFSET_W-1:2]);

      prep_desc_q4.first <= prep_first_q3;
      prep_desc_q4.table_index <= prep_table_q3;
      prep_desc_q4.entry <= prep_entry_q3;
      prep_desc_q4.len <= prep_len_q3;
      prep_desc_q4.shared <= prep_shared_q3;
      prep_desc_q4.wide <= prep_wide_q3;
      prep_count_q4 <= LIST_SPAN_W'(span) + LIST_SPAN_W'(!prep_shared_q3);
      prep_beat_q4 <= prep_shared_q3 ? prep_first_beat_q3 + BEAT_ADDR_W'(1) : prep_first_beat_q3;
      prep_contig_q4 <= contig;
    end
    if (prep_adv && prep_valid_q3 && adds_beats) begin
      prev_last_beat_q <= prep_last_beat_q3;
      prev_next_beat_q <= prep_last_beat_q3 + BEAT_ADDR_W'(1);
    end
  end

  fsh_idx_queue #(
      .WIDTH($bits(ldesc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(prep_valid_q4 & prep_go),
      .push_ready(desc_push_ready),
      .push_data (prep_desc_q4),
      .pop_valid (desc_valid),
      .pop_ready (desc_pop),
      .pop_data  (desc),
      .level     ()
  );

  // Read at most 16 beats, inside one 4 KB page
  assign page_left = PAGE_LEFT_W'(2 ** PAGE_BEATS_W) - PAGE_LEFT_W'(pend_beat_q[PAGE_BEATS_W-1:0]);

  always_comb begin
    read_beats = READ_BEATS_W'(CTRL_MAX_BEATS);
    if (pend_left_q < LIST_SPAN_W'(read_beats)) begin
      read_beats = READ_BEATS_W'(pend_left_q);
    end
    if (PAGE_LEFT_W'(read_beats) > page_left) begin
      read_beats = READ_BEATS_W'(page_left);
    end
  end

  always_comb begin
    tag_pick = '0;
    tag_free = 1'b0;
    for (int i = CTRL_TAGS - 1; i >= 0; i--) begin
      if (!tag_busy_q[i]) begin
        tag_pick = TAG_W'(i);
        tag_free = 1'b1;
      end
    end
  end

  // Issue only with an order entry and a data slot for every beat of the read
  assign issue_fire = (pend_left_q != '0) & tag_free & creq_push_ready &
      (order_free_q >= ORDER_CNT_W'(read_beats)) & (slot_free_q >= SLOT_CNT_W'(read_beats));

  always_comb begin
    creq_push.tag  = tag_pick;
    creq_push.addr = {pend_beat_q, {BEAT_OFFSET_W{1'b0}}};
    creq_push.len  = AXI_LEN_W'(read_beats - READ_BEATS_W'(1));
  end

  fsh_fifo #(
      .WIDTH($bits(creq_t)),
      .DEPTH(2)
  ) u_creq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_fire),
      .push_ready(creq_push_ready),
      .push_data (creq_push),
      .pop_valid (creq_valid),
      .pop_ready (creq_ready),
      .pop_data  (creq),
      .level     ()
  );

  always_comb begin
    pend_left_d = pend_left_q;
    if (issue_fire) begin
      pend_left_d = pend_left_d - LIST_SPAN_W'(read_beats);
    end
    if (prep_valid_q4 && prep_go) begin
      pend_left_d = pend_left_d + prep_count_q4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_left_q   <= '0;
      order_alloc_q <= '0;
    end else begin
      pend_left_q <= pend_left_d;
      if (issue_fire) begin
        order_alloc_q <= order_alloc_q + ORDER_W'(read_beats);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      pend_beat_q <= pend_beat_q + BEAT_ADDR_W'(read_beats);
    end else if (prep_valid_q4 && prep_go && (pend_left_q == '0)) begin
      pend_beat_q <= prep_beat_q4;
    end
  end

  // Land each beat in the lowest free slot and record it in read order
  assign resp_mine  = resp_valid & (resp.requester == REQUESTER);
  assign resp_order = tag_order_q[resp.tag];

  always_comb begin
    resp_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_map_q[i]) begin
        resp_slot = SLOT_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      for (int i = 0; i < CTRL_TAGS; i++) begin
        if (issue_fire && (tag_pick == TAG_W'(i))) begin
          tag_busy_q[i] <= 1'b1;
        end else if (resp_mine && resp.last && (resp.tag == TAG_W'(i))) begin
          tag_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CTRL_TAGS; i++) begin
      if (issue_fire && (tag_pick == TAG_W'(i))) begin
        tag_order_q[i] <= order_alloc_q;
      end else if (resp_mine && (resp.tag == TAG_W'(i))) begin
        tag_order_q[i] <= resp_order + ORDER_W'(1);
      end
    end
    if (resp_mine) begin
      order_slot_q[resp_order] <= resp_slot;
      slot_err_q[resp_slot]    <= resp.err;
    end
  end

  fsh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SLOTS)
  ) u_data_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (resp_mine),
      .wr_addr(resp_slot),
      .wr_data(resp.data),
      .rd_en  (cons_fire),
      .rd_addr(cons_slot),
      .rd_data(ring_rd_data)
  );

  // Consumer position, loading the next range in the cycle the last one ends
  assign cons_load = ~cons_active_q & desc_valid;
  assign cons_left = cons_load ? desc.len : cons_left_q;
  assign cons_entry = cons_load ? desc.entry : cons_entry_q;
  assign cons_wide = cons_load ? desc.wide : cons_wide_q;
  assign cons_table = cons_load ? desc.table_index : cons_table_q;
  assign cons_have = cons_load ? desc.shared : cons_have_q;
  assign cons_held_slot = held_slot_q[desc.table_index];

  // Take the next beat in read order, or continue in the beat held for this table
  assign cons_pop_order = ~cons_have;
  assign cons_slot = cons_have ? (cons_load ? cons_held_slot : cons_slot_q) :
      order_slot_q[cons_order_q];
  assign cons_slot_ok = cons_have | order_valid_q[cons_order_q];

  assign out_credit = (out_level + OUT_LEVEL_W'(cons_rd_q1)) < OUT_LEVEL_W'(OUT_DEPTH);
  assign cons_fire = (cons_active_q | cons_load) & cons_slot_ok & out_credit;
  assign desc_pop = cons_fire & cons_load;
  assign cons_beat_end = (cons_entry == (cons_wide ? LAST_WIDE : LAST_NARROW));
  assign cons_range_end = (cons_left == BAG_LEN_W'(1));
  assign cons_hold = cons_fire & cons_range_end & ~cons_beat_end;

  // A new job frees every held beat, and a range that does not share frees its table's beat
  assign cons_mass_free = cons_fire & cons_load & desc.first;
  assign cons_free_held = cons_fire & cons_load & ~desc.first & ~desc.shared &
      held_valid_q[desc.table_index];

  assign cons_unhold = cons_free_held | (cons_fire & cons_load & desc.shared);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_active_q <= 1'b0;
      cons_have_q   <= 1'b0;
      cons_order_q  <= '0;
      cons_rd_q1    <= 1'b0;
    end else begin
      cons_rd_q1 <= cons_fire;
      if (cons_fire) begin
        cons_active_q <= ~cons_range_end;
        cons_have_q   <= ~cons_beat_end;
        if (cons_pop_order) begin
          cons_order_q <= cons_order_q + ORDER_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cons_fire) begin
      cons_left_q   <= cons_left - BAG_LEN_W'(1);
      cons_entry_q  <= cons_beat_end ? '0 : cons_entry + ENTRY_SEL_W'(1);
      cons_wide_q   <= cons_wide;
      cons_table_q  <= cons_table;
      cons_slot_q   <= cons_slot;
      cons_entry_q1 <= cons_entry;
      cons_wide_q1  <= cons_wide;
      cons_err_q1   <= slot_err_q[cons_slot];
    end
    if (cons_hold) begin
      held_slot_q[cons_table] <= cons_slot;
    end
  end

  // Order entries, slots and held beats
  assign slot_frees = SLOT_CNT_W'(cons_fire & cons_beat_end) + SLOT_CNT_W'(cons_free_held) +
      (cons_mass_free ? held_count_q : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid_q <= '0;
      order_free_q  <= ORDER_CNT_W'(ORDER_DEPTH);
      slot_map_q    <= '1;
      slot_free_q   <= SLOT_CNT_W'(SLOTS);
      held_valid_q  <= '0;
      held_map_q    <= '0;
      held_count_q  <= '0;
    end else begin
      order_free_q <= order_free_q + ORDER_CNT_W'(cons_fire & cons_pop_order) -
          (issue_fire ? ORDER_CNT_W'(read_beats) : '0);
      slot_free_q <= slot_free_q + slot_frees - (issue_fire ? SLOT_CNT_W'(read_beats) : '0);
      held_count_q <= (cons_mass_free ? '0 : held_count_q) -
          SLOT_CNT_W'(cons_unhold) +
          SLOT_CNT_W'(cons_hold);

      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (resp_mine && (resp_order == ORDER_W'(i))) begin
          order_valid_q[i] <= 1'b1;
        end else if (cons_fire && cons_pop_order && (cons_order_q == ORDER_W'(i))) begin
          order_valid_q[i] <= 1'b0;
        end
      end

      for (int i = 0; i < SLOTS; i++) begin
        if (resp_mine && (resp_slot == SLOT_W'(i))) begin
          slot_map_q[i] <= 1'b0;
        end else if ((cons_fire && cons_beat_end && (cons_slot == SLOT_W'(i))) ||
                     (cons_free_held && (cons_held_slot == SLOT_W'(i))) ||
                     (cons_mass_free && held_map_q[i])) begin
          slot_map_q[i] <= 1'b1;
        end
      end

      for (int i = 0; i < SLOTS; i++) begin
        if (cons_hold && (cons_slot == SLOT_W'(i))) begin
          held_map_q[i] <= 1'b1;
        end else if (cons_mass_free ||
                     (cons_fire && cons_load && (cons_held_slot == SLOT_W'(i)) &&
                      held_valid_q[desc.table_index])) begin
          held_map_q[i] <= 1'b0;
        end
      end

      for (int i = 0; i < TABLES; i++) begin
        if (cons_hold && (cons_table == TABLE_W'(i))) begin
          held_valid_q[i] <= 1'b1;
        end else if (cons_mass_free ||
                     (cons_fire && cons_load && (desc.table_index == TABLE_W'(i)))) begin
          held_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // Pick the entry, sign-extending 4-byte indices
  always_comb begin
    entry_push.err = cons_err_q1;
    if (cons_wide_q1) begin
      entry_push.data = ring_rd_data[LIST_ENTRY_W*cons_entry_q1[2:0]+:LIST_ENTRY_W];
    end else begin
      entry_push.data = {
        {32{ring_rd_data[32*cons_entry_q1+31]}}, ring_rd_data[32*cons_entry_q1+:32]
      };
    end
  end

  fsh_fifo #(
      .WIDTH($bits(lentry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cons_rd_q1),
      .push_ready(),
      .push_data (entry_push),
      .pop_valid (entry_valid),
      .pop_ready (entry_ready),
      .pop_data  (entry),
      .level     (out_level)
  );

endmodule
