// Index fetch definitions

package fsh_idx_pkg;

  import fsh_pkg::*;

  // Control read tags of one requester
  localparam int CTRL_TAGS = 2 ** CTRL_TAG_W;

  // Offset ring, two blocks of the largest table count
  localparam int OFF_RING_DEPTH = 128;
  localparam int OFF_RING_W = $clog2(OFF_RING_DEPTH);
  localparam int OFF_FREE_W = $clog2(OFF_RING_DEPTH + 1);

  // Offset blocks
  localparam int BLOCK_W = 14;
  localparam int BLOCK_SAMPLES_W = 5;
  localparam int BLOCK_OFFSET_W = 4;

  // Index and weight lists
  localparam int LIST_ENTRY_W = 64;
  localparam int LIST_POS_W = 32;
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;
  localparam int LIST_SPAN_W = 32;
  localparam int PAGE_BEATS_W = 6;

  // Row stage
  // Tokens lead their last rows by at most the row record queue, 256 records and a few more
  localparam int TOKEN_CREDIT_W = 10;

  // Job fields kept per job slot
  typedef struct packed {
    logic [SAMPLE_W-1:0] batch;
    logic [FEAT_W-1:0]   last_feature;
    logic [DIM_W-1:0]    dim;
    mode_e               mode;
    logic                idx64;
    logic                out_bf16;
    logic                dense_first;
    logic                dense_bf16;
    logic                hot_lookup;
    logic                backward;
    logic                table_half;
    logic [ADDR_W-1:0]   dense_addr;
  } jinfo_t;

  // Table fields read by the walker
  typedef struct packed {
    fmt_e              fmt;
    logic [ADDR_W-1:0] index_addr;
    logic [ADDR_W-1:0] weight_addr;
  } wtable_t;

  // Table fields read by the row stage
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [ROWS_W-1:0] rows;
    fmt_e              fmt;
  } rtable_t;

  // Sample block, offset fetch to walker. A block of a backward job holds the
  // offsets of one table (feature), a gather block those of every table.
  // next_extra marks a table's last sample block that is followed by a block
  // holding only offset B, and last marks the job's last block.
  typedef struct packed {
    logic [JOB_W-1:0]           job;
    logic [FEAT_W-1:0]          feature;
    logic [BLOCK_W-1:0]         block;
    logic [OFF_RING_W-1:0]      base;
    logic [BLOCK_SAMPLES_W-1:0] samples;
    logic                       straddle;
    logic                       next_extra;
    logic                       last;
  } oblk_t;

  // Bag record, walker to token stage
  typedef struct packed {
    logic [JOB_W-1:0]            job;
    logic [SAMPLE_W-1:0] sample;
    logic                        last_sample;
    logic [FEAT_W-1:0]           feature;
    fmt_e                        fmt;
    mode_e                       mode;
    logic [BAG_LEN_W-1:0]        rows;
    logic                        poison;
    err_e                        err;
  } tokrec_t;

  typedef enum logic [1:0] {
    REC_DENSE = 2'd0,
    REC_TABLE = 2'd1,
    REC_END   = 2'd2
  } rec_kind_e;

  // Row record, walker to row stage
  typedef struct packed {
    rec_kind_e            kind;
    logic [JOB_W-1:0]     job;
    logic                 half;
    logic [TABLE_W-1:0]   table_index;
    logic [BAG_LEN_W-1:0] rows;
    logic                 first;
    logic [DIM_W-1:0]     dim;
    logic                 weighted;
    logic                 dense_bf16;
    logic                 backward;
  } rowrec_t;

  // Position range of one bag, walker to list fetch
  typedef struct packed {
    logic                  first;
    logic                  chain;
    logic [TABLE_W-1:0]    table_index;
    logic [ADDR_W-1:0]     base;
    logic [LIST_POS_W-1:0] start;
    logic [BAG_LEN_W-1:0]  len;
    logic                  wide;
  } lrange_t;

  // Range as the list consumer walks it
  typedef struct packed {
    logic                      first;
    logic [TABLE_W-1:0]        table_index;
    logic [BLOCK_OFFSET_W-1:0] entry;
    logic [BAG_LEN_W-1:0]      len;
    logic                      shared;
    logic                      wide;
  } ldesc_t;

  // List entry, list fetch to row stage
  typedef struct packed {
    logic [LIST_ENTRY_W-1:0] data;
    logic                    err;
  } lentry_t;

endpackage
