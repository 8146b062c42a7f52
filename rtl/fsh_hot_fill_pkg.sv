// Hot-row cache fill definitions

package fsh_hot_fill_pkg;

  import fsh_pkg::*;

  // Control reads
  localparam int LINE_W = ADDR_W - BEAT_OFFSET_W;
  localparam int PAGE_LINES = 4096 / BEAT_BYTES;
  localparam int PAGE_LINE_W = $clog2(PAGE_LINES);
  localparam int BURST_W = $clog2(CTRL_MAX_BEATS) + 1;
  localparam int ROOM_W = PAGE_LINE_W + 1;

  // List buffer of whole beats, four entries each
  localparam int LIST_BEATS = 32;
  localparam int LIST_SLOT_W = $clog2(LIST_BEATS);
  localparam int LIST_ENTRIES = BEAT_BYTES / HOT_LIST_ENTRY_BYTES;
  localparam int LIST_INDEX_W = $clog2(LIST_ENTRIES);

  // Rows in flight
  localparam int ROW_SLOTS = 8;
  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int ROW_CNT_W = ROW_BEATS_W;
  localparam int TRAILER_WORD_W = $clog2(HOT_CODEWORDS);

  // Checked list entry as held in the list buffer
  typedef struct packed {
    err_e                      err;
    logic [HOT_TAG_ADDR_W-1:0] addr;
    fmt_e                      fmt;
    logic [DIM_W-1:0]          dim;
  } list_entry_t;

  // Outstanding control read
  typedef struct packed {
    logic                  row;
    logic [SLOT_W-1:0]     slot;
    logic [HOT_BEAT_W-1:0] beat;
    logic [ROW_CNT_W-1:0]  index;
  } tag_entry_t;

  // Size a control read, at most 16 beats and never across 4 KB
  function automatic logic [BURST_W-1:0] burst_beats(logic [BURST_W-1:0] left,
                                                     logic [PAGE_LINE_W-1:0] page_line);
    logic [ROOM_W-1:0] room;
    room = ROOM_W'(PAGE_LINES) - ROOM_W'(page_line);
    burst_beats = left;
    if (ROOM_W'(burst_beats) > room) begin
      burst_beats = BURST_W'(room);
    end
  endfunction

endpackage
