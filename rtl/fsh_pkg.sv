// Feshie-EMB shared definitions

package fsh_pkg;

  // Build parameter defaults
  localparam int DEFAULT_NUM_RD_PORTS = 2;
  localparam int DEFAULT_IDS_PER_PORT = 64;
  localparam int DEFAULT_ARRAY_N = 16;
  localparam int DEFAULT_D_MAX = 256;
  localparam int DEFAULT_F_MAX = 64;

  // Bus widths
  localparam int ADDR_W = 48;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 7;
  localparam int AXI_LEN_W = 8;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'd6;

  // Architectural limits
  localparam int MAX_JOBS = 4;
  localparam int JOB_W = $clog2(MAX_JOBS);
  localparam int CQ_DEPTH = 16;
  localparam int MAX_TABLES = 63;
  localparam int TABLE_W = 6;
  localparam int FEAT_W = 6;
  localparam int FEAT_CNT_W = FEAT_W + 1;
  localparam int SAMPLE_W = 16;
  localparam int DIM_W = 4;
  localparam int DIM_STEP = 16;
  localparam int ROWS_W = 32;
  localparam int BAG_LEN_W = 32;
  localparam int SERIAL_W = 3;
  localparam int JOB_TAG_W = 32;
  localparam int STAMP_W = 64;

  // Descriptor ring and table array
  localparam int DESC_BYTES = 64;
  localparam int TABLE_ENTRY_BYTES = 64;

  // Control reads (ARID bit 6 set, port 0)
  localparam int CTRL_TAG_W = 4;
  localparam int CTRL_REQS = 4;
  localparam int CTRL_REQ_W = 2;
  localparam logic [CTRL_REQ_W-1:0] CREQ_CMD = 2'd0;
  localparam logic [CTRL_REQ_W-1:0] CREQ_OFFSETS = 2'd1;
  localparam logic [CTRL_REQ_W-1:0] CREQ_INDICES = 2'd2;
  localparam logic [CTRL_REQ_W-1:0] CREQ_WEIGHTS = 2'd3;
  localparam int CTRL_MAX_BEATS = 16;

  // Reorder buffer and row requests
  localparam int ROB_ENTRIES = 256;
  localparam int ROB_ENTRY_W = $clog2(ROB_ENTRIES);
  localparam int ROB_LINES = 256;
  localparam int ROW_BEATS_MAX = 17;
  localparam int ROW_BEATS_W = 5;
  localparam int REL_BEATS = 3;
  localparam int REL_GRAN_W = 2;

  // Pooling
  localparam int POOL_LANES = 64;
  localparam int NUM_ACC = 4;
  localparam int ACC_W = $clog2(NUM_ACC);
  localparam int CHUNK_W = 2;
  localparam int RECIP_TABLE_MAX = 32;

  // Output
  localparam int OUT_LANES = 16;
  localparam int OUT_SLOT_WORDS = 4096;
  localparam int OUT_BEAT_W = 8;
  localparam int WR_BURST_MAX = 16;
  localparam int WR_OUTSTANDING = 32;

  // floating point
  localparam int FP_ADD_STAGES = 4;
  localparam int FP_MUL_STAGES = 3;
  localparam int BF16_MUL_STAGES = 2;
  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;
  localparam logic [31:0] FP32_ONE = 32'h3f80_0000;

  // Enumerations
  typedef enum logic [2:0] {
    FMT_FP32 = 3'd0,
    FMT_FP16 = 3'd1,
    FMT_BF16 = 3'd2,
    FMT_INT8 = 3'd3,
    FMT_INT4 = 3'd4
  } fmt_e;

  typedef enum logic [1:0] {
    MODE_SUM  = 2'd0,
    MODE_MEAN = 2'd1,
    MODE_WSUM = 2'd2
  } mode_e;

  // Error codes, lower code wins within one bag
  typedef enum logic [2:0] {
    ERR_NONE         = 3'd0,
    ERR_DESC         = 3'd1,
    ERR_DESC_INVALID = 3'd2,
    ERR_OFFSET       = 3'd3,
    ERR_IDX_RANGE    = 3'd4,
    ERR_RD           = 3'd5,
    ERR_ECC_UE       = 3'd6,
    ERR_WR           = 3'd7
  } err_e;

  localparam int ERR_KINDS = 7;

  // Job token, command processor to index fetch and output writer
  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic                rejected;
    err_e                err;
    logic [SAMPLE_W-1:0] batch;
    logic [FEAT_W-1:0]   last_feature;
    logic [DIM_W-1:0]    dim;
    mode_e               mode;
    logic                idx64;
    logic                out_bf16;
    logic                dense_first;
    logic                dense_bf16;
    logic                table_half;
    logic [ADDR_W-1:0]   dense_addr;
    logic [ADDR_W-1:0]   out_addr;
  } job_t;

  // Table entry as held in the index fetch table RAM
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [ROWS_W-1:0] rows;
    fmt_e              fmt;
    logic [ADDR_W-1:0] index_addr;
    logic [ADDR_W-1:0] offset_addr;
    logic [ADDR_W-1:0] weight_addr;
  } table_t;

  // Control read request and response
  typedef struct packed {
    logic [CTRL_TAG_W-1:0] tag;
    logic [ADDR_W-1:0]     addr;
    logic [AXI_LEN_W-1:0]  len;
  } creq_t;

  typedef struct packed {
    logic [CTRL_REQ_W-1:0] requester;
    logic [CTRL_TAG_W-1:0] tag;
    logic [AXI_DATA_W-1:0] data;
    logic                  err;
    logic                  last;
  } cresp_t;

  // Sample description carried with every bag, row chunk and vector
  typedef struct packed {
    logic [JOB_W-1:0]            job;
    logic [SERIAL_W-1:0]         serial;
    logic [SAMPLE_W-1:0] sample;
    logic                        last_sample;
    logic [FEAT_W-1:0]           last_feature;
    logic [DIM_W-1:0]            dim;
    logic                        out_bf16;
    logic                        dense_first;
  } smeta_t;

  // Bag token, index fetch to reorder buffer
  typedef struct packed {
    smeta_t               meta;
    logic [FEAT_W-1:0]    feature;
    fmt_e                 fmt;
    mode_e                mode;
    logic [BAG_LEN_W-1:0] rows;
    logic [31:0]          recip;
    logic                 poison;
    err_e                 err;
  } bag_t;

  // Row request, index fetch to issuer
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [ROW_BEATS_W-1:0] beats;
    logic                   poison;
    err_e                   err;
    logic [31:0]            weight;
    logic                   sb_en;
    logic [ROW_BEATS_W-1:0] sb_beat;
    logic [2:0]             sb_word;
  } rowreq_t;

  // Row piece, reorder buffer release to dequantizer
  typedef struct packed {
    smeta_t                          meta;
    logic [FEAT_W-1:0]               feature;
    fmt_e                            fmt;
    mode_e                           mode;
    logic [31:0]                     recip;
    logic                            empty;
    logic                            poison;
    err_e                            err;
    logic                            first_row;
    logic                            last_row;
    logic [CHUNK_W-1:0]              chunk;
    logic                            half;
    logic                            last_piece;
    logic [ACC_W-1:0]                acc;
    logic [31:0]                     weight;
    logic [31:0]                     scale;
    logic [31:0]                     bias;
    logic [REL_GRAN_W-1:0]           gran;
    logic [REL_BEATS*AXI_DATA_W-1:0] data;
  } rel_t;

  // Pooled vector chunk, pooling unit to scratchpad
  typedef struct packed {
    smeta_t                   meta;
    logic [FEAT_W-1:0]        feature;
    logic [CHUNK_W-1:0]       chunk;
    logic                     last_chunk;
    logic                     poison;
    err_e                     err;
    logic [POOL_LANES*16-1:0] data;
  } pvec_t;

  // Error summary of one sample
  typedef struct packed {
    logic [ERR_KINDS-1:0]  errs;
    err_e                  first_err;
    logic [FEAT_W-1:0]     first_feature;
    logic [FEAT_CNT_W-1:0] poisoned;
  } sstat_t;

  // Sample start token, scratchpad to interaction array
  typedef struct packed {
    smeta_t meta;
    sstat_t stat;
  } sample_t;

  // Job end, output writer to command processor
  typedef struct packed {
    logic [JOB_W-1:0]     job;
    logic [ERR_KINDS-1:0] errs;
    err_e                 first_err;
    logic [SAMPLE_W-1:0]  first_sample;
    logic [FEAT_W-1:0]    first_feature;
    logic [31:0]          poisoned;
    logic [STAMP_W-1:0]   end_stamp;
  } jend_t;

  // Helpers
  function automatic logic [ERR_KINDS-1:0] err_bit(err_e code);
    err_bit = (code == ERR_NONE) ? '0 : ERR_KINDS'(1) << (code - 1);
  endfunction

  function automatic int unsigned dim_value(logic [DIM_W-1:0] dim);
    dim_value = (int'(dim) + 1) * DIM_STEP;
  endfunction

  function automatic int unsigned pool_chunks(logic [DIM_W-1:0] dim);
    pool_chunks = (int'(dim) + 4) / 4;
  endfunction

endpackage
