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
  localparam int ROB_ENTRIES = 512;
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

  // flatten
  localparam int FLAT_RD_LAT = 4;

  // floating point
  localparam int FP_ADD_STAGES = 4;
  localparam int FP_MUL_STAGES = 3;
  localparam int BF16_MUL_STAGES = 2;
  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;
  localparam logic [31:0] FP32_ONE = 32'h3f80_0000;

  // scratchpad
  localparam int SPAD_RD_LAT = 4;

  // interaction array
  localparam int IA_START_DELAY = 1;
  localparam int IA_RD_REQ_STAGES = 1;
  localparam int IA_RD_CAPTURE_STAGES = 1;
  localparam int IA_COL_READ_OFFSET = 1;
  localparam int IA_FEED_STAGES = 1;
  localparam int IA_PE_INPUT_STAGES = 1;
  localparam int IA_BUS_STAGES = 1;
  localparam int IA_COMBINE_STAGES = 2 * FP_ADD_STAGES;
  localparam int IA_OUT_STAGES = 1;
  localparam int FLAT_WR_DELAY = 2;

  function automatic int ia_deskew_stages(int array_n);
    return array_n - 1;
  endfunction

  // The sequencer's T(F) x D cycles start IA_START_DELAY after the start
  // token, and the last of them carries the last operand, hence the minus one.
  function automatic int ia_latency_k(int array_n);
    return IA_START_DELAY - 1 + IA_RD_REQ_STAGES + SPAD_RD_LAT + IA_RD_CAPTURE_STAGES +
        IA_COL_READ_OFFSET + IA_FEED_STAGES + IA_PE_INPUT_STAGES + BF16_MUL_STAGES +
        FP_ADD_STAGES + IA_BUS_STAGES + IA_COMBINE_STAGES + ia_deskew_stages(array_n) +
        IA_OUT_STAGES + FLAT_WR_DELAY;
  endfunction

  localparam int IA_LATENCY_K = ia_latency_k(DEFAULT_ARRAY_N);

  // Enumerations
  typedef enum logic [2:0] {
    FMT_FP32 = 3'd0,
    FMT_FP16 = 3'd1,
    FMT_BF16 = 3'd2,
    FMT_INT8 = 3'd3,
    FMT_INT4 = 3'd4,
    FMT_FP8_E4M3 = 3'd5,
    FMT_FP8_E5M2 = 3'd6
  } fmt_e;

  // Row layout of a table format. The dim field holds D / 16 - 1. A row is
  // its payload, then for the quantized formats the FP32 scale and bias, and
  // its pitch is that size rounded up to 16 bytes.
  localparam int ROW_SIZE_W = 11;
  localparam int ROW_PITCH_W = 7;
  localparam int ROW_TRAILER_BYTES = 8;

  // The netlist checks compile this package with Icarus, which has no
  // inside operator and no enum-typed conditional, so the helpers avoid both
  function automatic logic fmt_quantized(fmt_e fmt);
    return (fmt == FMT_INT8) || (fmt == FMT_INT4);
  endfunction

  function automatic logic fmt_fp8(fmt_e fmt);
    return (fmt == FMT_FP8_E4M3) || (fmt == FMT_FP8_E5M2);
  endfunction

  function automatic logic [ROW_SIZE_W-1:0] row_payload_bytes(fmt_e fmt, logic [DIM_W-1:0] dim);
    case (fmt)
      FMT_FP32: return ROW_SIZE_W'({dim, 6'b000000}) + ROW_SIZE_W'(64);
      FMT_FP16, FMT_BF16: return ROW_SIZE_W'({dim, 5'b00000}) + ROW_SIZE_W'(32);
      FMT_INT4: return ROW_SIZE_W'({dim, 3'b000}) + ROW_SIZE_W'(8);
      default: return ROW_SIZE_W'({dim, 4'b0000}) + ROW_SIZE_W'(16);
    endcase
  endfunction

  function automatic logic [ROW_SIZE_W-1:0] row_bytes(fmt_e fmt, logic [DIM_W-1:0] dim);
    return row_payload_bytes(fmt, dim) + (fmt_quantized(fmt) ? ROW_SIZE_W'(ROW_TRAILER_BYTES) : '0);
  endfunction

  function automatic logic [ROW_PITCH_W-1:0] row_pitch_units(fmt_e fmt, logic [DIM_W-1:0] dim);
    return ROW_PITCH_W'((row_bytes(fmt, dim) + ROW_SIZE_W'(15)) >> 4);
  endfunction

  // 16-byte granules of row data in one released piece (32 FP32 elements or 64 of the others)
  function automatic logic [2:0] piece_gran_shift(fmt_e fmt);
    case (fmt)
      FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return 3'd2;
      FMT_INT4: return 3'd1;
      default: return 3'd3;
    endcase
  endfunction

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
    logic                hot_lookup;
    logic                backward;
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
    fmt_e                   fmt;
    logic [DIM_W-1:0]       dim;
    logic                   hot_lookup;
    logic [ROW_BEATS_W-1:0] beats;
    logic                   poison;
    err_e                   err;
    logic [31:0]            weight;
    logic                   sb_en;
    logic [ROW_BEATS_W-1:0] sb_beat;
    logic [2:0]             sb_word;
  } rowreq_t;

  // Piece control, carried from the reorder buffer through pooling
  typedef struct packed {
    smeta_t             meta;
    logic [FEAT_W-1:0]  feature;
    fmt_e               fmt;
    mode_e              mode;
    logic [31:0]        recip;
    logic               empty;
    logic               poison;
    err_e               err;
    logic               first_row;
    logic               last_row;
    logic [CHUNK_W-1:0] chunk;
    logic               half;
    logic [ACC_W-1:0]   acc;
    logic [31:0]        weight;
  } pctl_t;

  // Row piece, reorder buffer release to dequantizer
  typedef struct packed {
    pctl_t                           ctl;
    logic                            last_piece;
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

  // Dequantizer and pooling
  localparam int DEQ_STAGES = 1 + FP_MUL_STAGES + FP_ADD_STAGES;
  localparam int POOL_STAGES = 2 * FP_MUL_STAGES + FP_ADD_STAGES + 2;
  localparam int POOL_GROUPS = POOL_LANES / DIM_STEP;

  typedef struct packed {
    pctl_t                    ctl;
    logic [POOL_LANES*32-1:0] data;
  } dpiece_t;

  // Lanes of a chunk that hold elements below D, and one half of them for FP32
  function automatic logic [POOL_LANES-1:0] pool_lane_mask(
      logic [DIM_W-1:0] dim, logic [CHUNK_W-1:0] chunk, logic fp32, logic half);
    logic [POOL_LANES-1:0] mask;
    for (int g = 0; g < POOL_GROUPS; g++) begin
      mask[g*DIM_STEP+:DIM_STEP] = {DIM_STEP{int'(chunk) * POOL_GROUPS + g <= int'(dim)}};
    end
    if (fp32) begin
      mask &= half ? {{(POOL_LANES / 2) {1'b1}}, {(POOL_LANES / 2) {1'b0}}}
                   : {{(POOL_LANES / 2) {1'b0}}, {(POOL_LANES / 2) {1'b1}}};
    end
    return mask;
  endfunction

  // A build of fewer lanes keeps the bottom lanes of both halves of the chunk,
  // so FP32 pieces of either half still land in built lanes.
  function automatic int pool_lane_position(int lanes, int lane);
    return (lane < lanes / 2) ? lane : POOL_LANES / 2 + lane - lanes / 2;
  endfunction

  // Chunk lane mask of the built lanes, packed from bit 0
  function automatic logic [POOL_LANES-1:0] pool_built_mask(int lanes, logic [POOL_LANES-1:0] mask);
    pool_built_mask = '0;
    for (int lane = 0; lane < lanes; lane++) begin
      pool_built_mask[lane] = mask[pool_lane_position(lanes, lane)];
    end
  endfunction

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

  // Finished sample, flatten unit to output writer
  typedef struct packed {
    logic    slot;
    sample_t sample;
  } osample_t;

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

  // issue and reorder buffer
  localparam int RD_PORT_W = 1;
  localparam int RD_ID_W = 6;
  localparam int ROB_PORT_BEATS = 512;
  localparam int ROB_BEAT_W = $clog2(ROB_PORT_BEATS);
  localparam int ROB_BANKS = 4;
  localparam int ROB_BANK_W = $clog2(ROB_BANKS);
  localparam int ROB_BANK_DEPTH = ROB_PORT_BEATS / ROB_BANKS;
  localparam int ROB_BANK_ADDR_W = $clog2(ROB_BANK_DEPTH);
  localparam int ROB_SLOTS = 4;
  localparam int ROB_BAG_QUEUE = 256;
  localparam int ROB_SLOT_W = $clog2(ROB_SLOTS);
  localparam int ROB_BURSTS_W = 2;
  localparam int ROB_PIECE_W = 3;
  localparam int ROB_SB_W = 64;
  localparam int ROB_CTL_BURSTS_W = 3;
  localparam int ROB_MULT_DRAIN = POOL_STAGES;
  localparam int ROW_SEQ_W = BAG_LEN_W + 4;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_BEAT_W = $clog2(PAGE_BEATS);

  // ID-table write for an accepted read address. A direct read carries its
  // landing tag in entry and the landing beat of its first beat in beat.
  typedef struct packed {
    logic                   ctl;
    logic                   direct;
    logic [RD_ID_W-1:0]     id;
    logic [ROB_ENTRY_W-1:0] entry;
    logic [ROB_BEAT_W-1:0]  beat;
    logic                   sb_en;
    logic [ROW_BEATS_W-1:0] sb_count;
    logic [2:0]             sb_word;
  } rob_burst_t;

  // Row-table entry and data-store space returned to the issuer
  typedef struct packed {
    logic                   data;
    logic [RD_PORT_W-1:0]   port;
    logic [ROW_BEATS_W-1:0] beats;
  } rob_free_t;


  // Pinned hot-row cache
  localparam int DEFAULT_HOT_SETS = 256;
  localparam int DEFAULT_HOT_WAYS = 4;
  localparam int DEFAULT_HOT_BEATS = 1024;
  localparam int HOT_BEATS_MAX = 1024;
  localparam int HOT_BEAT_W = $clog2(HOT_BEATS_MAX);
  localparam int HOT_BANKS = ROB_BANKS;
  localparam int HOT_BANK_ADDR_W = HOT_BEAT_W - ROB_BANK_W;
  localparam int HOT_CODEWORDS = AXI_DATA_W / 64;
  localparam int HOT_SB_W = 64;
  localparam int HOT_TAG_ADDR_W = ADDR_W - 4;
  localparam int HOT_LIST_ENTRY_BYTES = 16;
  localparam int HOT_COUNTER_W = 32;

  // Descriptor kinds, any other value is rejected
  localparam int KIND_W = 8;
  localparam logic [KIND_W-1:0] KIND_GATHER = 8'd0;
  localparam logic [KIND_W-1:0] KIND_PIN = 8'd1;
  localparam logic [KIND_W-1:0] KIND_UNPIN = 8'd2;
  localparam logic [KIND_W-1:0] KIND_UNPIN_ALL = 8'd3;
  localparam logic [KIND_W-1:0] KIND_BACKWARD = 8'd4;

  typedef enum logic [1:0] {
    HOT_JOB_PIN       = 2'd0,
    HOT_JOB_UNPIN     = 2'd1,
    HOT_JOB_UNPIN_ALL = 2'd2
  } hot_job_e;

  // Completion entries hold one more error kind than the gather pipeline
  // carries, because HOT_FULL only arises in pin jobs.
  localparam int CQ_ERR_KINDS = ERR_KINDS + 1;
  localparam int CQ_ERR_W = 4;
  localparam logic [CQ_ERR_W-1:0] CQ_ERR_HOT_FULL = 4'd8;

  // Tag entry, bit 0 is the row address bit 4
  typedef struct packed {
    logic                      parity;
    logic [HOT_BEAT_W-1:0]     beat;
    logic [DIM_W-1:0]          dim;
    fmt_e                      fmt;
    logic [HOT_TAG_ADDR_W-1:0] addr;
  } hot_tag_t;

  // Row request after the lookup
  typedef struct packed {
    rowreq_t               req;
    logic                  hit;
    logic [HOT_BEAT_W-1:0] beat;
    logic [HOT_SB_W-1:0]   sb;
  } hotreq_t;

  // Pin or unpin job, command processor to fill engine
  typedef struct packed {
    hot_job_e            kind;
    logic [SAMPLE_W-1:0] count;
    logic [ADDR_W-1:0]   list_addr;
  } hotjob_t;

  // Pin or unpin job end, fill engine to command processor
  typedef struct packed {
    logic [CQ_ERR_KINDS-1:0] errs;
    logic [CQ_ERR_W-1:0]     first_err;
    logic [SAMPLE_W-1:0]     first_entry;
    logic [SAMPLE_W:0]       failed;
  } hotend_t;

  // Error injection into the next data codeword, side-RAM codeword or tag entry
  typedef enum logic [1:0] {
    HOT_INJ_DATA = 2'd0,
    HOT_INJ_SIDE = 2'd1,
    HOT_INJ_TAG  = 2'd2
  } hot_inj_e;

  typedef struct packed {
    logic [2:0] word;
    hot_inj_e   target;
    logic       two;
    logic [6:0] bit1;
    logic [6:0] bit0;
  } hot_inject_t;

  // Counters, in register order
  typedef enum logic [2:0] {
    HOT_CNT_LOOKUPS     = 3'd0,
    HOT_CNT_HITS        = 3'd1,
    HOT_CNT_ENTRIES     = 3'd2,
    HOT_CNT_BEATS       = 3'd3,
    HOT_CNT_CORRECTED   = 3'd4,
    HOT_CNT_UNCORRECTED = 3'd5,
    HOT_CNT_PARITY      = 3'd6,
    HOT_CNT_UPDATED     = 3'd7
  } hot_cnt_e;

  localparam int HOT_COUNTERS = 8;

  // Set of a row address: bits 47:4 folded by XOR, slice by slice from bit 4
  function automatic logic [HOT_TAG_ADDR_W-1:0] hot_set_fold(logic [HOT_TAG_ADDR_W-1:0] addr,
                                                               int set_w);
    logic [HOT_TAG_ADDR_W-1:0] folded;

    // Fold into a local, because Icarus, which compiles this package for the
    // netlist checks, drops an indexed XOR-assign to the function's name
    folded = '0;
    for (int bit_index = 0; bit_index < HOT_TAG_ADDR_W; bit_index++) begin
      folded[bit_index%set_w] = folded[bit_index%set_w] ^ addr[bit_index];
    end
    return folded;
  endfunction

  // Backward scatter-add
  localparam int DEFAULT_GRAD_WORDS = 128;
  localparam int DEFAULT_GRAD_SETS = 64;
  localparam int DEFAULT_GRAD_WAYS = 4;
  localparam int GRAD_WORDS_MAX = 128;
  localparam int GRAD_WORD_W = $clog2(GRAD_WORDS_MAX);
  localparam int GRAD_LANES = 64;
  localparam int GRAD_WORD_BITS = GRAD_LANES * 32;
  localparam int GRAD_CODEWORDS = GRAD_WORD_BITS / 64;
  localparam int GRAD_TAG_ADDR_W = ADDR_W - 6;
  localparam int GRAD_ROW_BEATS_MAX = 16;
  localparam int GRAD_COUNTER_W = 32;

  // Landing tag of a direct read: bit 8 set for a destination row, clear for a dY vector
  localparam int GRAD_TAG_W = ROB_ENTRY_W;
  localparam int GRAD_TAG_ROW = GRAD_TAG_W - 1;

  // Counters, in register order
  typedef enum logic [2:0] {
    GRAD_CNT_CONTRIB     = 3'd0,
    GRAD_CNT_MERGED      = 3'd1,
    GRAD_CNT_ROWS        = 3'd2,
    GRAD_CNT_GROUPS      = 3'd3,
    GRAD_CNT_CORRECTED   = 3'd4,
    GRAD_CNT_UNCORRECTED = 3'd5,
    GRAD_CNT_STALLS      = 3'd6,
    GRAD_CNT_HOLDS       = 3'd7
  } grad_cnt_e;

  localparam int GRAD_COUNTERS = 8;

  // Direct read, gradient unit to issuer
  typedef struct packed {
    logic [RD_PORT_W-1:0]   port;
    logic [ADDR_W-1:0]      addr;
    logic [ROW_BEATS_W-1:0] beats;
    logic [GRAD_TAG_W-1:0]  tag;
    logic [ROB_BEAT_W-1:0]  beat;
  } drd_t;

  // Direct read beat, reorder buffer to gradient unit, one per port
  typedef struct packed {
    logic [GRAD_TAG_W-1:0] tag;
    logic [ROB_BEAT_W-1:0] beat;
    logic                  err;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } dbeat_t;

  // Row write beat, gradient unit to output writer and to the cache. The
  // address, beat count, sample and feature are valid with first.
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [ROW_BEATS_W-1:0] beats;
    logic [SAMPLE_W-1:0]    sample;
    logic [FEAT_W-1:0]      feature;
    logic                   first;
    logic                   last;
    logic [AXI_DATA_W-1:0]  data;
  } gwbeat_t;

  // Backward job status, gradient unit to output writer after the last row
  typedef struct packed {
    logic [ERR_KINDS-1:0] errs;
    err_e                 first_err;
    logic [SAMPLE_W-1:0]  first_sample;
    logic [FEAT_W-1:0]    first_feature;
    logic [31:0]          poisoned;
  } gend_t;

  // Group entry in allocation order, read by the flush engine
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0] addr;
    logic [GRAD_WORD_W-1:0]     word;
    logic [SAMPLE_W-1:0]        sample;
    logic [FEAT_W-1:0]          feature;
  } grad_entry_t;

  // Read latencies of the entry list and of a decoded accumulator word
  localparam int GRAD_LIST_RD_LAT = 1;
  localparam int GRAD_ACC_RD_LAT = 3;

  // Injection into the next accumulator word written
  typedef struct packed {
    logic [4:0] codeword;
    logic       two;
    logic [6:0] bit1;
    logic [6:0] bit0;
  } grad_inject_t;

  // Set of a destination row: address bits 47:6 folded by XOR, slice by slice
  // from bit 6. The cache's fold of the zero-extended bits gives exactly that.
  function automatic logic [GRAD_TAG_ADDR_W-1:0] grad_set_fold(
      logic [GRAD_TAG_ADDR_W-1:0] addr, int set_w);
    return GRAD_TAG_ADDR_W'(hot_set_fold(HOT_TAG_ADDR_W'(addr), set_w));
  endfunction

  // Accumulator words of a row of D elements
  function automatic logic [2:0] grad_row_words(logic [DIM_W-1:0] dim);
    return 3'(dim >> 2) + 3'd1;
  endfunction

  // Beats of a dY vector: D elements of 4 or 2 bytes, rounded up to 64 bytes
  function automatic logic [ROW_BEATS_W-1:0] grad_dy_beats(logic [DIM_W-1:0] dim, logic bf16);
    return bf16 ? ROW_BEATS_W'((int'(dim) >> 1) + 1) : ROW_BEATS_W'(int'(dim) + 1);
  endfunction

  // Row-table allocation, issuer to reorder buffer. A hit row (hot) has its
  // first beat in the cache's data store, a miss in its port's line store.
  localparam int ROB_FIRST_BEAT_W = (HOT_BEAT_W > ROB_BEAT_W) ? HOT_BEAT_W : ROB_BEAT_W;

  typedef struct packed {
    logic [ROB_ENTRY_W-1:0]      entry;
    logic [RD_PORT_W-1:0]        port;
    logic                        hot;
    logic [ROB_FIRST_BEAT_W-1:0] beat;
    logic [ROW_BEATS_W-1:0]      beats;
    logic [REL_GRAN_W-1:0]       gran;
    logic [ROB_BURSTS_W-1:0]     bursts;
    logic                        poison;
    err_e                        err;
    logic [31:0]                 weight;
    logic [HOT_SB_W-1:0]         sb;
  } rob_alloc_t;

  // Selected piece before its data are read
  typedef struct packed {
    pctl_t                 ctl;
    logic                  last_piece;
    logic [REL_GRAN_W-1:0] gran;
  } rob_piece_t;

  // Data-store read of a selected piece. A hit piece checks the codewords
  // from gran * 2 up to check_end, counted from the first beat read.
  localparam int ROB_CHECK_W = $clog2(REL_BEATS * HOT_CODEWORDS + 1);

  typedef struct packed {
    logic                        hot;
    logic [RD_PORT_W-1:0]        port;
    logic [ROB_ENTRY_W-1:0]      entry;
    logic [ROB_FIRST_BEAT_W-1:0] beat;
    logic [1:0]                  reads;
    logic                        sb;
    logic [ROB_CHECK_W-1:0]      check_end;
  } rob_rd_t;

  // Helpers
  function automatic logic [ERR_KINDS-1:0] err_bit(err_e code);
    err_bit = (code == ERR_NONE) ? '0 : ERR_KINDS'(1) << (code - 1);
  endfunction

  // Keep the lower of two error codes, ignoring ERR_NONE
  function automatic err_e err_first(err_e held, err_e incoming);
    if (held == ERR_NONE) return incoming;
    if (incoming == ERR_NONE) return held;
    if (incoming < held) return incoming;
    return held;
  endfunction

  // Add one feature's error to a sample summary, lowest feature first
  function automatic sstat_t sstat_add_err(sstat_t stat, logic [FEAT_W-1:0] feature, err_e err);
    sstat_add_err = stat;
    if (err != ERR_NONE) begin
      sstat_add_err.errs = stat.errs | err_bit(err);
      if (stat.first_err == ERR_NONE || feature < stat.first_feature) begin
        sstat_add_err.first_err = err;
        sstat_add_err.first_feature = feature;
      end else if (feature == stat.first_feature) begin
        sstat_add_err.first_err = err_first(stat.first_err, err);
      end
    end
  endfunction

  function automatic int unsigned dim_value(logic [DIM_W-1:0] dim);
    dim_value = (int'(dim) + 1) * DIM_STEP;
  endfunction

  // Chunks of POOL_LANES elements in a row of D elements
  function automatic int unsigned pool_chunks(logic [DIM_W-1:0] dim);
    pool_chunks = (int'(dim) >> $clog2(POOL_GROUPS)) + 1;
  endfunction

endpackage
