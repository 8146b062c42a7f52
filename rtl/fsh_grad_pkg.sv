// Gradient unit collect-side definitions

package fsh_grad_pkg;

  import fsh_pkg::*;

  // dY landing buffer: slots of one vector each, four beats a buffer row
  localparam int GRAD_DY_SLOTS = 8;
  localparam int GRAD_SLOT_W = $clog2(GRAD_DY_SLOTS);
  localparam int GRAD_DY_BANKS = 4;
  localparam int GRAD_SLOT_ROWS = GRAD_ROW_BEATS_MAX / GRAD_DY_BANKS;
  localparam int GRAD_SLOT_ROW_W = $clog2(GRAD_SLOT_ROWS);

  // Words of one row, 1 to 4
  localparam int GRAD_INDEX_W = 2;
  localparam int GRAD_ROW_WORDS_W = 3;

  // Accumulator word with its check bits
  localparam int GRAD_CODEWORD_W = 72;
  localparam int GRAD_CODE_BITS = GRAD_CODEWORDS * GRAD_CODEWORD_W;
  localparam int GRAD_COUNT_W = 6;

  // Word-op stages, counted from the issue cycle (stage 0)
  localparam int GRAD_MUL_IN = 2;
  localparam int GRAD_ADD_IN = GRAD_MUL_IN + FP_MUL_STAGES;
  localparam int GRAD_ACC_RD = GRAD_ADD_IN - GRAD_ACC_RD_LAT;
  localparam int GRAD_WR = GRAD_ADD_IN + FP_ADD_STAGES;

  // A word written in stage GRAD_WR is read correctly by an op that reads
  // it in stage GRAD_ACC_RD at least one cycle later
  localparam int GRAD_HAZARD_STAGES = GRAD_WR - GRAD_ACC_RD;

  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;

  typedef logic [GRAD_DY_BANKS-1:0][AXI_DATA_W-1:0] grad_dy_row_t;

  // Bag at the head of the landing buffer
  typedef struct packed {
    logic [BAG_LEN_W-1:0]        rows;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]           feature;
    logic [31:0]                 recip;
    logic                        poison;
    err_e                        err;
    logic [GRAD_SLOT_W-1:0]      slot;
  } grad_bag_t;

  // Looked-up row, lookup to word issue
  typedef struct packed {
    logic                   half;
    logic                   hit;
    logic                   words;
    logic                   release_slot;
    logic [GRAD_WORD_W-1:0] word;
    logic [GRAD_WORD_W-1:0] entry;
    logic [GRAD_SLOT_W-1:0] slot;
    logic [31:0]            scalar;
  } grad_row_op_t;

  // One accumulator word of a contribution
  typedef struct packed {
    logic                    half;
    logic                    hit;
    logic                    row_last;
    logic [GRAD_INDEX_W-1:0] index;
    logic [GRAD_WORD_W-1:0]  word;
    logic [GRAD_WORD_W-1:0]  entry;
  } grad_word_op_t;

  // Tag-store way
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0] addr;
    logic [GRAD_WORD_W-1:0]     word;
    logic [GRAD_WORD_W-1:0]     entry;
  } grad_way_t;

endpackage
