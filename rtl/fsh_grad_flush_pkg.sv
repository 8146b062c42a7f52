// Gradient flush definitions

package fsh_grad_flush_pkg;

  import fsh_pkg::*;

  // Rows from read issue to last B response
  localparam int ROW_SLOTS = 128;
  localparam int SLOT_W = $clog2(ROW_SLOTS);

  // Row landing ring of each read port
  localparam int LAND_BEATS = 256;
  localparam int LAND_W = $clog2(LAND_BEATS);

  // Entry read from the list, with its group
  typedef struct packed {
    grad_entry_t entry;
    logic        poison;
    logic        half;
    logic        group_last;
  } walk_t;

  // Landed row handed to the sum
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0]  addr;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]           feature;
    logic [GRAD_WORD_W-1:0]      word;
    logic                        half;
    logic                        group_last;
    logic                        poison;
    logic                        rd_err;
    logic [SLOT_W-1:0]           slot;
    logic [RD_PORT_W-1:0]        port;
    logic [LAND_W-1:0]           land;
  } srow_t;

endpackage
