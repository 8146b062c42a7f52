// Hot-row cache testbench

module tb_hot;
  import fsh_pkg::*;

  parameter int HOT_SETS = DEFAULT_HOT_SETS;
  parameter int HOT_WAYS = DEFAULT_HOT_WAYS;
  parameter int HOT_BEATS = DEFAULT_HOT_BEATS;
  parameter int D_MAX = DEFAULT_D_MAX;

  localparam int SET_W = $clog2(HOT_SETS);
  localparam int TAG_W = 62;
  localparam int CODEWORD_W = 72;
  localparam int MAX_ERRORS = 30;
  localparam longint TIMEOUT_CYCLES = 400_000;
  localparam int RANDOM_ROUNDS = 60;
  localparam int HOLD_CYCLES = 400;
  localparam longint LIST_REGION = 64'h0000_0070_0000_0000;
  localparam longint ROW_REGION = 64'h0000_0001_0000_0000;
  localparam longint HIGH_REGION = 64'h0000_ffff_ff00_0000;

  typedef logic [AXI_DATA_W-1:0] line_t;
  typedef longint unsigned u64_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design under test
  logic idx_hot_row_valid;
  logic hot_idx_row_ready;
  rowreq_t idx_hot_row;
  logic hot_issue_row_valid;
  logic issue_hot_row_ready;
  hotreq_t hot_issue_row;
  logic [HOT_BANKS-1:0] rob_hot_rd_en;
  logic [HOT_BANKS-1:0][HOT_BANK_ADDR_W-1:0] rob_hot_rd_addr;
  logic [HOT_BANKS-1:0][HOT_CODEWORDS-1:0] rob_hot_rd_check;
  logic [HOT_BANKS-1:0][AXI_DATA_W-1:0] hot_rob_rd_data;
  logic [HOT_BANKS-1:0] hot_rob_rd_ue;
  logic cmd_hot_job_valid;
  logic hot_cmd_job_ready;
  hotjob_t cmd_hot_job;
  logic hot_cmd_end_valid;
  hotend_t hot_cmd_end;
  logic hot_cmd_creq_valid;
  logic cmd_hot_creq_ready;
  creq_t hot_cmd_creq;
  logic rob_ctl_resp_valid;
  cresp_t rob_ctl_resp;
  logic [HOT_COUNTERS-1:0][HOT_COUNTER_W-1:0] hot_cmd_count;
  logic [HOT_COUNTERS-1:0] cmd_hot_count_clear;
  logic cmd_hot_inject_arm;
  hot_inject_t cmd_hot_inject;
  logic hot_cmd_inject_done;
  logic grad_hot_upd_valid;
  gwbeat_t grad_hot_upd;

  fsh_hot #(
      .HOT_SETS (HOT_SETS),
      .HOT_WAYS (HOT_WAYS),
      .HOT_BEATS(HOT_BEATS),
      .D_MAX    (D_MAX)
  ) u_dut (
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
      .cmd_hot_job_valid  (cmd_hot_job_valid),
      .hot_cmd_job_ready  (hot_cmd_job_ready),
      .cmd_hot_job        (cmd_hot_job),
      .hot_cmd_end_valid  (hot_cmd_end_valid),
      .hot_cmd_end        (hot_cmd_end),
      .hot_cmd_creq_valid (hot_cmd_creq_valid),
      .cmd_hot_creq_ready (cmd_hot_creq_ready),
      .hot_cmd_creq       (hot_cmd_creq),
      .rob_ctl_resp_valid (rob_ctl_resp_valid),
      .rob_ctl_resp       (rob_ctl_resp),
      .hot_cmd_count      (hot_cmd_count),
      .cmd_hot_count_clear(cmd_hot_count_clear),
      .cmd_hot_inject_arm (cmd_hot_inject_arm),
      .cmd_hot_inject     (cmd_hot_inject),
      .hot_cmd_inject_done(hot_cmd_inject_done)
  );

  // Cycle count and errors
  longint cycle;
  int errors;
  string phase;

  always @(posedge clk) cycle <= cycle + 1;

  // The unit's row ready rises one cycle after reset
  int cycles_out_of_reset;

  always @(posedge clk) cycles_out_of_reset <= rst_n ? cycles_out_of_reset + 1 : 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR hot: [%0d %s] %s", cycle, phase, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > TIMEOUT_CYCLES) begin
      fail("watchdog: cycle limit reached");
      $display("FAIL hot: %0d errors", errors);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios reached, counted from the model's decisions

  typedef enum int {
    CASE_LOOKUP_OFF,
    CASE_LOOKUP_POISONED,
    CASE_HIT_FP32,
    CASE_HIT_FP16,
    CASE_HIT_BF16,
    CASE_HIT_INT8,
    CASE_HIT_INT4,
    CASE_HIT_E4M3,
    CASE_HIT_E5M2,
    CASE_MISS,
    CASE_MISS_NEAR,
    CASE_TAG_PARITY_MISS,
    CASE_TAG_PARITY_BESIDE_HIT,
    CASE_SIDE_CORRECTED,
    CASE_SIDE_UNCORRECTED,
    CASE_DATA_CORRECTED,
    CASE_DATA_UNCORRECTED,
    CASE_DATA_FLIP_UNCHECKED,
    CASE_PADDING_READ,
    CASE_PIN_NEW,
    CASE_PIN_ODD_BEATS,
    CASE_PIN_ACROSS_4K,
    CASE_PIN_OVER_16_BEATS,
    CASE_STORE_EXACTLY_FULL,
    CASE_WAY_AFTER_UNPIN,
    CASE_WAY_AFTER_FAILURE,
    CASE_DUP_ADJACENT,
    CASE_DUP_EARLIER_JOB,
    CASE_DUP_SAME_JOB,
    CASE_DUP_FAILED,
    CASE_FULL_NO_WAY,
    CASE_FULL_NO_ROOM,
    CASE_INVALID_UNALIGNED,
    CASE_INVALID_HIGH_ADDR,
    CASE_INVALID_FORMAT,
    CASE_INVALID_DIM_RANGE,
    CASE_INVALID_DIM_STEP,
    CASE_ROW_RD_ERR,
    CASE_ROW_RD_ERR_SPLIT,
    CASE_LIST_RD_ERR_PIN,
    CASE_LIST_ACROSS_4K,
    CASE_LIST_OVER_16_BEATS,
    CASE_UNPIN_CLEARS,
    CASE_UNPIN_NOT_PINNED,
    CASE_UNPIN_NEAR,
    CASE_UNPIN_INVALID,
    CASE_LIST_RD_ERR_UNPIN,
    CASE_UNPIN_ALL,
    CASE_TAG_FLIP_ONE,
    CASE_TAG_FLIP_TWO,
    CASE_SIDE_FLIP_ONE,
    CASE_SIDE_FLIP_TWO,
    CASE_DATA_FLIP_ONE,
    CASE_DATA_FLIP_TWO,
    CASE_DATA_FLIP_PADDED_ROW,
    CASE_FLIP_BEYOND_ITEM,
    CASE_FLIP_SAME_BIT,
    CASE_INJECT_RESERVED,
    CASE_CLEAR_WHILE_COUNTING,
    CASE_LOOKUP_FIRST_READY,
    CASE_RESET_MID_PIN,
    CASE_COUNT
  } case_e;

  longint unsigned reached[CASE_COUNT];

  function automatic void note(case_e scenario);
    reached[scenario]++;
  endfunction

  // Why a scenario cannot occur on this build, or an empty string
  function automatic string unreachable(case_e scenario);
    int longest;
    longest = (48 + 4 * D_MAX + 63) / 64;
    if (scenario == CASE_PIN_OVER_16_BEATS && longest <= CTRL_MAX_BEATS)
      return $sformatf("D_MAX %0d gives rows of at most %0d beats", D_MAX, longest);
    return "";
  endfunction

  // Print every count and fail on a reachable one that stayed zero
  function automatic void report_cases();
    for (int c = 0; c < CASE_COUNT; c++) begin
      case_e scenario;
      string name;
      string reason;
      scenario = case_e'(c);
      name = scenario.name();
      while (name.len() < 28) name = {name, " "};
      reason = unreachable(scenario);
      if (reason != "") begin
        $display("hot: case %s %0d, cannot occur: %s", name, reached[c], reason);
        continue;
      end
      $display("hot: case %s %0d", name, reached[c]);
      if (reached[c] == 0) fail($sformatf("case %s never reached", scenario.name()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Memory image

  line_t mem[u64_t];
  bit mem_err[u64_t];
  int mem_hold[u64_t];

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < AXI_DATA_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic line_t mem_line(u64_t line);
    if (!mem.exists(line)) mem[line] = random_line();
    return mem[line];
  endfunction

  function automatic void mem_write_byte(u64_t addr, logic [7:0] value);
    line_t value_line;
    value_line = mem_line(addr >> 6);
    value_line[(addr%64)*8+:8] = value;
    mem[addr>>6] = value_line;
  endfunction

  function automatic logic [7:0] mem_read_byte(u64_t addr);
    line_t value_line;
    value_line = mem_line(addr >> 6);
    return value_line[(addr%64)*8+:8];
  endfunction

  function automatic void mem_write(u64_t addr, int bytes, logic [63:0] value);
    for (int b = 0; b < bytes; b++) mem_write_byte(addr + u64_t'(b), value[b*8+:8]);
  endfunction

  function automatic logic [63:0] mem_read64(u64_t addr);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[b*8+:8] = mem_read_byte(addr + u64_t'(b));
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Rows

  typedef struct {
    u64_t addr;
    int   fmt;
    int   dim;
  } row_s;

  function automatic int payload_bytes(int fmt, int dim);
    case (fmt)
      0: return 4 * dim;
      1, 2: return 2 * dim;
      4: return dim / 2;
      default: return dim;
    endcase
  endfunction

  function automatic bit quantized(int fmt);
    return fmt == 3 || fmt == 4;
  endfunction

  function automatic int size_bytes(int fmt, int dim);
    return payload_bytes(fmt, dim) + (quantized(fmt) ? 8 : 0);
  endfunction

  function automatic int pitch_bytes(int fmt, int dim);
    return (size_bytes(fmt, dim) + 15) / 16 * 16;
  endfunction

  function automatic int row_beats(row_s row);
    return (int'(row.addr % 64) + size_bytes(row.fmt, row.dim) + 63) / 64;
  endfunction

  function automatic int row_span(row_s row);
    int beats;
    beats = row_beats(row);
    return beats + beats % 2;
  endfunction

  function automatic int set_of(u64_t addr);
    logic [HOT_TAG_ADDR_W-1:0] folded;
    folded = hot_set_fold(addr[47:4], SET_W);
    return int'(folded[SET_W-1:0]);
  endfunction

  function automatic bit entry_valid(row_s row);
    if (row.addr % 16 != 0 || row.addr >= (u64_t'(1) << 48)) return 0;
    if (row.fmt > 6) return 0;
    if (row.dim % 16 != 0 || row.dim < 16 || row.dim > D_MAX) return 0;
    return 1;
  endfunction

  function automatic int random_fmt();
    return $urandom_range(6);
  endfunction

  function automatic int random_dim();
    int top;
    top = D_MAX / 16;
    if ($urandom_range(3) == 0) return 16 * $urandom_range(top, 1);
    return 16 * $urandom_range((top < 4) ? top : 4, 1);
  endfunction

  // Row i of a table at base
  function automatic row_s table_row(u64_t base, int fmt, int dim, u64_t index);
    row_s row;
    row.addr = base + index * u64_t'(pitch_bytes(fmt, dim));
    row.fmt  = fmt;
    row.dim  = dim;
    return row;
  endfunction

  // Random row, sometimes placed at the end of a 4 KB page or in a given set
  function automatic row_s random_row(int want_set = -1);
    row_s row;
    u64_t base;
    int tries;
    row.fmt = random_fmt();
    row.dim = random_dim();
    tries   = 0;
    do begin
      base = ($urandom_range(7) == 0) ? HIGH_REGION : ROW_REGION;
      base = base + (u64_t'($urandom_range(4095)) << 12);
      if ($urandom_range(3) == 0) base = base + 4096 - u64_t'(16 * $urandom_range(8, 1));
      else base = base + u64_t'(16 * $urandom_range(255));
      row.addr = base;
      tries++;
    end while (want_set >= 0 && set_of(row.addr) != want_set && tries < 20000);
    if (want_set >= 0 && set_of(row.addr) != want_set) fail("no row address found for a set");
    return row;
  endfunction

  function automatic logic [63:0] row_sb(row_s row);
    if (!quantized(row.fmt)) return '0;
    return mem_read64(row.addr + u64_t'(payload_bytes(row.fmt, row.dim)));
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(row_s row, int beat);
    hot_tag_t tag;
    tag.addr   = row.addr[47:4];
    tag.fmt    = fmt_e'(row.fmt);
    tag.dim    = DIM_W'(row.dim / 16 - 1);
    tag.beat   = HOT_BEAT_W'(beat);
    tag.parity = 1'b0;
    tag.parity = ^tag;
    return TAG_W'(tag);
  endfunction

  function automatic bit tag_matches(logic [TAG_W-1:0] stored, row_s row);
    hot_tag_t tag;
    tag = hot_tag_t'(stored);
    return tag.addr == row.addr[47:4] && tag.fmt == fmt_e'(row.fmt) &&
        tag.dim == DIM_W'(row.dim / 16 - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the cache

  typedef struct {
    bit valid;
    bit taken;
    logic [TAG_W-1:0] tag;
    bit quant;
    logic [63:0] sb;
    int side_flips;
    bit unpinned;
    bit failed;
  } way_s;

  way_s ways[HOT_SETS][HOT_WAYS];
  int fill;
  line_t store[HOT_BEATS];
  bit store_known[HOT_BEATS];
  bit store_padding[HOT_BEATS];
  logic [CODEWORD_W-1:0] store_flip[int];
  longint unsigned count[HOT_COUNTERS];

  // Expected job result and control reads
  hotend_t expect_end;
  int expect_reads[u64_t];
  u64_t list_first_line;
  int list_lines;
  int job_rows_read;

  // Armed injection, as the register holds it
  bit arm;
  hot_inject_t inject;
  int expect_done;
  int seen_done;
  bit data_flip_pending;
  int data_flip_first_beat;
  u64_t data_flip_line0;

  function automatic void model_reset();
    for (int s = 0; s < HOT_SETS; s++)
    for (int w = 0; w < HOT_WAYS; w++) begin
      ways[s][w].valid = 0;
      ways[s][w].taken = 0;
      ways[s][w].unpinned = 0;
      ways[s][w].failed = 0;
    end
    fill = 0;
    for (int b = 0; b < HOT_BEATS; b++) store_known[b] = 0;
    store_flip.delete();
    for (int c = 0; c < HOT_COUNTERS; c++) count[c] = 0;
    expect_reads.delete();
  endfunction

  function automatic int valid_entries();
    int n;
    n = 0;
    for (int s = 0; s < HOT_SETS; s++) for (int w = 0; w < HOT_WAYS; w++) n += ways[s][w].valid;
    return n;
  endfunction

  function automatic logic [CODEWORD_W-1:0] inject_mask(int width);
    logic [CODEWORD_W-1:0] mask;
    mask = '0;
    if (int'(inject.bit0) < width) mask[inject.bit0] = 1'b1;
    if (inject.two && int'(inject.bit1) < width) mask[inject.bit1] = 1'b1;
    return mask;
  endfunction

  function automatic void record_failure(int position, int code);
    expect_end.failed++;
    expect_end.errs[code-1] = 1'b1;
    if (expect_end.first_err == 0) begin
      expect_end.first_err   = CQ_ERR_W'(code);
      expect_end.first_entry = SAMPLE_W'(position);
    end
  endfunction

  function automatic void expect_lines(u64_t line0, int lines);
    for (int l = 0; l < lines; l++) begin
      u64_t line;
      line = line0 + u64_t'(l);
      expect_reads[line] = expect_reads.exists(line) ? expect_reads[line] + 1 : 1;
    end
  endfunction

  // Read a list entry from the memory image
  function automatic row_s list_entry(u64_t list_addr, int position, output bit beat_failed);
    row_s row;
    u64_t entry_addr;
    entry_addr = list_addr + u64_t'(16 * position);
    beat_failed = mem_err.exists(entry_addr >> 6);
    row.addr = mem_read64(entry_addr);
    row.fmt = int'(mem_read_byte(entry_addr + 8));
    row.dim = int'({mem_read_byte(entry_addr + 11), mem_read_byte(entry_addr + 10)});
    return row;
  endfunction

  // Count the checks that an invalid entry fails
  function automatic void note_invalid(row_s row);
    if (row.addr % 16 != 0) note(CASE_INVALID_UNALIGNED);
    if (row.addr >= (u64_t'(1) << 48)) note(CASE_INVALID_HIGH_ADDR);
    if (row.fmt > 6) note(CASE_INVALID_FORMAT);
    if (row.dim < 16 || row.dim > D_MAX) note(CASE_INVALID_DIM_RANGE);
    if (row.dim % 16 != 0) note(CASE_INVALID_DIM_STEP);
  endfunction

  function automatic void note_flip(int width, case_e one, case_e two);
    case (flip_count(width))
      0: note(CASE_FLIP_BEYOND_ITEM);
      1: note(one);
      default: note(two);
    endcase
    if (inject.two && inject.bit0 == inject.bit1 && int'(inject.bit0) < width) note(CASE_FLIP_SAME_BIT);
  endfunction

  function automatic bit same_row(row_s a, row_s b);
    return a.addr == b.addr && a.fmt == b.fmt && a.dim == b.dim;
  endfunction

  function automatic int flip_count(int width);
    return $countones(inject_mask(CODEWORD_W) & ((CODEWORD_W'(1) << width) - 1));
  endfunction

  // Take a pin, unpin or unpin-all job into the model
  function automatic void model_job(hotjob_t job);
    int tag_flip_used;
    int side_flip_used;
    row_s previous;
    bit previous_valid;
    expect_end = '0;
    expect_reads.delete();
    job_rows_read = 0;
    data_flip_pending = 0;
    list_first_line = u64_t'(job.list_addr) >> 6;
    list_lines = 0;
    tag_flip_used = 0;
    side_flip_used = 0;

    if (job.kind == HOT_JOB_UNPIN_ALL) begin
      note(CASE_UNPIN_ALL);
      for (int s = 0; s < HOT_SETS; s++)
      for (int w = 0; w < HOT_WAYS; w++) begin
        ways[s][w].valid = 0;
        ways[s][w].unpinned = 0;
        ways[s][w].failed = 0;
      end
      fill = 0;
      return;
    end

    list_lines = (int'(job.count) * 16 + 63) / 64;
    expect_lines(list_first_line, list_lines);
    if (list_first_line % 64 + u64_t'(list_lines) > 64) note(CASE_LIST_ACROSS_4K);
    if (list_lines > CTRL_MAX_BEATS) note(CASE_LIST_OVER_16_BEATS);
    previous_valid = 0;

    for (int position = 0; position < int'(job.count); position++) begin
      row_s row;
      bit beat_failed;
      int set;
      int way;
      bit duplicate;
      row = list_entry(u64_t'(job.list_addr), position, beat_failed);
      if (beat_failed) begin
        note(job.kind == HOT_JOB_UNPIN ? CASE_LIST_RD_ERR_UNPIN : CASE_LIST_RD_ERR_PIN);
        record_failure(position, ERR_RD);
        previous_valid = 0;
        continue;
      end
      if (!entry_valid(row)) begin
        if (job.kind == HOT_JOB_UNPIN) note(CASE_UNPIN_INVALID);
        else note_invalid(row);
        record_failure(position, ERR_DESC_INVALID);
        previous_valid = 0;
        continue;
      end
      set = set_of(row.addr);

      // Unpin clears every matching valid entry
      if (job.kind == HOT_JOB_UNPIN) begin
        bit cleared;
        bit near;
        cleared = 0;
        near = 0;
        for (int w = 0; w < HOT_WAYS; w++) begin
          if (ways[set][w].valid && tag_matches(ways[set][w].tag, row)) begin
            ways[set][w].valid = 0;
            ways[set][w].unpinned = 1;
            cleared = 1;
          end else if (ways[set][w].valid && ways[set][w].tag[HOT_TAG_ADDR_W-1:0] == row.addr[47:4]) begin
            near = 1;
          end
        end
        if (cleared) note(CASE_UNPIN_CLEARS);
        else note(near ? CASE_UNPIN_NEAR : CASE_UNPIN_NOT_PINNED);
        continue;
      end

      // Duplicates of valid or taken ways change nothing
      duplicate = 0;
      for (int w = 0; w < HOT_WAYS; w++)
      if ((ways[set][w].valid || ways[set][w].taken) && tag_matches(ways[set][w].tag, row)) begin
        duplicate = 1;
        if (!ways[set][w].taken) note(CASE_DUP_EARLIER_JOB);
        else if (ways[set][w].valid) note(CASE_DUP_SAME_JOB);
        else note(CASE_DUP_FAILED);
      end
      if (duplicate && previous_valid && same_row(row, previous)) note(CASE_DUP_ADJACENT);
      previous = row;
      previous_valid = 1;
      if (duplicate) continue;

      // Lowest free way and room in the data store
      way = -1;
      for (int w = HOT_WAYS - 1; w >= 0; w--)
      if (!ways[set][w].valid && !ways[set][w].taken) way = w;
      if (way < 0 || fill + row_span(row) > HOT_BEATS) begin
        note(way < 0 ? CASE_FULL_NO_WAY : CASE_FULL_NO_ROOM);
        record_failure(position, CQ_ERR_HOT_FULL);
        continue;
      end
      if (ways[set][way].unpinned) note(CASE_WAY_AFTER_UNPIN);
      if (ways[set][way].failed) note(CASE_WAY_AFTER_FAILURE);
      ways[set][way].unpinned = 0;
      ways[set][way].failed = 0;

      // Allocate, read and copy the row
      begin
        u64_t line0;
        bit row_failed;
        bit split;
        int first;
        line0 = row.addr >> 6;
        first = fill;
        fill += row_span(row);
        if (fill == HOT_BEATS) note(CASE_STORE_EXACTLY_FULL);
        expect_lines(line0, row_beats(row));
        job_rows_read++;
        row_failed = 0;
        for (int b = 0; b < row_beats(row); b++) if (mem_err.exists(line0 + u64_t'(b))) row_failed = 1;
        split = line0 % 64 + u64_t'(row_beats(row)) > 64 || row_beats(row) > CTRL_MAX_BEATS;
        ways[set][way].taken = 1;
        ways[set][way].tag = tag_of(row, first);
        ways[set][way].quant = quantized(row.fmt);
        ways[set][way].sb = row_sb(row);
        ways[set][way].side_flips = 0;
        if (row_failed) begin
          note(split ? CASE_ROW_RD_ERR_SPLIT : CASE_ROW_RD_ERR);
          ways[set][way].failed = 1;
          record_failure(position, ERR_RD);
          continue;
        end
        ways[set][way].valid = 1;
        note(CASE_PIN_NEW);
        if (row_beats(row) % 2 != 0) note(CASE_PIN_ODD_BEATS);
        if (line0 % 64 + u64_t'(row_beats(row)) > 64) note(CASE_PIN_ACROSS_4K);
        if (row_beats(row) > CTRL_MAX_BEATS) note(CASE_PIN_OVER_16_BEATS);
        for (int b = 0; b < row_span(row); b++) begin
          store[first+b] = (b < row_beats(row)) ? mem_line(line0 + u64_t'(b)) : '0;
          store_known[first+b] = 1;
          store_padding[first+b] = b >= row_beats(row);
          for (int k = 0; k < HOT_CODEWORDS; k++) store_flip.delete((first + b) * HOT_CODEWORDS + k);
        end

        // Armed injections land on the first row written
        if (arm && inject.target == HOT_INJ_TAG && tag_flip_used == 0) begin
          ways[set][way].tag ^= inject_mask(TAG_W)[TAG_W-1:0];
          tag_flip_used = 1;
          note_flip(TAG_W, CASE_TAG_FLIP_ONE, CASE_TAG_FLIP_TWO);
        end
        if (arm && inject.target == HOT_INJ_SIDE && side_flip_used == 0 && quantized(row.fmt)) begin
          ways[set][way].side_flips = $countones(inject_mask(CODEWORD_W));
          side_flip_used = 1;
          note_flip(CODEWORD_W, CASE_SIDE_FLIP_ONE, CASE_SIDE_FLIP_TWO);
        end
        if (arm && inject.target == HOT_INJ_DATA && !data_flip_pending && expect_done == 0) begin
          data_flip_pending = 1;
          data_flip_first_beat = first;
          data_flip_line0 = line0;
          note_flip(CODEWORD_W, CASE_DATA_FLIP_ONE, CASE_DATA_FLIP_TWO);
          if (row_beats(row) % 2 != 0) note(CASE_DATA_FLIP_PADDED_ROW);
        end
      end
    end
    if (tag_flip_used || side_flip_used || data_flip_pending) expect_done = 1;
    if (arm && inject.target == hot_inj_e'(2'd3) && job_rows_read > 0) note(CASE_INJECT_RESERVED);
  endfunction

  // Free the ways of failed rows once the job has ended
  function automatic void model_job_end();
    for (int s = 0; s < HOT_SETS; s++) for (int w = 0; w < HOT_WAYS; w++) ways[s][w].taken = 0;
  endfunction

  // Expected result of one row request
  function automatic hotreq_t model_lookup(rowreq_t request);
    hotreq_t result;
    row_s row;
    int set;
    int hit_way;
    bit parity_miss;
    bit near;
    hot_tag_t hit_tag;
    result.req  = request;
    result.hit  = 1'b0;
    result.beat = '0;
    result.sb   = '0;
    if (!request.hot_lookup) note(CASE_LOOKUP_OFF);
    else if (request.poison) note(CASE_LOOKUP_POISONED);
    if (!request.hot_lookup || request.poison) return result;
    if (cycles_out_of_reset <= 1) note(CASE_LOOKUP_FIRST_READY);
    if (cmd_hot_count_clear != '0) note(CASE_CLEAR_WHILE_COUNTING);

    count[HOT_CNT_LOOKUPS]++;
    row.addr = u64_t'(request.addr);
    row.fmt = int'(request.fmt);
    row.dim = (int'(request.dim) + 1) * 16;
    set = set_of(row.addr);
    hit_way = -1;
    parity_miss = 0;
    near = 0;
    for (int w = 0; w < HOT_WAYS; w++) begin
      if (!ways[set][w].valid) continue;
      if (^ways[set][w].tag) begin
        parity_miss = 1;
        continue;
      end
      if (tag_matches(ways[set][w].tag, row)) begin
        if (hit_way >= 0) fail("testbench: two ways match one row");
        else hit_way = w;
      end else if (ways[set][w].tag[HOT_TAG_ADDR_W-1:0] == row.addr[47:4]) begin
        near = 1;
      end
    end
    if (parity_miss) begin
      count[HOT_CNT_PARITY]++;
      note(hit_way < 0 ? CASE_TAG_PARITY_MISS : CASE_TAG_PARITY_BESIDE_HIT);
    end
    if (hit_way < 0 && !parity_miss) note(near ? CASE_MISS_NEAR : CASE_MISS);
    if (hit_way < 0) return result;

    count[HOT_CNT_HITS]++;
    note(case_e'(int'(CASE_HIT_FP32) + row.fmt));
    if (ways[set][hit_way].quant && ways[set][hit_way].side_flips >= 2) begin
      count[HOT_CNT_UNCORRECTED]++;
      note(CASE_SIDE_UNCORRECTED);
      result.req.poison = 1'b1;
      result.req.err = ERR_ECC_UE;
      return result;
    end
    if (ways[set][hit_way].quant && ways[set][hit_way].side_flips == 1) begin
      count[HOT_CNT_CORRECTED]++;
      note(CASE_SIDE_CORRECTED);
    end
    hit_tag = hot_tag_t'(ways[set][hit_way].tag);
    result.hit  = 1'b1;
    result.beat = hit_tag.beat;
    result.sb   = ways[set][hit_way].quant ? ways[set][hit_way].sb : '0;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Control read responder

  typedef struct {
    logic [CTRL_TAG_W-1:0] tag;
    u64_t line0;
    int beats;
    int sent;
    longint ready_at;
  } burst_s;

  burst_s bursts[$];
  int creq_ready_pct = 70;
  int resp_gap_pct = 20;
  int lat_min = 1;
  int lat_max = 30;
  int noise_pct = 10;
  bit job_active;
  bit job_window;
  longint job_end_cycle;
  int reads_seen;
  int beats_sent;
  int row_beats_sent;
  int hold_count;
  int interleaved;
  logic [CTRL_TAG_W-1:0] last_tag;

  function automatic bit tag_outstanding(logic [CTRL_TAG_W-1:0] tag);
    foreach (bursts[i]) if (bursts[i].tag == tag) return 1;
    return 0;
  endfunction

  // Accept and check control reads
  always @(posedge clk) begin
    if (rst_n && hot_cmd_creq_valid && cmd_hot_creq_ready) begin
      burst_s burst;
      u64_t line0;
      int hold;
      line0 = u64_t'(hot_cmd_creq.addr) >> 6;
      reads_seen++;
      check(job_active, $sformatf("control read %h with no job active", hot_cmd_creq.addr));
      check(hot_cmd_creq.addr[5:0] == 0, $sformatf(
            "control read %h not 64-byte aligned", hot_cmd_creq.addr));
      check(int'(hot_cmd_creq.len) < CTRL_MAX_BEATS, $sformatf(
            "control read %h of %0d beats", hot_cmd_creq.addr, int'(hot_cmd_creq.len) + 1));
      check((line0 % 64) + u64_t'(hot_cmd_creq.len) < 64, $sformatf(
            "control read %h of %0d beats crosses 4 KB", hot_cmd_creq.addr, int'(hot_cmd_creq.len) + 1
            ));
      check(!tag_outstanding(hot_cmd_creq.tag), $sformatf(
            "control read %h uses tag %0d, which is outstanding", hot_cmd_creq.addr, hot_cmd_creq.tag));
      burst.tag = hot_cmd_creq.tag;
      burst.line0 = line0;
      burst.beats = int'(hot_cmd_creq.len) + 1;
      burst.sent = 0;
      hold = 0;
      for (int b = 0; b < burst.beats; b++) begin
        u64_t line;
        line = line0 + u64_t'(b);
        if (expect_reads.exists(line) && expect_reads[line] > 0) expect_reads[line]--;
        else fail($sformatf("control read of line %h that the job does not need", line << 6));
        if (mem_hold.exists(line)) hold = mem_hold[line];
      end
      if (hold > 0) hold_count++;
      burst.ready_at = cycle + longint'($urandom_range(lat_max, lat_min)) + longint'(hold);
      bursts.push_back(burst);
    end
  end

  // Return one beat a cycle from any burst that is due, so tags interleave
  always @(negedge clk) begin
    rob_ctl_resp_valid <= 1'b0;
    rob_ctl_resp <= cresp_t'(0);
    cmd_hot_creq_ready <= rst_n && ($urandom_range(99) < creq_ready_pct);
    if (!rst_n) begin
      bursts.delete();
    end else begin
      int due[$];
      due.delete();
      foreach (bursts[i]) if (bursts[i].ready_at <= cycle) due.push_back(i);
      if (due.size() > 0 && $urandom_range(99) >= resp_gap_pct) begin
        int i;
        cresp_t beat;
        u64_t line;
        bit is_list;
        i = due[$urandom_range(due.size()-1)];
        line = bursts[i].line0 + u64_t'(bursts[i].sent);
        is_list = line >= list_first_line && line < list_first_line + u64_t'(list_lines);
        beat.requester = CREQ_CMD;
        beat.tag = bursts[i].tag;
        beat.data = mem_line(line);
        beat.err = mem_err.exists(line);
        beat.last = bursts[i].sent == bursts[i].beats - 1;
        if (beats_sent > 0 && beat.tag != last_tag && bursts[i].sent > 0) interleaved++;
        last_tag = beat.tag;
        rob_ctl_resp_valid <= 1'b1;
        rob_ctl_resp <= beat;
        beats_sent++;
        if (!is_list) row_beats_sent++;

        // The first row beat written takes an armed data flip
        if (!is_list && data_flip_pending && !beat.err) begin
          int beat_index;
          beat_index = (data_flip_first_beat + int'(line - data_flip_line0)) * HOT_CODEWORDS +
              int'(inject.word);
          store_flip[beat_index] = inject_mask(CODEWORD_W);
          data_flip_pending = 0;
        end
        bursts[i].sent++;
        if (bursts[i].sent == bursts[i].beats) bursts.delete(i);
      end else if ($urandom_range(99) < noise_pct) begin
        // Beats of other requesters, and of the command processor while idle
        cresp_t beat;
        beat.requester = CTRL_REQ_W'($urandom_range(CTRL_REQS - 1, 1));
        if (!job_window && !job_active && cycle > job_end_cycle + 2 && $urandom_range(1) == 0)
          beat.requester = CREQ_CMD;
        beat.tag = CTRL_TAG_W'($urandom);
        beat.data = random_line();
        beat.err = 1'($urandom);
        beat.last = 1'($urandom);
        rob_ctl_resp_valid <= 1'b1;
        rob_ctl_resp <= beat;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job monitor

  int ends_seen;

  always @(posedge clk) begin
    if (!rst_n) job_active <= 1'b0;
    if (rst_n && cmd_hot_job_valid && hot_cmd_job_ready) begin
      check(!job_active, "job accepted while another is active");
      job_active <= 1'b1;
    end
    if (rst_n && hot_cmd_end_valid) begin
      ends_seen++;
      check(job_active, "job end with no job active");
      check(bursts.size() == 0, $sformatf("job end with %0d control reads outstanding", bursts.size()));
      check(hot_cmd_end == expect_end, $sformatf(
            "job end errs %h first %0d at %0d failed %0d, expected errs %h first %0d at %0d failed %0d",
            hot_cmd_end.errs,
            hot_cmd_end.first_err,
            hot_cmd_end.first_entry,
            hot_cmd_end.failed,
            expect_end.errs,
            expect_end.first_err,
            expect_end.first_entry,
            expect_end.failed
            ));
      foreach (expect_reads[line])
      if (expect_reads[line] != 0) fail($sformatf("line %h never read by the job", line << 6));
      job_active <= 1'b0;
      job_end_cycle <= cycle;
    end
    if (rst_n && hot_cmd_inject_done) begin
      seen_done++;
      check(arm, "inject done while not armed");
    end
  end

  // Clear ARM on done, as the register does
  always @(posedge clk) if (hot_cmd_inject_done) arm <= 1'b0;

  // ---------------------------------------------------------------------------
  // Row request driver and checker

  rowreq_t send_q[$];
  hotreq_t expect_q[$];
  int valid_pct = 80;
  int issue_ready_pct = 70;
  int lookups_sent;
  int lookups_out;
  int hits_out;
  int stalls;
  bit out_was_stalled;
  hotreq_t out_held;

  always @(negedge clk) issue_hot_row_ready <= $urandom_range(99) < issue_ready_pct;

  task automatic drive_rows();
    while (send_q.size() > 0) begin
      @(negedge clk);
      if ($urandom_range(99) < valid_pct) begin
        idx_hot_row_valid = 1'b1;
        idx_hot_row = send_q.pop_front();
        do @(posedge clk); while (!(hot_idx_row_ready && rst_n));
        #1;
        idx_hot_row_valid = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && idx_hot_row_valid && hot_idx_row_ready) begin
      expect_q.push_back(model_lookup(idx_hot_row));
      lookups_sent++;
    end
    if (rst_n && out_was_stalled) begin
      check(hot_issue_row_valid, "row request withdrawn while stalled");
      check(hot_issue_row == out_held, "row request changed while stalled");
    end
    out_was_stalled <= rst_n && hot_issue_row_valid && !issue_hot_row_ready;
    out_held <= hot_issue_row;
    if (rst_n && hot_issue_row_valid && !issue_hot_row_ready) stalls++;
    if (rst_n && hot_issue_row_valid && issue_hot_row_ready) begin
      hotreq_t expected;
      hotreq_t seen;
      lookups_out++;
      seen = hot_issue_row;
      if (expect_q.size() == 0) begin
        fail($sformatf("row request %h passed with none expected", seen.req.addr));
      end else begin
        bit ok;
        expected = expect_q.pop_front();
        ok = seen.req == expected.req && seen.hit == expected.hit;
        if (expected.hit) ok = ok && seen.beat == expected.beat && seen.sb == expected.sb;
        else if (expected.req.err != ERR_ECC_UE) ok = ok && seen.sb == '0;
        if (seen.hit) hits_out++;
        check(ok, $sformatf(
              "row %h fmt %0d dim %0d: hit %b beat %0d sb %h poison %b err %0d, expected hit %b beat %0d sb %h poison %b err %0d",
              seen.req.addr,
              seen.req.fmt,
              seen.req.dim,
              seen.hit,
              seen.beat,
              seen.sb,
              seen.req.poison,
              seen.req.err,
              expected.hit,
              expected.beat,
              expected.sb,
              expected.req.poison,
              expected.req.err
              ));
      end
    end
  end

  function automatic rowreq_t make_request(row_s row, bit lookup);
    rowreq_t request;
    request.addr = ADDR_W'(row.addr);
    request.fmt = fmt_e'(row.fmt);
    request.dim = DIM_W'(row.dim / 16 - 1);
    request.hot_lookup = lookup;
    request.beats = ROW_BEATS_W'(row_beats(row));
    request.poison = 1'b0;
    request.err = ERR_NONE;
    request.weight = $urandom;
    request.sb_en = quantized(row.fmt);
    request.sb_beat = ROW_BEATS_W'($urandom);
    request.sb_word = 3'($urandom);
    return request;
  endfunction

  function automatic rowreq_t poisoned_request(row_s row);
    rowreq_t request;
    request = make_request(row, 1'b1);
    request.poison = 1'b1;
    case ($urandom_range(2))
      0: request.err = ERR_OFFSET;
      1: request.err = ERR_IDX_RANGE;
      default: request.err = ERR_RD;
    endcase
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Data-store reader and checker

  typedef struct {
    int beat;
    logic [HOT_CODEWORDS-1:0] check;
  } read_s;

  read_s read_q[$];
  bit bank_read[HOT_BANKS];
  read_s bank_last[HOT_BANKS];
  bit bank_pending[HOT_BANKS];
  int reads_done;
  int reads_ue;
  int reads_corrected;

  function automatic int codeword_flips(int beat, int k);
    if (!store_flip.exists(beat * HOT_CODEWORDS + k)) return 0;
    return $countones(store_flip[beat*HOT_CODEWORDS+k]);
  endfunction

  // Compare one bank's output with the model, and count the read once
  function automatic void check_bank(int bank, read_s read, bit count_it);
    logic [AXI_DATA_W-1:0] data;
    bit ue;
    data = hot_rob_rd_data[bank];
    ue = 0;
    for (int k = 0; k < HOT_CODEWORDS; k++) begin
      int flips;
      flips = codeword_flips(read.beat, k);
      if (flips < 2 && data[k*64+:64] !== store[read.beat][k*64+:64]) begin
        fail($sformatf(
             "data-store beat %0d codeword %0d (check %b, flips %0d): %h, expected %h",
             read.beat,
             k,
             read.check[k],
             flips,
             data[k*64+:64],
             store[read.beat][k*64+:64]
             ));
      end
      if (read.check[k] && flips >= 2) ue = 1;
      if (count_it && read.check[k] && flips == 1) begin
        count[HOT_CNT_CORRECTED]++;
        reads_corrected++;
        note(CASE_DATA_CORRECTED);
      end
      if (count_it && read.check[k] && flips >= 2) begin
        count[HOT_CNT_UNCORRECTED]++;
        note(CASE_DATA_UNCORRECTED);
      end
      if (count_it && !read.check[k] && flips > 0) note(CASE_DATA_FLIP_UNCHECKED);
    end
    if (count_it && store_padding[read.beat]) note(CASE_PADDING_READ);
    if (count_it && ue) reads_ue++;
    check(hot_rob_rd_ue[bank] === ue, $sformatf(
          "data-store beat %0d check %b: ue %b, expected %b", read.beat, read.check, hot_rob_rd_ue[bank], ue
          ));
  endfunction

  bit hold_check_en;

  always @(posedge clk) begin
    for (int b = 0; b < HOT_BANKS; b++) begin
      if (!rst_n) begin
        bank_pending[b] <= 0;
        bank_read[b] <= 0;
      end else begin
        if (bank_pending[b]) check_bank(b, bank_last[b], 1);
        else if (bank_read[b] && hold_check_en) check_bank(b, bank_last[b], 0);
        bank_pending[b] <= 0;
        if (!hold_check_en) bank_read[b] <= 0;
        if (rob_hot_rd_en[b]) begin
          read_s read;
          read.beat = int'(rob_hot_rd_addr[b]) * HOT_BANKS + b;
          read.check = rob_hot_rd_check[b];
          bank_last[b] <= read;
          bank_pending[b] <= 1;
          bank_read[b] <= 1;
          reads_done++;
        end
      end
    end
  end

  task automatic drive_reads();
    while (read_q.size() > 0) begin
      bit used[HOT_BANKS];
      @(negedge clk);
      rob_hot_rd_en = '0;
      for (int b = 0; b < HOT_BANKS; b++) used[b] = 0;
      if ($urandom_range(99) < 75) begin
        int taken;
        taken = 0;
        while (read_q.size() > 0 && taken < HOT_BANKS) begin
          int bank;
          bank = read_q[0].beat % HOT_BANKS;
          if (used[bank]) break;
          used[bank] = 1;
          rob_hot_rd_en[bank] = 1'b1;
          rob_hot_rd_addr[bank] = HOT_BANK_ADDR_W'(read_q[0].beat / HOT_BANKS);
          rob_hot_rd_check[bank] = read_q[0].check;
          void'(read_q.pop_front());
          taken++;
          if ($urandom_range(3) == 0) break;
        end
      end
    end
    @(negedge clk);
    rob_hot_rd_en = '0;
  endtask

  // Codewords that hold elements of a row, per beat of its span
  function automatic logic [HOT_CODEWORDS-1:0] element_mask(row_s row, int beat);
    logic [HOT_CODEWORDS-1:0] mask;
    int first_byte;
    int end_byte;
    first_byte = int'(row.addr % 64);
    end_byte = first_byte + payload_bytes(row.fmt, row.dim);
    for (int k = 0; k < HOT_CODEWORDS; k++) begin
      int lo;
      lo = beat * 64 + k * 8;
      mask[k] = lo + 8 > first_byte && lo < end_byte;
    end
    return mask;
  endfunction

  // Queue reads of every beat of a pinned row
  function automatic void queue_row_reads(row_s row, int first, int mask_mode);
    for (int b = 0; b < row_span(row); b++) begin
      read_s read;
      read.beat = first + b;
      case (mask_mode)
        0: read.check = element_mask(row, b);
        1: read.check = '1;
        default: read.check = HOT_CODEWORDS'($urandom);
      endcase
      read_q.push_back(read);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence helpers

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Compare the counters with the model
  task automatic check_counters(string where);
    for (int c = 0; c < HOT_COUNTERS; c++) begin
      longint unsigned expected;
      case (c)
        HOT_CNT_ENTRIES: expected = longint'(valid_entries());
        HOT_CNT_BEATS: expected = longint'(fill);
        default: expected = count[c];
      endcase
      check(longint'(hot_cmd_count[c]) == expected, $sformatf(
            "%s: counter %s is %0d, expected %0d", where, hot_cnt_e'(c), hot_cmd_count[c], expected));
    end
  endtask

  task automatic arm_inject(hot_inj_e target, int bit0, int bit1, bit two, int word = 0);
    @(negedge clk);
    inject.word = 3'(word);
    inject.target = target;
    inject.two = two;
    inject.bit0 = 7'(bit0);
    inject.bit1 = 7'(bit1);
    cmd_hot_inject = inject;
    cmd_hot_inject_arm = 1'b1;
    arm = 1;
    seen_done = 0;
    expect_done = 0;
  endtask

  always @(negedge clk) cmd_hot_inject_arm = arm;

  // Write a list of entries at a 64-byte aligned address
  function automatic void write_list(u64_t list_addr, row_s rows[$]);
    foreach (rows[i]) begin
      u64_t entry_addr;
      entry_addr = list_addr + u64_t'(16 * i);
      mem_write(entry_addr, 8, rows[i].addr);
      mem_write(entry_addr + 8, 1, 8'(rows[i].fmt));
      mem_write(entry_addr + 9, 1, 8'($urandom));
      mem_write(entry_addr + 10, 2, 16'(rows[i].dim));
      mem_write(entry_addr + 12, 4, 32'($urandom));
    end
  endfunction

  u64_t next_list = LIST_REGION;

  function automatic u64_t new_list_addr(int entries);
    u64_t addr;
    int bytes;
    bytes = entries * 16;
    if ($urandom_range(2) == 0 && bytes > 64) begin
      // Place the list across a 4 KB boundary
      next_list = (next_list + 4095) / 4096 * 4096 + 4096;
      addr = next_list - 64 * u64_t'($urandom_range(2, 1));
    end else begin
      addr = next_list;
    end
    next_list = addr + u64_t'((bytes + 63) / 64 * 64) + 64;
    return addr;
  endfunction

  // Run one job to its end and check the result
  task automatic run_job(hot_job_e kind, row_s rows[$], u64_t list_addr = 0, int reset_after = -1);
    hotjob_t job;
    int ends_before;
    longint start;
    job.kind = kind;
    job.count = SAMPLE_W'(rows.size());
    if (kind != HOT_JOB_UNPIN_ALL) begin
      if (list_addr == 0) list_addr = new_list_addr(rows.size());
      write_list(list_addr, rows);
    end else begin
      job.count = SAMPLE_W'($urandom);
      list_addr = u64_t'($urandom) << 6;
    end
    job.list_addr = ADDR_W'(list_addr);

    job_window = 1;
    @(negedge clk);
    model_job(job);
    seen_done = 0;
    ends_before = ends_seen;
    beats_sent = 0;
    hold_check_en = 0;
    cmd_hot_job_valid = 1'b1;
    cmd_hot_job = job;
    start = cycle;
    do @(posedge clk); while (!hot_cmd_job_ready);
    #1;
    cmd_hot_job_valid = 1'b0;
    cmd_hot_job.kind = hot_job_e'($urandom);
    cmd_hot_job.count = SAMPLE_W'($urandom);
    cmd_hot_job.list_addr = {$urandom, $urandom};

    if (reset_after >= 0) begin
      while (beats_sent < reset_after && ends_seen == ends_before) @(negedge clk);
      return;
    end

    while (ends_seen == ends_before) @(negedge clk);
    @(negedge clk);
    if (ends_seen != ends_before + 1) fail("more than one job end");
    model_job_end();
    wait_cycles(3);
    job_window = 0;
    check(seen_done == expect_done, $sformatf(
          "inject done pulsed %0d times in the job, expected %0d", seen_done, expect_done));
    expect_done = 0;
    check_counters($sformatf("after %s job", kind.name()));
  endtask

  // Look up rows and check every response
  task automatic run_lookups();
    fork
      drive_rows();
    join
    while (expect_q.size() > 0) @(negedge clk);
    wait_cycles(4);
  endtask

  function automatic bit span_known(int first, int beats);
    if (first + beats > HOT_BEATS) return 0;
    for (int b = first; b < first + beats; b++) if (!store_known[b]) return 0;
    return 1;
  endfunction

  // Read back every valid entry's beats
  task automatic read_all_rows(int mask_mode);
    for (int s = 0; s < HOT_SETS; s++)
    for (int w = 0; w < HOT_WAYS; w++) begin
      if (!ways[s][w].valid || (^ways[s][w].tag)) continue;
      begin
        hot_tag_t tag;
        row_s row;
        tag = hot_tag_t'(ways[s][w].tag);
        row.addr = u64_t'(tag.addr) << 4;
        row.fmt = int'(tag.fmt);
        row.dim = (int'(tag.dim) + 1) * 16;
        if (!span_known(int'(tag.beat), row_span(row))) continue;
        queue_row_reads(row, int'(tag.beat), (mask_mode >= 0) ? mask_mode : $urandom_range(2));
      end
    end
    read_q.shuffle();
    hold_check_en = 1;
    drive_reads();
    wait_cycles(4);
    hold_check_en = 0;
  endtask

  // Request each row with and without the lookup flag, and with a different format
  function automatic void queue_lookups(row_s rows[$]);
    foreach (rows[i]) begin
      row_s other;
      send_q.push_back(make_request(rows[i], 1'b1));
      if ($urandom_range(3) == 0) send_q.push_back(make_request(rows[i], 1'b0));
      if ($urandom_range(5) == 0) send_q.push_back(poisoned_request(rows[i]));
      if ($urandom_range(5) == 0) begin
        other = rows[i];
        other.fmt = (other.fmt + 1) % 7;
        send_q.push_back(make_request(other, 1'b1));
      end
      if ($urandom_range(5) == 0 && rows[i].dim < D_MAX) begin
        other = rows[i];
        other.dim = other.dim + 16;
        send_q.push_back(make_request(other, 1'b1));
      end
    end
  endfunction

  function automatic row_s bad_entry(int kind);
    row_s row;
    row = random_row();
    case (kind)
      0: row.addr = row.addr + 8;
      1: row.addr = row.addr | (u64_t'(1) << (48 + $urandom_range(15)));
      2: row.fmt = 7 + $urandom_range(248);
      3: row.dim = 0;
      4: row.dim = D_MAX + 16 * $urandom_range(4, 1);
      default: row.dim = 16 * $urandom_range(D_MAX / 16, 1) + $urandom_range(15, 1);
    endcase
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  row_s pinned[$];

  task automatic test_first_cycle();
    row_s row;
    phase = "reset";
    $display("hot: reset with random state, access in the first cycle");
    row = random_row();
    rst_n = 1'b0;
    cmd_hot_job_valid = 1'b0;
    rob_hot_rd_en = '0;
    cmd_hot_count_clear = '0;
    cmd_hot_inject_arm = 1'b0;
    idx_hot_row_valid = 1'b0;
    wait_cycles(4);
    model_reset();

    // Present a lookup in the first cycle out of reset
    rst_n = 1'b1;
    idx_hot_row_valid = 1'b1;
    idx_hot_row = make_request(row, 1'b1);
    do @(posedge clk); while (!hot_idx_row_ready);
    #1;
    idx_hot_row_valid = 1'b0;
    while (expect_q.size() > 0) @(negedge clk);
    wait_cycles(3);
    check_counters("after reset");
  endtask

  // Odd beat counts right after reset, padding beats read as encoded zeros
  task automatic test_odd_rows();
    row_s rows[$];
    row_s row;
    phase = "odd";
    $display("hot: rows with odd beat counts after reset");
    row = table_row(ROW_REGION + 64'h4000, 2, 16, 0);
    rows.push_back(row);
    row = table_row(ROW_REGION + 64'h8000 + 16, 2, 64, 0);
    rows.push_back(row);
    row = table_row(ROW_REGION + 64'hc000 + 48, 5, 16, 0);
    rows.push_back(row);
    run_job(HOT_JOB_PIN, rows);
    read_all_rows(1);
    queue_lookups(rows);
    run_lookups();
    check_counters("after odd rows");
  endtask

  // Every format at every 16-byte offset, read back with element masks
  task automatic test_formats();
    row_s rows[$];
    phase = "formats";
    $display("hot: every format at every 16-byte offset");
    for (int fmt = 0; fmt < 7; fmt++)
    for (int offset = 0; offset < 64; offset += 16) begin
      row_s row;
      int dim;
      dim = (offset / 16 % 2 == 0) ? 16 * $urandom_range(D_MAX / 16, 1) : D_MAX;
      row = table_row(ROW_REGION + 64'h10_0000 + u64_t'(fmt) * 64'h1_0000 + u64_t'(offset), fmt, dim,
                      u64_t'($urandom_range(3)) * 4);
      rows.push_back(row);
    end
    run_job(HOT_JOB_UNPIN_ALL, pinned);
    // Split into jobs that fit the data store
    while (rows.size() > 0) begin
      row_s part[$];
      int beats;
      beats = 0;
      while (rows.size() > 0 && beats + row_span(rows[0]) <= HOT_BEATS) begin
        beats += row_span(rows[0]);
        part.push_back(rows.pop_front());
      end
      run_job(HOT_JOB_PIN, part);
      read_all_rows(0);
      read_all_rows(-1);
      queue_lookups(part);
      run_lookups();
      check_counters("after format rows");
      run_job(HOT_JOB_UNPIN_ALL, part);
    end
  endtask

  // Duplicates adjacent, far apart and after a failing first copy
  task automatic test_duplicates();
    row_s rows[$];
    row_s a;
    row_s b;
    row_s c;
    phase = "duplicates";
    $display("hot: duplicate entries in one list");
    a = random_row();
    b = random_row();
    c = random_row();
    rows.push_back(a);
    rows.push_back(a);
    rows.push_back(b);
    for (int i = 0; i < 6; i++) rows.push_back(random_row());
    rows.push_back(b);
    rows.push_back(c);
    for (int i = 0; i < 5; i++) rows.push_back(random_row());
    rows.push_back(c);
    mem_err[c.addr>>6] = 1;
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();
    read_all_rows(0);
    mem_err.delete(c.addr >> 6);

    // The row that failed pins in the next job
    rows.delete();
    rows.push_back(c);
    rows.push_back(a);
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();
    check_counters("after duplicates");
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  // A failed row's late beat must not reach a later row of its set
  task automatic test_failed_way();
    row_s rows[$];
    row_s late;
    row_s later;
    u64_t page;
    phase = "failed way";
    $display("hot: failed row across 4 KB with a held-back second burst");
    page = ROW_REGION + 64'h40_0000;
    late.addr = page + 4048;
    late.fmt = 3;
    late.dim = 64;
    if (late.dim > D_MAX) late.dim = D_MAX;
    mem_err[late.addr>>6] = 1;
    mem_hold[(late.addr>>6)+1] = HOLD_CYCLES;
    later = random_row(set_of(late.addr));
    later.fmt = 3;
    rows.push_back(late);
    rows.push_back(later);
    for (int i = 1; i < HOT_WAYS; i++) rows.push_back(random_row(set_of(late.addr)));
    rows.push_back(late);
    run_job(HOT_JOB_PIN, rows);
    mem_err.delete(late.addr >> 6);
    mem_hold.delete((late.addr >> 6) + 1);
    queue_lookups(rows);
    run_lookups();
    read_all_rows(1);
    check_counters("after failed way");
    run_job(HOT_JOB_UNPIN_ALL, rows);

    // Put the list across a 4 KB boundary and hold its second burst back, so the
    // failed row has returned long before the entries after it are taken. Its
    // way must still be taken then.
    begin
      u64_t list_addr;
      row_s first;
      first = random_row();
      first.addr = first.addr / 64 * 64;
      first.fmt = 2;
      first.dim = 16;
      rows.delete();
      rows.push_back(first);
      for (int i = 1; i < 4; i++) rows.push_back(random_row());
      rows.push_back(first);
      for (int i = 1; i < HOT_WAYS; i++) rows.push_back(random_row(set_of(first.addr)));
      rows.push_back(random_row(set_of(first.addr)));
      list_addr = new_list_addr(rows.size());
      list_addr = (list_addr + 4095) / 4096 * 4096 + 4096 - 64;
      next_list = list_addr + 4096;
      mem_err[first.addr>>6] = 1;
      mem_hold[(list_addr>>6)+1] = HOLD_CYCLES;
      run_job(HOT_JOB_PIN, rows, list_addr);
      mem_err.delete(first.addr >> 6);
      mem_hold.delete((list_addr >> 6) + 1);
      queue_lookups(rows);
      run_lookups();
      check_counters("after failed way with a late list beat");
      run_job(HOT_JOB_UNPIN_ALL, rows);
    end
  endtask

  int free_ways[HOT_SETS];

  // Row of a format and D in a set with a free way, small rows aligned to one beat
  function automatic row_s row_with_free_way(int fmt, int dim);
    row_s row;
    do begin
      row = random_row();
      row.fmt = fmt;
      row.dim = dim;
      if (dim == 16) row.addr = row.addr / 64 * 64;
    end while (free_ways[set_of(row.addr)] == 0);
    free_ways[set_of(row.addr)]--;
    return row;
  endfunction

  // A full set and a full data store
  task automatic test_full();
    row_s rows[$];
    row_s big;
    int set;
    int planned;
    phase = "full";
    $display("hot: full set and full data store");
    set = $urandom_range(HOT_SETS - 1);
    for (int i = 0; i < HOT_WAYS + 2; i++) rows.push_back(random_row(set));
    rows.push_back(random_row());
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();

    // Unpin one way, and the next pin takes it
    rows.delete();
    rows.push_back(pinned_row_of_set(set, 1));
    run_job(HOT_JOB_UNPIN, rows);
    rows.delete();
    rows.push_back(random_row(set));
    rows.push_back(random_row(set));
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();

    // Fill the data store to two beats short with large rows and rows of
    // two beats, then a large row that does not fit, a small one that fills
    // the store and a small one that does not fit. Every row gets a set with
    // a free way, so only the room can fail them.
    rows.delete();
    for (int s = 0; s < HOT_SETS; s++) begin
      free_ways[s] = 0;
      for (int w = 0; w < HOT_WAYS; w++) free_ways[s] += !ways[s][w].valid;
    end
    planned = fill;
    forever begin
      big = row_with_free_way(0, D_MAX);
      if (planned + row_span(big) > HOT_BEATS - 2) break;
      planned += row_span(big);
      rows.push_back(big);
    end
    while (planned < HOT_BEATS - 2) begin
      rows.push_back(row_with_free_way(6, 16));
      planned += 2;
    end
    rows.push_back(row_with_free_way(0, D_MAX));
    rows.push_back(row_with_free_way(6, 16));
    rows.push_back(row_with_free_way(6, 16));

    // Repeat entries so that the list takes more than one control read
    while (rows.size() <= 4 * CTRL_MAX_BEATS) rows.push_back(rows[$urandom_range(rows.size() - 1)]);
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();
    read_all_rows(-1);
    check_counters("after full store");
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  function automatic row_s pinned_row_of_set(int set, int way);
    row_s row;
    hot_tag_t tag;
    tag = hot_tag_t'(ways[set][way].tag);
    row.addr = u64_t'(tag.addr) << 4;
    row.fmt = int'(tag.fmt);
    row.dim = (int'(tag.dim) + 1) * 16;
    return row;
  endfunction

  // Entry checks and list beat errors, in pin and unpin lists
  task automatic test_entry_errors();
    row_s rows[$];
    u64_t list_addr;
    phase = "entry errors";
    $display("hot: entry checks and list beat errors");
    for (int i = 0; i < 14; i++) rows.push_back(($urandom_range(1) == 0) ? bad_entry(i % 6) : random_row());
    list_addr = new_list_addr(rows.size());
    mem_err[(list_addr>>6)+1] = 1;
    run_job(HOT_JOB_PIN, rows, list_addr);
    queue_lookups(rows);
    run_lookups();
    mem_err.delete((list_addr >> 6) + 1);
    pinned = rows;

    // Unpin half of them with errors of both kinds in the list
    rows.delete();
    foreach (pinned[i]) if (i % 2 == 0) rows.push_back(pinned[i]);
    rows.push_back(random_row());
    rows.push_back(bad_entry(2));
    for (int i = 0; i < 4; i++) rows.push_back(pinned[1]);
    list_addr = new_list_addr(rows.size());
    mem_err[list_addr>>6] = 1;
    run_job(HOT_JOB_UNPIN, rows, list_addr);
    mem_err.delete(list_addr >> 6);
    queue_lookups(pinned);
    run_lookups();
    check_counters("after entry errors");
    run_job(HOT_JOB_UNPIN_ALL, rows);
    queue_lookups(pinned);
    run_lookups();

    // Every entry check once, then unpin entries that differ only in format or D
    rows.delete();
    for (int kind = 0; kind < 6; kind++) rows.push_back(bad_entry(kind));
    rows.push_back(random_row());
    run_job(HOT_JOB_PIN, rows);
    pinned.delete();
    pinned.push_back(rows[$]);
    rows.delete();
    rows.push_back(pinned[0]);
    rows[0].fmt = (rows[0].fmt + 1 + $urandom_range(5)) % 7;
    rows.push_back(pinned[0]);
    rows[1].dim = (pinned[0].dim < D_MAX) ? pinned[0].dim + 16 : pinned[0].dim - 16;
    run_job(HOT_JOB_UNPIN, rows);
    queue_lookups(pinned);
    run_lookups();
    check_counters("after near unpin entries");
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  // Tag flips: parity miss, a moved first beat, and a flip past the entry
  task automatic test_tag_inject();
    row_s rows[$];
    row_s beside[$];
    row_s row;
    phase = "tag inject";
    $display("hot: tag injection");
    row = random_row();
    rows.push_back(row);
    arm_inject(HOT_INJ_TAG, $urandom_range(61), 0, 1'b0);
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    queue_lookups(rows);
    run_lookups();
    check_counters("after single tag flip");

    // A row of the same set hits beside the bad way
    beside.push_back(random_row(set_of(row.addr)));
    run_job(HOT_JOB_PIN, beside);
    queue_lookups(beside);
    queue_lookups(rows);
    run_lookups();
    check_counters("after a hit beside a parity error");

    // Unpin matches without parity, so the entry goes
    run_job(HOT_JOB_UNPIN, rows);
    queue_lookups(rows);
    run_lookups();

    // Two flips in the first beat field pass parity and move the row
    row = random_row();
    rows.delete();
    rows.push_back(row);
    arm_inject(HOT_INJ_TAG, 52, 53, 1'b1);
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();

    // Parity bit only, then a position past the entry
    for (int n = 0; n < 2; n++) begin
      row = random_row();
      rows.delete();
      rows.push_back(row);
      if (n == 0) arm_inject(HOT_INJ_TAG, 61, 0, 1'b0);
      else arm_inject(HOT_INJ_TAG, 62 + $urandom_range(65), 127, 1'b1);
      run_job(HOT_JOB_PIN, rows);
      queue_lookups(rows);
      run_lookups();
    end

    // Target 3 flips nothing and stays armed
    row = random_row();
    rows.delete();
    rows.push_back(row);
    arm_inject(hot_inj_e'(2'd3), 3, 0, 1'b0);
    run_job(HOT_JOB_PIN, rows);
    check(arm && cmd_hot_inject_arm, "reserved target disarmed");
    arm = 0;
    wait_cycles(2);
    queue_lookups(rows);
    run_lookups();
    check_counters("after tag injection");
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  // Side codeword flips: corrected, and uncorrectable poison
  task automatic test_side_inject();
    row_s rows[$];
    row_s row;
    phase = "side inject";
    $display("hot: scale and bias injection");
    for (int n = 0; n < 5; n++) begin
      int position;
      row = random_row();
      row.fmt = 3 + n % 2;
      rows.delete();
      rows.push_back(row);
      position = $urandom_range(71);
      case (n)
        0: arm_inject(HOT_INJ_SIDE, $urandom_range(63), 0, 1'b0);
        1: arm_inject(HOT_INJ_SIDE, 64 + $urandom_range(7), 0, 1'b0);
        2: arm_inject(HOT_INJ_SIDE, $urandom_range(31), 32 + $urandom_range(39), 1'b1);
        3: arm_inject(HOT_INJ_SIDE, 64, 71, 1'b1);
        default: arm_inject(HOT_INJ_SIDE, position, position, 1'b1);
      endcase
      run_job(HOT_JOB_PIN, rows);
      queue_lookups(rows);
      queue_lookups(rows);
      run_lookups();
      read_all_rows(0);
      check_counters($sformatf("after side flip %0d", n));
    end
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  // Data codeword flips inside and outside the row's elements
  task automatic test_data_inject();
    row_s rows[$];
    row_s row;
    phase = "data inject";
    $display("hot: data injection");
    for (int n = 0; n < 7; n++) begin
      int position;
      row = random_row();
      row.addr = (row.addr / 4096) * 4096 + 64 * $urandom_range(40) + 16 * $urandom_range(3);
      row.dim = 16 * $urandom_range((D_MAX > 64 ? 64 : D_MAX) / 16, 1);
      rows.delete();
      rows.push_back(row);
      position = $urandom_range(71);
      case (n)
        0, 3: arm_inject(HOT_INJ_DATA, $urandom_range(71), 0, 1'b0, $urandom_range(7));
        1, 4: arm_inject(HOT_INJ_DATA, $urandom_range(63), 64 + $urandom_range(7), 1'b1, $urandom_range(7));
        2, 5: arm_inject(HOT_INJ_DATA, $urandom_range(30), 31 + $urandom_range(32), 1'b1, n % 8);
        default: arm_inject(HOT_INJ_DATA, position, position, 1'b1, $urandom_range(7));
      endcase
      run_job(HOT_JOB_PIN, rows);
      read_all_rows(0);
      read_all_rows(1);
      read_all_rows(2);
      check_counters($sformatf("after data flip %0d", n));
      run_job(HOT_JOB_UNPIN_ALL, rows);
    end
  endtask

  // Clear wins over an increment, and the level counters ignore clears
  task automatic test_clear();
    row_s rows[$];
    phase = "clear";
    $display("hot: counter clears");
    for (int i = 0; i < 12; i++) begin
      rows.push_back(random_row());
      if (quantized(rows[i].fmt)) rows[i].fmt = 2;
    end
    rows[0].fmt = 3;
    arm_inject(HOT_INJ_SIDE, 5, 0, 1'b0);
    run_job(HOT_JOB_PIN, rows);
    @(negedge clk);
    cmd_hot_count_clear = '1;
    for (int c = 0; c < HOT_COUNTERS; c++)
    if (c != HOT_CNT_ENTRIES && c != HOT_CNT_BEATS) count[c] = 0;
    queue_lookups(rows);
    queue_lookups(rows);
    fork
      drive_rows();
      begin
        @(negedge clk);
        while (send_q.size() > 0 || expect_q.size() > 0) begin
          @(posedge clk);
          for (int c = 0; c < HOT_COUNTERS; c++)
          if (c != HOT_CNT_ENTRIES && c != HOT_CNT_BEATS)
            check(hot_cmd_count[c] == 0, $sformatf("counter %s counts while cleared", hot_cnt_e'(c)));
        end
      end
    join
    wait_cycles(8);
    for (int c = 0; c < HOT_COUNTERS; c++)
    if (c != HOT_CNT_ENTRIES && c != HOT_CNT_BEATS) count[c] = 0;
    cmd_hot_count_clear = '0;
    wait_cycles(2);
    check_counters("after clear");
    queue_lookups(rows);
    run_lookups();
    check_counters("after counting again");
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  // One request a cycle with the issuer always ready, in order
  // Write-update of backward job rows

  typedef struct {
    u64_t addr;
    int beats;
    line_t data[];
  } upd_s;

  int upd_hits;
  int upd_dim_misses;
  int upd_fmt_misses;
  int upd_parity_misses;
  int upd_misses;

  // Apply a row to the model: a valid FP32 entry of the row's address and D
  // with good tag parity takes the row's beats from its first beat
  function automatic void model_update(upd_s update);
    int set;
    bit parity_bad;
    bit near;
    set = set_of(update.addr);
    parity_bad = 0;
    near = 0;
    for (int w = 0; w < HOT_WAYS; w++) begin
      hot_tag_t tag;
      if (!ways[set][w].valid) continue;
      tag = hot_tag_t'(ways[set][w].tag);
      if (^ways[set][w].tag) begin
        parity_bad = 1;
        continue;
      end
      if (tag.addr != update.addr[47:4]) continue;
      if (tag.fmt == FMT_FP32 && int'(tag.dim) + 1 == update.beats) begin
        for (int k = 0; k < update.beats; k++) begin
          int beat;
          beat = int'(tag.beat) + k;
          store[beat] = update.data[k];
          store_known[beat] = 1;
          for (int cw = 0; cw < HOT_CODEWORDS; cw++) store_flip.delete(beat * HOT_CODEWORDS + cw);
        end
        count[HOT_CNT_UPDATED]++;
        upd_hits++;
        return;
      end
      near = 1;
      if (tag.fmt == FMT_FP32) upd_dim_misses++;
      else upd_fmt_misses++;
    end
    if (parity_bad && !near) upd_parity_misses++;
    else if (!near) upd_misses++;
  endfunction

  function automatic upd_s make_update(u64_t addr, int beats);
    upd_s update;
    update.addr = addr;
    update.beats = beats;
    update.data = new[beats];
    foreach (update.data[k]) update.data[k] = random_line();
    return update;
  endfunction

  // Drive rows beat by beat, back to back or with gaps, as the output writer takes them
  task automatic drive_updates(upd_s updates[$]);
    foreach (updates[i]) begin
      for (int k = 0; k < updates[i].beats; k++) begin
        @(negedge clk);
        grad_hot_upd_valid = 1'b0;
        grad_hot_upd = gwbeat_t'({$urandom, $urandom, $urandom, $urandom});
        if ($urandom_range(3) == 0) wait_cycles($urandom_range(3, 1));
        grad_hot_upd.first = k == 0;
        grad_hot_upd.last = k == updates[i].beats - 1;
        grad_hot_upd.data = updates[i].data[k];
        if (k == 0) begin
          grad_hot_upd.addr = ADDR_W'(updates[i].addr);
          grad_hot_upd.beats = ROW_BEATS_W'(updates[i].beats);
          model_update(updates[i]);
        end
        grad_hot_upd_valid = 1'b1;
      end
    end
    @(negedge clk);
    grad_hot_upd_valid = 1'b0;
    wait_cycles(6);
  endtask

  task automatic test_update();
    row_s rows[$];
    row_s flipped[$];
    upd_s updates[$];
    u64_t spare;
    int dim_max;
    phase = "update";
    $display("hot: write-update of FP32 rows");
    run_job(HOT_JOB_UNPIN_ALL, pinned);
    dim_max = (D_MAX < 256) ? D_MAX : 256;

    // FP32 rows at beat addresses, the smallest and the largest first
    for (int i = 0; i < 6; i++) begin
      row_s row;
      row = random_row();
      row.addr = row.addr / 64 * 64;
      row.fmt = 0;
      row.dim = (i == 0) ? 16 : (i == 1) ? dim_max : 16 * $urandom_range(dim_max / 16, 1);
      rows.push_back(row);
    end

    // A BF16 row at the address of an FP32 row, and one alone
    begin
      row_s row;
      row = rows[2];
      row.fmt = 2;
      rows.push_back(row);
      row = random_row();
      row.addr = row.addr / 64 * 64;
      row.fmt = 2;
      row.dim = 16 * $urandom_range(dim_max / 16, 1);
      rows.push_back(row);
    end
    run_job(HOT_JOB_PIN, rows);

    // An FP32 row whose tag takes a flip fails parity
    begin
      row_s row;
      row = random_row();
      row.addr = row.addr / 64 * 64;
      row.fmt = 0;
      row.dim = 16 * $urandom_range(dim_max / 16, 1);
      flipped.push_back(row);
      arm_inject(HOT_INJ_TAG, $urandom_range(61), 0, 1'b0);
      run_job(HOT_JOB_PIN, flipped);
    end

    // Hits, a second hit on one row, D and format mismatches, parity and plain misses
    for (int i = 0; i < 6; i++) updates.push_back(make_update(rows[i].addr, rows[i].dim / 16));
    updates.push_back(make_update(rows[4].addr, rows[4].dim / 16));
    updates.push_back(make_update(rows[3].addr, (rows[3].dim == 16) ? 2 : rows[3].dim / 16 - 1));
    updates.push_back(make_update(rows[7].addr, rows[7].dim / 16));
    updates.push_back(make_update(flipped[0].addr, flipped[0].dim / 16));
    spare = random_row().addr / 64 * 64;
    updates.push_back(make_update(spare, 1 + $urandom_range(dim_max / 16 - 1)));
    updates.shuffle();

    // The update is no pin write, so an armed data injection stays armed
    arm_inject(HOT_INJ_DATA, $urandom_range(71), 0, 1'b0, $urandom_range(7));
    drive_updates(updates);
    check(arm && seen_done == 0, "row update took the armed data injection");
    arm = 0;
    wait_cycles(2);
    check_counters("after row updates");

    // The entries stay pinned and serve the new data
    read_all_rows(1);
    read_all_rows(0);
    foreach (flipped[i]) rows.push_back(flipped[i]);
    queue_lookups(rows);
    run_lookups();
    check_counters("after lookups of updated rows");
    check(upd_hits != 0 && upd_dim_misses != 0 && upd_fmt_misses != 0 && upd_parity_misses != 0 &&
          upd_misses != 0, $sformatf(
          "update cases: %0d hits, %0d D, %0d format, %0d parity, %0d plain misses",
          upd_hits, upd_dim_misses, upd_fmt_misses, upd_parity_misses, upd_misses));
    $display("hot: %0d rows updated, misses: %0d D, %0d format, %0d parity, %0d plain", upd_hits,
             upd_dim_misses, upd_fmt_misses, upd_parity_misses, upd_misses);
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  task automatic test_stream();
    row_s rows[$];
    int first_in;
    int ready_low;
    int outputs;
    longint first_out;
    longint last_out;
    phase = "stream";
    $display("hot: back-to-back row requests");
    for (int i = 0; i < 8; i++) rows.push_back(random_row());
    run_job(HOT_JOB_PIN, rows);
    issue_ready_pct = 100;
    wait_cycles(4);
    for (int i = 0; i < 200; i++) begin
      row_s row;
      row = ($urandom_range(1) == 0) ? rows[$urandom_range(rows.size()-1)] : random_row();
      send_q.push_back(make_request(row, $urandom_range(7) != 0));
    end
    ready_low = 0;
    outputs = 0;
    first_out = -1;
    last_out = -1;
    fork
      while (send_q.size() > 0) begin
        @(negedge clk);
        idx_hot_row_valid = 1'b1;
        idx_hot_row = send_q.pop_front();
        @(posedge clk);
        if (!hot_idx_row_ready) begin
          ready_low++;
          send_q.push_front(idx_hot_row);
        end
        #1;
        idx_hot_row_valid = 1'b0;
      end
      begin
        @(negedge clk);
        while (send_q.size() > 0 || expect_q.size() > 0) begin
          @(posedge clk);
          if (hot_issue_row_valid) begin
            if (first_out < 0) first_out = cycle;
            last_out = cycle;
            outputs++;
          end
        end
      end
    join
    check(ready_low == 0, $sformatf("ready low in %0d cycles with the issuer always ready", ready_low));
    check(last_out - first_out == longint'(outputs - 1), $sformatf(
          "%0d requests passed in %0d cycles", outputs, last_out - first_out + 1));
    issue_ready_pct = 70;
    wait_cycles(4);
    check_counters("after stream");
    run_job(HOT_JOB_UNPIN_ALL, rows);
  endtask

  // Random pin and unpin jobs with errors, followed by lookups and reads
  task automatic test_random();
    row_s pool[$];
    phase = "random";
    $display("hot: random jobs");
    for (int i = 0; i < 80; i++) pool.push_back(random_row(($urandom_range(3) == 0) ? 3 : -1));
    for (int round = 0; round < RANDOM_ROUNDS; round++) begin
      row_s rows[$];
      int pick;
      hot_job_e kind;
      pick = $urandom_range(9);
      kind = (pick < 6) ? HOT_JOB_PIN : (pick < 9) ? HOT_JOB_UNPIN : HOT_JOB_UNPIN_ALL;
      for (int i = 0; i < $urandom_range(24, 1); i++) begin
        int choice;
        choice = $urandom_range(19);
        if (choice == 0) rows.push_back(bad_entry($urandom_range(5)));
        else if (choice < 4) rows.push_back(random_row());
        else rows.push_back(pool[$urandom_range(pool.size()-1)]);
      end
      foreach (rows[i]) begin
        if ($urandom_range(29) == 0) mem_err[(rows[i].addr>>6)+u64_t'($urandom_range(row_beats(rows[i]) - 1))] = 1;
        if ($urandom_range(29) == 0) mem_hold[rows[i].addr>>6] = $urandom_range(HOLD_CYCLES, 50);
      end
      lat_max = (round % 3 == 0) ? 4 : 60;
      creq_ready_pct = (round % 4 == 1) ? 100 : 60;
      begin
        u64_t list_addr;
        list_addr = new_list_addr(rows.size());
        if ($urandom_range(4) == 0) mem_err[(list_addr>>6)+u64_t'($urandom_range((rows.size() * 16 - 1) / 64))] = 1;
        $display("hot: round %0d, %s job of %0d entries", round, kind.name(), rows.size());
        run_job(kind, rows, list_addr);
      end
      mem_err.delete();
      mem_hold.delete();
      queue_lookups(pool);
      if ($urandom_range(1) == 0) begin
        fork
          run_lookups();
          read_all_rows(-1);
        join
      end else begin
        run_lookups();
        read_all_rows(-1);
      end
      check_counters($sformatf("after round %0d", round));
    end
    lat_max = 30;
    creq_ready_pct = 70;
  endtask

  // Reset while a pin job has rows in flight
  task automatic test_reset_mid_pin();
    row_s rows[$];
    row_s row;
    phase = "reset mid-pin";
    $display("hot: reset in the middle of a pin job");
    for (int i = 0; i < 20; i++) rows.push_back(random_row());
    run_job(HOT_JOB_PIN, rows);
    pinned = rows;
    rows.delete();
    for (int i = 0; i < 20; i++) rows.push_back(random_row());
    mem_hold[rows[19].addr>>6] = HOLD_CYCLES;
    run_job(HOT_JOB_PIN, rows, 0, 24);

    // Reset, then look a pinned row up in the first cycle out of reset
    if (job_active && bursts.size() > 0) note(CASE_RESET_MID_PIN);
    rst_n = 1'b0;
    cmd_hot_job_valid = 1'b0;
    idx_hot_row_valid = 1'b0;
    rob_hot_rd_en = '0;
    wait_cycles(3);
    job_window = 0;
    arm = 0;
    model_reset();
    mem_hold.delete();
    expect_q.delete();
    rst_n = 1'b1;
    idx_hot_row_valid = 1'b1;
    idx_hot_row = make_request(pinned[0], 1'b1);
    do @(posedge clk); while (!hot_idx_row_ready);
    #1;
    idx_hot_row_valid = 1'b0;
    while (expect_q.size() > 0) @(negedge clk);
    wait_cycles(3);
    check_counters("after reset in a pin job");
    foreach (rows[i]) pinned.push_back(rows[i]);
    queue_lookups(pinned);
    run_lookups();
    check_counters("after lookups following reset");

    // The cache works again
    rows.delete();
    for (int i = 0; i < 6; i++) rows.push_back(random_row());
    run_job(HOT_JOB_PIN, rows);
    queue_lookups(rows);
    run_lookups();
    read_all_rows(0);
    check_counters("after pin following reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    cycle = 0;
    errors = 0;
    ends_seen = 0;
    job_end_cycle = 0;
    phase = "start";
    idx_hot_row_valid = 1'b0;
    idx_hot_row = '0;
    cmd_hot_job_valid = 1'b0;
    cmd_hot_job = '0;
    rob_hot_rd_en = '0;
    rob_hot_rd_addr = '0;
    rob_hot_rd_check = '0;
    cmd_hot_count_clear = '0;
    cmd_hot_inject_arm = 1'b0;
    cmd_hot_inject = '0;
    grad_hot_upd_valid = 1'b0;
    grad_hot_upd = '0;
    arm = 0;
    $display("hot: sets %0d ways %0d beats %0d D_MAX %0d", HOT_SETS, HOT_WAYS, HOT_BEATS, D_MAX);

    test_first_cycle();
    test_odd_rows();
    test_formats();
    test_duplicates();
    test_failed_way();
    test_full();
    test_entry_errors();
    test_tag_inject();
    test_side_inject();
    test_data_inject();
    test_clear();
    test_update();
    test_stream();
    test_random();
    test_reset_mid_pin();

    phase = "end";
    $display("hot: %0d jobs, %0d control reads, %0d lookups (%0d hits), %0d data reads (%0d ue, %0d corrected), %0d held bursts, %0d interleaved beats, %0d stalls, %0d cycles",
             ends_seen, reads_seen, lookups_out, hits_out, reads_done, reads_ue, reads_corrected,
             hold_count, interleaved, stalls, cycle);
    check(expect_q.size() == 0, "row requests still expected at the end");
    report_cases();
    if (errors == 0) $display("PASS hot");
    else $display("FAIL hot: %0d errors", errors);
    $finish;
  end

endmodule
