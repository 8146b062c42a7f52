// Gradient flush definitions

package fsh_grad_flush_pkg;

  import fsh_pkg::*;

  // Rows from read issue to last B response, and pending row writes. The
  // output writer holds at most WR_OUTSTANDING bursts and its queue.
  localparam int ROW_SLOTS = 128;
  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int WRITES_MAX = 64;

  // Row landing ring per read port, and the ring of finished row beats
  localparam int LAND_BEATS = 256;
  localparam int LAND_W = $clog2(LAND_BEATS);
  localparam int RESULT_BEATS = 64;
  localparam int RESULT_W = $clog2(RESULT_BEATS);

  // Rows between the start of their sum and their hand-over
  localparam int ROW_QUEUE = 16;

  // Entry queue behind the list read, and the output beat queue
  localparam int WALK_DEPTH = 4;
  localparam int OUT_DEPTH = 4;

  // Entry read from the list, with its group
  typedef struct packed {
    grad_entry_t entry;
    logic        poison;
    logic        half;
    logic        group_last;
  } walk_t;

  // Landed row handed to the sum
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0] addr;
    logic [SAMPLE_W-1:0]        sample;
    logic [FEAT_W-1:0]          feature;
    logic [GRAD_WORD_W-1:0]     word;
    logic                       half;
    logic                       group_last;
    logic                       poison;
    logic                       rd_err;
    logic [SLOT_W-1:0]          slot;
    logic [RD_PORT_W-1:0]       port;
    logic [LAND_W-1:0]          land;
  } srow_t;

endpackage
