// Issuer and reorder buffer testbench

`timescale 1ns / 1ps

module tb_rob;
  import fsh_pkg::*;

  parameter int NUM_RD_PORTS = 2;
  parameter int IDS_PER_PORT = 64;

  localparam int P = NUM_RD_PORTS;
  localparam int CTL_TAGS = 1 << CTRL_TAG_W;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  string phase_now = "start";

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %0d, phase %s: %s", cycle, phase_now, msg);
    if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL rob: stopped at the first error");
  endtask

  // Design under test
  logic row_valid_q;
  logic issue_hot_row_ready;
  hotreq_t row_data_q;
  logic cmd_creq_valid_q;
  logic issue_cmd_creq_ready;
  creq_t cmd_creq_q;
  logic [2:0] idx_creq_valid_q;
  logic [2:0] issue_idx_creq_ready;
  creq_t idx_creq_q[3];
  logic [P-1:0] arvalid;
  logic [P-1:0] arready_q;
  logic [P-1:0][ADDR_W-1:0] araddr;
  logic [P-1:0][AXI_ID_W-1:0] arid;
  logic [P-1:0][AXI_LEN_W-1:0] arlen;
  logic [P-1:0][2:0] arsize;
  logic [P-1:0][1:0] arburst;
  logic [P-1:0] rvalid_q;
  logic [P-1:0] rready;
  logic [P-1:0][AXI_ID_W-1:0] rid_q;
  logic [P-1:0][AXI_DATA_W-1:0] rdata_q;
  logic [P-1:0][1:0] rresp_q;
  logic [P-1:0] rlast_q;
  logic alloc_valid;
  rob_alloc_t alloc;
  logic [P-1:0] burst_valid;
  rob_burst_t [P-1:0] burst;
  logic free_valid;
  rob_free_t free;
  logic [P-1:0] id_free_valid;
  logic [P-1:0][RD_ID_W-1:0] id_free_id;
  logic ctl_valid;
  cresp_t ctl_resp;
  logic bag_valid_q;
  logic rob_idx_bag_ready;
  bag_t bag_data_q;
  logic deq_valid;
  rel_t deq_piece;
  logic pipe_en_q;
  logic [SERIAL_W-1:0] granted_out;
  logic [SERIAL_W-1:0] written_out;
  logic stray;
  logic cmd_ar_valid;
  logic [CTRL_TAG_W-1:0] cmd_ar_tag;
  logic [HOT_BANKS-1:0] hot_rd_en;
  logic [HOT_BANKS-1:0][HOT_BANK_ADDR_W-1:0] hot_rd_addr;
  logic [HOT_BANKS-1:0][HOT_CODEWORDS-1:0] hot_rd_check;
  logic [HOT_BANKS-1:0][AXI_DATA_W-1:0] hot_rd_data_q;
  logic [HOT_BANKS-1:0] hot_rd_ue_q;
  logic drd_valid_q;
  logic issue_grad_rd_ready;
  drd_t drd_q;
  logic [P-1:0] grad_beat_valid;
  dbeat_t grad_beat[P];

  fsh_issue #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hot_issue_row_valid    (row_valid_q),
      .issue_hot_row_ready    (issue_hot_row_ready),
      .hot_issue_row          (row_data_q),
      .grad_issue_rd_valid    (drd_valid_q),
      .issue_grad_rd_ready    (issue_grad_rd_ready),
      .grad_issue_rd          (drd_q),
      .cmd_issue_creq_valid   (cmd_creq_valid_q),
      .issue_cmd_creq_ready   (issue_cmd_creq_ready),
      .cmd_issue_creq         (cmd_creq_q),
      .idx_issue_creq_valid   (idx_creq_valid_q),
      .issue_idx_creq_ready   (issue_idx_creq_ready),
      .idx_issue_creq         (idx_creq_q),
      .issue_cmd_ar_valid     (cmd_ar_valid),
      .issue_cmd_ar_tag       (cmd_ar_tag),
      .m_axi_rd_arvalid       (arvalid),
      .m_axi_rd_arready       (arready_q),
      .m_axi_rd_araddr        (araddr),
      .m_axi_rd_arid          (arid),
      .m_axi_rd_arlen         (arlen),
      .m_axi_rd_arsize        (arsize),
      .m_axi_rd_arburst       (arburst),
      .issue_rob_alloc_valid  (alloc_valid),
      .issue_rob_alloc        (alloc),
      .issue_rob_burst_valid  (burst_valid),
      .issue_rob_burst        (burst),
      .rob_issue_free_valid   (free_valid),
      .rob_issue_free         (free),
      .rob_issue_id_free_valid(id_free_valid),
      .rob_issue_id_free_id   (id_free_id)
  );

  fsh_rob #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_rd_rvalid        (rvalid_q),
      .m_axi_rd_rready        (rready),
      .m_axi_rd_rid           (rid_q),
      .m_axi_rd_rdata         (rdata_q),
      .m_axi_rd_rresp         (rresp_q),
      .m_axi_rd_rlast         (rlast_q),
      .rob_ctl_resp_valid     (ctl_valid),
      .rob_ctl_resp           (ctl_resp),
      .rob_grad_beat_valid    (grad_beat_valid),
      .rob_grad_beat          (grad_beat),
      .idx_rob_bag_valid      (bag_valid_q),
      .rob_idx_bag_ready      (rob_idx_bag_ready),
      .idx_rob_bag            (bag_data_q),
      .rob_deq_valid          (deq_valid),
      .rob_deq_piece          (deq_piece),
      .pool_pipe_en           (pipe_en_q),
      .spad_rob_granted       (granted_out),
      .spad_rob_written       (written_out),
      .rob_cmd_stray          (stray),
      .rob_hot_rd_en          (hot_rd_en),
      .rob_hot_rd_addr        (hot_rd_addr),
      .rob_hot_rd_check       (hot_rd_check),
      .hot_rob_rd_data        (hot_rd_data_q),
      .hot_rob_rd_ue          (hot_rd_ue_q),
      .issue_rob_alloc_valid  (alloc_valid),
      .issue_rob_alloc        (alloc),
      .issue_rob_burst_valid  (burst_valid),
      .issue_rob_burst        (burst),
      .rob_issue_free_valid   (free_valid),
      .rob_issue_free         (free),
      .rob_issue_id_free_valid(id_free_valid),
      .rob_issue_id_free_id   (id_free_id)
  );

  // Memory contents, a hash of the byte address
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    logic [63:0] x;
    x = addr * 64'h9e37_79b9_7f4a_7c15;
    return x[47:40] ^ x[23:16] ^ addr[7:0];
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_beat(longint unsigned beat_addr);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      d[8*k+:8] = mem_byte(beat_addr * BEAT_BYTES + longint'(k));
    end
    return d;
  endfunction

  // Test knobs
  int ar_stall_pct;
  int lat_base;
  int lat_jitter;
  int pipe_stall_pct;
  int row_stall_pct;
  int bag_stall_pct;
  int write_lat;
  int ia_lat;
  bit hold_grant;
  bit hold_written;
  int ctl_pct;
  int stray_pct;
  int bag_lag;
  int hot_pct;
  int hot_ue_pct;

  // Work: bags and rows in request order
  typedef struct {
    int job;
    int sample;
    int feature;
    int last_feature;
    bit last_sample;
    fmt_e fmt;
    mode_e mode;
    int dim;
    int rows;
    int row0;
    bit poison;
    err_e err;
    logic [31:0] recip;
    int pieces;
    int next_piece;
    bit sent;
    bit released;
    bit written;
    int acc[4];
  } bag_s;

  typedef struct {
    longint unsigned addr;
    bit poison;
    err_e err;
    logic [31:0] weight;
    int bag;
    bit hit;
    int hot_beat;
  } row_s;

  bag_s bags[$];
  row_s rows[$];
  int bag_of[longint];
  int sample_bags[int];
  int sample_done[int];
  int sample_released[int];
  int next_sample = 0;
  int next_job = 0;
  bit err_beat[longint];
  int extra_lat[longint];

  function automatic int elem_bytes_x2(fmt_e fmt);
    case (fmt)
      FMT_FP32: return 8;
      FMT_FP16, FMT_BF16: return 4;
      FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic bit has_scale(fmt_e fmt);
    return (fmt == FMT_INT8) || (fmt == FMT_INT4);
  endfunction

  function automatic bit is_fp8(fmt_e fmt);
    return (fmt == FMT_FP8_E4M3) || (fmt == FMT_FP8_E5M2);
  endfunction

  function automatic int payload_bytes(fmt_e fmt, int d);
    return d * elem_bytes_x2(fmt) / 2;
  endfunction

  function automatic int row_bytes(fmt_e fmt, int d);
    return payload_bytes(fmt, d) + (has_scale(fmt) ? 8 : 0);
  endfunction

  function automatic int piece_elems(fmt_e fmt);
    return (fmt == FMT_FP32) ? 32 : 64;
  endfunction

  function automatic int piece_bytes(fmt_e fmt);
    return piece_elems(fmt) * elem_bytes_x2(fmt) / 2;
  endfunction

  function automatic int row_pitch(fmt_e fmt, int d);
    return (row_bytes(fmt, d) + 15) / 16 * 16;
  endfunction

  function automatic int row_pieces(fmt_e fmt, int d);
    return (d + piece_elems(fmt) - 1) / piece_elems(fmt);
  endfunction

  function automatic longint key_of(int job, int sample, int feature);
    return (longint'(job) << 32) | (longint'(sample & 16'hffff) << 8) | longint'(feature);
  endfunction

  function automatic err_e err_merge(err_e a, err_e b);
    if (a == ERR_NONE) return b;
    if ((b != ERR_NONE) && (b < a)) return b;
    return a;
  endfunction

  // Row reads fail when any of their beats fails
  function automatic bit row_rd_err(int r);
    longint unsigned first;
    longint unsigned last;
    if (rows[r].poison || rows[r].hit) return 1'b0;
    first = rows[r].addr / BEAT_BYTES;
    last = (rows[r].addr + longint'(row_bytes(bags[rows[r].bag].fmt, bags[rows[r].bag].dim)) - 1) /
        BEAT_BYTES;
    for (longint unsigned b = first; b <= last; b++) begin
      if (err_beat.exists(b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // FP8 rows from row first on whose bytes span two 4 KB pages
  function automatic int fp8_split_rows(int first);
    int n;
    longint unsigned last;
    n = 0;
    for (int r = first; r < rows.size(); r++) begin
      if (is_fp8(bags[rows[r].bag].fmt) && !rows[r].poison) begin
        last = rows[r].addr + longint'(row_bytes(bags[rows[r].bag].fmt, bags[rows[r].bag].dim)) - 1;
        if ((rows[r].addr / 4096) != (last / 4096)) n++;
      end
    end
    return n;
  endfunction

  // Pinned rows: a copy of their beats taken when memory held other data, so
  // that a hit read from memory instead of the cache shows in the data.
  function automatic logic [7:0] hot_byte(longint unsigned addr);
    return mem_byte(addr) ^ 8'h5a;
  endfunction

  typedef struct {
    int beat;
    int beats;
    int offset;
    int payload;
    int hits;
  } pin_s;

  pin_s pins[longint];
  logic [AXI_DATA_W-1:0] hot_mem[int];
  logic [HOT_CODEWORDS-1:0] hot_double[int];
  int hot_checks[int];
  int hot_fill;
  int hot_rows = 0;
  int hot_pieces = 0;
  int hot_ue_pieces = 0;
  int hot_pins_ue_checked = 0;
  int hot_pins_ue_unchecked = 0;
  int hot_unchecked_reads = 0;

  function automatic longint pin_key(longint unsigned addr, fmt_e fmt, int d);
    return (longint'(addr[47:0]) << 8) | (longint'(fmt) << 4) | longint'(d / 16 - 1);
  endfunction

  // Empty the cache between phases, when no row is in flight
  function automatic void hot_clear();
    pins.delete();
    hot_mem.delete();
    hot_double.delete();
    hot_checks.delete();
    hot_fill = 0;
  endfunction

  // Pin a row on its first hit and return its first beat, or -1 when the cache is full
  function automatic int hot_pin(longint unsigned addr, fmt_e fmt, int d);
    longint key;
    pin_s pn;
    int taken;
    key = pin_key(addr, fmt, d);
    if (pins.exists(key)) begin
      pins[key].hits++;
      return pins[key].beat;
    end
    pn.offset = int'(addr % BEAT_BYTES);
    pn.payload = payload_bytes(fmt, d);
    pn.beats = (pn.offset + row_bytes(fmt, d) + BEAT_BYTES - 1) / BEAT_BYTES;
    taken = (pn.beats + 1) / 2 * 2;
    if (hot_fill + taken > HOT_BEATS_MAX) return -1;
    pn.beat = hot_fill;
    pn.hits = 1;
    hot_fill += taken;
    for (int i = 0; i < taken; i++) begin
      logic [AXI_DATA_W-1:0] beat;
      beat = '0;
      if (i < pn.beats) begin
        for (int k = 0; k < BEAT_BYTES; k++) begin
          beat[8*k+:8] = hot_byte((addr / BEAT_BYTES + longint'(i)) * BEAT_BYTES + longint'(k));
        end
      end
      hot_mem[pn.beat+i] = beat;
      hot_double[pn.beat+i] = '0;
      hot_checks[pn.beat+i] = 0;
    end

    // Put a double error into a codeword of row elements, or into one that
    // holds only other bytes (a neighbour, the scale and bias, the tail)
    if ($urandom_range(0, 99) < hot_ue_pct) begin
      int words[$];
      bit checked;
      checked = ($urandom_range(0, 1) == 0);
      for (int w = 0; w < pn.beats * HOT_CODEWORDS; w++) begin
        if ((w * 8 >= pn.offset && w * 8 < pn.offset + pn.payload) == checked) words.push_back(w);
      end
      if (words.size() > 0) begin
        int w;
        w = words[$urandom_range(0, words.size() - 1)];
        hot_double[pn.beat+w/HOT_CODEWORDS][w%HOT_CODEWORDS] = 1'b1;
        if (checked) hot_pins_ue_checked++;
        else hot_pins_ue_unchecked++;
      end
    end
    pins[key] = pn;
    return pn.beat;
  endfunction

  // Scale and bias of a pinned row, as the cache's side RAM returns them
  function automatic logic [HOT_SB_W-1:0] hot_sb(longint unsigned addr, fmt_e fmt, int d);
    logic [HOT_SB_W-1:0] sb;
    sb = '0;
    if (has_scale(fmt)) begin
      for (int k = 0; k < 8; k++) begin
        sb[8*k+:8] = hot_byte(addr + longint'(payload_bytes(fmt, d)) + longint'(k));
      end
    end
    return sb;
  endfunction

  // Cache data-store read port: corrected data and the error flag a cycle
  // after the read, held until the bank's next read
  always @(posedge clk) begin
    for (int b = 0; b < HOT_BANKS; b++) begin
      if (rst_n && hot_rd_en[b]) begin
        int beat;
        beat = int'(hot_rd_addr[b]) * HOT_BANKS + b;
        if (!hot_mem.exists(beat)) begin
          fail($sformatf("cache read of beat %0d, which holds no pinned row", beat));
          hot_rd_data_q[b] <= 'x;
          hot_rd_ue_q[b]   <= 1'bx;
        end else begin
          hot_rd_data_q[b] <= hot_mem[beat];
          hot_rd_ue_q[b]   <= |(hot_double[beat] & hot_rd_check[b]);
          if (|(hot_double[beat] & ~hot_rd_check[b])) hot_unchecked_reads++;
          for (int w = 0; w < HOT_CODEWORDS; w++) begin
            if (hot_rd_check[b][w]) hot_checks[beat*HOT_CODEWORDS+w]++;
          end
        end
      end else if (rst_n && (hot_rd_check[b] != '0)) begin
        fail($sformatf("cache bank %0d codewords checked without a read", b));
      end
    end
  end

  // Every codeword of row elements is checked once per hit, and no other one
  task automatic hot_check_counts();
    foreach (pins[key]) begin
      for (int w = 0; w < pins[key].beats * HOT_CODEWORDS; w++) begin
        int want;
        int got;
        want = (w * 8 >= pins[key].offset && w * 8 < pins[key].offset + pins[key].payload) ?
            pins[key].hits : 0;
        got = hot_checks.exists(pins[key].beat * HOT_CODEWORDS + w) ?
            hot_checks[pins[key].beat*HOT_CODEWORDS+w] : 0;
        if (got != want) begin
          fail($sformatf(
               "pinned row at beat %0d (offset %0d, %0d payload bytes): codeword %0d checked %0d times, expected %0d",
               pins[key].beat, pins[key].offset, pins[key].payload, w, got, want));
          return;
        end
      end
    end
  endtask

  // Add a bag and its rows
  task automatic add_bag(int job, int sample, int feature, int last_feature, bit last_sample,
                         fmt_e fmt, mode_e mode, int d, int nrows, longint unsigned base,
                         int index_span, bit poison, int row_poison_pct);
    bag_s b;
    int   bi;
    b.job = job;
    b.sample = sample;
    b.feature = feature;
    b.last_feature = last_feature;
    b.last_sample = last_sample;
    b.fmt = fmt;
    b.mode = mode;
    b.dim = d;
    b.rows = nrows;
    b.row0 = rows.size();
    b.poison = poison;
    b.err = poison ? ERR_OFFSET : ERR_NONE;
    b.recip = $urandom();
    b.pieces = (nrows == 0) ? (d + 63) / 64 : nrows * row_pieces(fmt, d);
    b.next_piece = 0;
    b.sent = 0;
    b.released = 0;
    b.written = 0;
    for (int c = 0; c < 4; c++) b.acc[c] = -1;
    bi = bags.size();
    bags.push_back(b);
    bag_of[key_of(job, sample, feature)] = bi;
    if (!sample_bags.exists(sample)) begin
      sample_bags[sample] = 0;
      sample_done[sample] = 0;
      sample_released[sample] = 0;
    end
    sample_bags[sample] = sample_bags[sample] + 1;
    for (int r = 0; r < nrows; r++) begin
      row_s rw;
      rw.addr = base + longint'($urandom_range(0, index_span - 1)) * longint'(row_pitch(fmt, d));
      rw.poison = ($urandom_range(0, 99) < row_poison_pct);
      rw.err = rw.poison ? ERR_IDX_RANGE : ERR_NONE;
      rw.weight = $urandom();
      rw.bag = bi;
      rw.hit = 1'b0;
      rw.hot_beat = 0;

      // Hits go to four pinned rows of each format and D, one at every granule
      // offset. Draw no number without hits, to keep the other phases' streams.
      if ((hot_pct > 0) && (feature != 0) && !rw.poison && ($urandom_range(0, 99) < hot_pct)) begin
        longint unsigned hot_addr;
        int beat;
        hot_addr = 64'h90_0000_0000 + longint'(fmt) * 64'h100_0000 + longint'(d) * 64'h1000 +
            longint'($urandom_range(0, 3)) * 16;
        beat = hot_pin(hot_addr, fmt, d);
        if (beat >= 0) begin
          rw.addr = hot_addr;
          rw.hit = 1'b1;
          rw.hot_beat = beat;
          hot_rows++;
        end
      end
      rows.push_back(rw);
    end
  endtask

  // Add a sample of f features: a dense row and table bags
  task automatic add_sample(int job, bit last_sample, int f, mode_e mode, int d, fmt_e fmts[],
                            int rows_min, int rows_max, int row_poison_pct, int bag_poison_pct);
    int s;
    s = next_sample++;
    add_bag(job, s, 0, f - 1, last_sample, ($urandom_range(0, 1) != 0) ? FMT_FP32 : FMT_BF16, mode,
            d, 1, 64'h10_0000_0000 + longint'(s) * 64'h400, 1, 1'b0, 0);
    for (int t = 1; t < f; t++) begin
      int n;
      bit bp;
      n  = $urandom_range(rows_min, rows_max);
      bp = ($urandom_range(0, 99) < bag_poison_pct);
      if (bp) n = 0;
      add_bag(job, s, t, f - 1, last_sample, fmts[t%fmts.size()], mode, d, n,
              64'h20_0000_0000 + longint'(t) * 64'h1_0000_0000, 4000, bp, row_poison_pct);
    end
  endtask

  // Row request as the cache passes it on
  function automatic hotreq_t make_rowreq(int r);
    hotreq_t h;
    rowreq_t q;
    bag_s b;
    int off;
    int pay;
    b = bags[rows[r].bag];
    off = int'(rows[r].addr % BEAT_BYTES);
    pay = payload_bytes(b.fmt, b.dim);
    q = '0;
    q.addr = rows[r].addr[ADDR_W-1:0];
    q.fmt = b.fmt;
    q.dim = DIM_W'(b.dim / 16 - 1);
    q.hot_lookup = (b.feature != 0);
    q.beats = ROW_BEATS_W'((off + row_bytes(b.fmt, b.dim) + BEAT_BYTES - 1) / BEAT_BYTES);
    q.poison = rows[r].poison;
    q.err = rows[r].err;
    q.weight = rows[r].weight;
    q.sb_en = has_scale(b.fmt);
    q.sb_beat = ROW_BEATS_W'((off + pay) / BEAT_BYTES);
    q.sb_word = 3'(((off + pay) % BEAT_BYTES) / 8);
    h = '0;
    h.req = q;
    if (rows[r].hit) begin
      h.hit  = 1'b1;
      h.beat = HOT_BEAT_W'(rows[r].hot_beat);
      h.sb   = hot_sb(rows[r].addr, b.fmt, b.dim);
    end
    return h;
  endfunction

  function automatic bag_t make_bag(int bi);
    bag_t t;
    bag_s b;
    b = bags[bi];
    t = '0;
    t.meta.job = JOB_W'(b.job);
    t.meta.serial = '0;
    t.meta.sample = SAMPLE_W'(b.sample);
    t.meta.last_sample = b.last_sample;
    t.meta.last_feature = FEAT_W'(b.last_feature);
    t.meta.dim = DIM_W'(b.dim / 16 - 1);
    t.feature = FEAT_W'(b.feature);
    t.fmt = b.fmt;
    t.mode = b.mode;
    t.rows = BAG_LEN_W'(b.rows);
    t.recip = b.recip;
    t.poison = b.poison;
    t.err = b.err;
    return t;
  endfunction

  // Bag token and row request drivers
  int bag_ptr = 0;
  int row_ptr = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bag_valid_q <= 1'b0;
      row_valid_q <= 1'b0;
    end else begin
      if (bag_valid_q && rob_idx_bag_ready) begin
        bags[bag_ptr].sent = 1'b1;
        bag_ptr++;
      end
      if (row_valid_q && issue_hot_row_ready) begin
        row_ptr++;
      end

      // Tokens may trail the first rows of their bag by bag_lag rows
      if (!bag_valid_q || rob_idx_bag_ready) begin
        if ((bag_ptr < bags.size()) && ($urandom_range(
                0, 99
            ) >= bag_stall_pct) &&
                ((bags[bag_ptr].rows == 0) ||
                 (row_ptr >= bags[bag_ptr].row0 +
                  ((bag_lag < bags[bag_ptr].rows) ? bag_lag : bags[bag_ptr].rows - 1)))) begin
          bag_valid_q <= 1'b1;
          bag_data_q  <= make_bag(bag_ptr);
        end else begin
          bag_valid_q <= 1'b0;
        end
      end

      // The last row of a bag waits for the bag token
      if (!row_valid_q || issue_hot_row_ready) begin
        if ((row_ptr < rows.size()) && ($urandom_range(
                0, 99
            ) >= row_stall_pct) &&
                ((row_ptr + 1 < bags[rows[row_ptr].bag].row0 + bags[rows[row_ptr].bag].rows) ||
                 bags[rows[row_ptr].bag].sent)) begin
          row_valid_q <= 1'b1;
          row_data_q  <= make_rowreq(row_ptr);
        end else begin
          row_valid_q <= 1'b0;
        end
      end
    end
  end

  // Control read requesters, bursts on one tag return in issue order
  typedef struct {
    longint unsigned addr;
    int len;
    int got;
  } ctl_s;

  typedef struct {
    int tag;
    longint unsigned addr;
    int len;
  } ctl_dir_s;

  ctl_s ctl_rd[4][CTL_TAGS][$];
  ctl_dir_s ctl_dir[4][$];
  int ctl_issued = 0;
  int ctl_done = 0;
  int ctl_next_tag[4];

  function automatic creq_t make_creq(int req, int tag, longint unsigned addr, int len);
    creq_t c;
    ctl_s  rd;
    c.tag   = CTRL_TAG_W'(tag);
    c.addr  = ADDR_W'(addr);
    c.len   = AXI_LEN_W'(len);
    rd.addr = addr;
    rd.len  = len;
    rd.got  = 0;
    ctl_rd[req][tag].push_back(rd);
    ctl_issued++;
    return c;
  endfunction

  function automatic creq_t random_creq(int req, int tag);
    longint unsigned page;
    int start;
    int len;
    page  = 64'h30_0000_0000 + longint'($urandom_range(0, 255)) * 4096;
    start = $urandom_range(0, 63);
    len   = $urandom_range(0, ((63 - start) < 15) ? (63 - start) : 15);
    return make_creq(req, tag, page + longint'(start) * 64, len);
  endfunction

  // Command processor reads are reported in request order, a cycle after the address handshake
  logic [CTRL_TAG_W-1:0] cmd_ar_tags[$];
  logic cmd_ar_expect_q;
  logic [CTRL_TAG_W-1:0] cmd_ar_tag_q;
  int cmd_ar_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_ar_tags.delete();
      cmd_ar_expect_q <= 1'b0;
    end else begin
      if (cmd_creq_valid_q && issue_cmd_creq_ready) cmd_ar_tags.push_back(cmd_creq_q.tag);
      if (cmd_ar_valid !== cmd_ar_expect_q) begin
        fail($sformatf(
             "command processor address report %b, expected %b", cmd_ar_valid, cmd_ar_expect_q));
      end else if (cmd_ar_valid) begin
        cmd_ar_seen++;
        if (cmd_ar_tag !== cmd_ar_tag_q)
          fail($sformatf(
               "command processor address report tag %0h, ARID tag %0h", cmd_ar_tag, cmd_ar_tag_q));
        if (cmd_ar_tags.size() == 0) fail("command processor address report without a request");
        else if (cmd_ar_tags.pop_front() !== cmd_ar_tag)
          fail($sformatf("command processor read tag %0h reported out of order", cmd_ar_tag));
      end
      cmd_ar_expect_q <= arvalid[0] && arready_q[0] && arid[0][AXI_ID_W-1] &&
          (arid[0][CTRL_TAG_W+:CTRL_REQ_W] == CREQ_CMD);
      cmd_ar_tag_q <= arid[0][CTRL_TAG_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_creq_valid_q <= 1'b0;
      idx_creq_valid_q <= '0;
    end else begin
      for (int req = 0; req < 4; req++) begin
        logic v;
        logic rdy;
        v   = (req == 0) ? cmd_creq_valid_q : idx_creq_valid_q[req-1];
        rdy = (req == 0) ? issue_cmd_creq_ready : issue_idx_creq_ready[req-1];
        if (!v || rdy) begin
          int tag;
          bit go;
          creq_t c;
          tag = ctl_next_tag[req];
          go  = 1'b0;
          if (ctl_dir[req].size() > 0) begin
            ctl_dir_s dr;
            dr = ctl_dir[req].pop_front();
            c  = make_creq(req, dr.tag, dr.addr, dr.len);
            go = 1'b1;
          end else if (($urandom_range(0, 999) < ctl_pct) && (ctl_rd[req][tag].size() == 0)) begin
            c = random_creq(req, tag);
            ctl_next_tag[req] = (tag + 1) % CTL_TAGS;
            go = 1'b1;
          end
          if (go) begin
            if (req == 0) begin
              cmd_creq_valid_q <= 1'b1;
              cmd_creq_q <= c;
            end else begin
              idx_creq_valid_q[req-1] <= 1'b1;
              idx_creq_q[req-1] <= c;
            end
          end else if (req == 0) begin
            cmd_creq_valid_q <= 1'b0;
          end else begin
            idx_creq_valid_q[req-1] <= 1'b0;
          end
        end
      end

      // Check control responses
      if (ctl_valid) begin
        int req;
        int tag;
        req = int'(ctl_resp.requester);
        tag = int'(ctl_resp.tag);
        if (ctl_rd[req][tag].size() == 0) begin
          fail($sformatf("control response for idle requester %0d tag %0d", req, tag));
        end else begin
          longint unsigned beat;
          beat = ctl_rd[req][tag][0].addr / BEAT_BYTES + longint'(ctl_rd[req][tag][0].got);
          if (ctl_resp.data !== mem_beat(beat)) fail("control response data");
          if (ctl_resp.err !== err_beat.exists(beat)) fail("control response error flag");
          if (ctl_resp.last !== (ctl_rd[req][tag][0].got == ctl_rd[req][tag][0].len)) begin
            fail($sformatf("control response last flag, requester %0d tag %0d", req, tag));
          end
          ctl_rd[req][tag][0].got++;
          if (ctl_resp.last) begin
            void'(ctl_rd[req][tag].pop_front());
            ctl_done++;
          end
        end
      end
    end
  end

  // Direct reads: every beat lands with its tag and landing beat, on the
  // port the request named, and never as a control response or a row beat
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    bit err;
    bit last;
  } dexp_s;

  dexp_s dexp[longint];
  bit dtag_busy[P][1 << GRAD_TAG_W];
  int direct_left = 0;
  int direct_sent = 0;
  int direct_beats = 0;
  int direct_splits = 0;
  int direct_errs = 0;
  int direct_near_ctl = 0;

  function automatic longint dkey(int port, int tag, int beat);
    return (longint'(port) << 20) | (longint'(tag) << 10) | longint'(beat);
  endfunction

  // Fail a beat by its address alone, so that two reads in flight of one beat
  // expect the same response
  function automatic bit direct_err_at(longint unsigned beat);
    return ((beat * 64'd2654435761) >> 11) % 100 < 3;
  endfunction

  function automatic drd_t make_drd();
    drd_t d;
    longint unsigned page;
    int start;
    int beats;
    int first;
    int port;
    int tag;
    port  = (P > 1) ? $urandom_range(0, P - 1) : 0;
    page  = 64'h50_0000_0000 + longint'($urandom_range(0, 1023)) * 4096;
    beats = ($urandom_range(0, 2) == 0) ? 8 : $urandom_range(1, 16);
    start = ($urandom_range(0, 3) == 0) ? 64 - $urandom_range(1, beats) : $urandom_range(0, 63);
    do tag = $urandom_range(0, (1 << GRAD_TAG_W) - 1); while (dtag_busy[port][tag]);
    dtag_busy[port][tag] = 1'b1;
    d.port  = RD_PORT_W'(port);
    d.addr  = ADDR_W'(page + longint'(start) * 64);
    d.beats = ROW_BEATS_W'(beats);
    d.tag   = GRAD_TAG_W'(tag);
    d.beat  = ROB_BEAT_W'($urandom);
    first   = (start + beats > 64) ? 64 - start : beats;
    if (first < beats) direct_splits++;
    for (int k = 0; k < beats; k++) begin
      dexp_s e;
      longint unsigned beat;
      beat = page / BEAT_BYTES + longint'(start + k);
      if (direct_err_at(beat)) err_beat[beat] = 1'b1;
      e.data = mem_beat(beat);
      e.err  = err_beat.exists(beat);
      e.last = (k == first - 1) || (k == beats - 1);
      if (e.err) direct_errs++;
      dexp[dkey(port, tag, (int'(d.beat) + k) % (1 << ROB_BEAT_W))] = e;
    end
    direct_sent++;
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      drd_valid_q <= 1'b0;
    end else begin
      if (!drd_valid_q || issue_grad_rd_ready) begin
        if (direct_left > 0 && $urandom_range(0, 2) != 0) begin
          drd_valid_q <= 1'b1;
          drd_q <= make_drd();
          direct_left--;
        end else begin
          drd_valid_q <= 1'b0;
        end
      end
      if (drd_valid_q && issue_grad_rd_ready && (cmd_creq_valid_q || idx_creq_valid_q != '0))
        direct_near_ctl++;
      for (int p = 0; p < P; p++) begin
        if (grad_beat_valid[p]) begin
          longint key;
          key = dkey(p, int'(grad_beat[p].tag), int'(grad_beat[p].beat));
          direct_beats++;
          if (!dexp.exists(key)) begin
            fail($sformatf("direct beat on port %0d tag %0d landing beat %0d not expected", p,
                           grad_beat[p].tag, grad_beat[p].beat));
          end else begin
            if (grad_beat[p].data !== dexp[key].data)
              fail($sformatf("direct beat data, port %0d tag %0d", p, grad_beat[p].tag));
            if (grad_beat[p].err !== dexp[key].err || grad_beat[p].last !== dexp[key].last)
              fail($sformatf("direct beat err %b last %b, expected %b %b, port %0d tag %0d",
                             grad_beat[p].err, grad_beat[p].last, dexp[key].err, dexp[key].last,
                             p, grad_beat[p].tag));
            dexp.delete(key);
            begin
              bit open;
              open = 1'b0;
              foreach (dexp[k]) if ((k >> 10) == (key >> 10)) open = 1'b1;
              if (!open) dtag_busy[p][grad_beat[p].tag] = 1'b0;
            end
          end
        end
      end
    end
  end

  // AXI read memory, one per port
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned beat;
    int len;
    int sent;
    longint ready;
  } burst_s;

  burst_s mq[P][$];
  int ctl_shared = 0;
  int ctl_depth_max = 0;
  int strays_sent = 0;
  int strays_seen = 0;
  int both_last = 0;
  longint ar_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_q <= '0;
      rvalid_q  <= '0;
    end else begin
      bit stray_done;
      stray_done = 1'b0;
      if (stray) strays_seen++;
      if ((rvalid_q == '1) && (P > 1) && (rlast_q == '1)) both_last++;
      for (int p = 0; p < P; p++) begin
        int pick;
        int n;
        if (rready[p] !== 1'b1) fail($sformatf("rready low on port %0d", p));

        // Accept addresses
        if (arvalid[p] && arready_q[p]) begin
          burst_s b;
          int extra;
          ar_count++;
          foreach (mq[p][i]) begin
            if ((mq[p][i].id == arid[p]) && !arid[p][AXI_ID_W-1])
              fail($sformatf("port %0d ID %0h reissued while live", p, arid[p]));
          end
          if (arid[p][AXI_ID_W-1]) begin
            int depth;
            depth = 1;
            foreach (mq[p][i]) if (mq[p][i].id == arid[p]) depth++;
            if (depth > 1) ctl_shared++;
            if (depth > ctl_depth_max) ctl_depth_max = depth;
          end
          b.id   = arid[p];
          b.beat = araddr[p] / BEAT_BYTES;
          b.len  = int'(arlen[p]) + 1;
          b.sent = 0;
          extra  = 0;
          for (int k = 0; k < b.len; k++) begin
            if (extra_lat.exists(
                    b.beat + longint'(k)
                ) && (extra_lat[b.beat+longint'(k)] > extra)) begin
              extra = extra_lat[b.beat+longint'(k)];
            end
          end
          b.ready = cycle + longint'(lat_base + $urandom_range(0, lat_jitter) + extra);
          mq[p].push_back(b);
        end
        arready_q[p] <= ($urandom_range(0, 99) >= ar_stall_pct);

        // Return one beat of a random ready burst, the oldest of its ID
        n = 0;
        pick = -1;
        foreach (mq[p][i]) begin
          bit older;
          older = 1'b0;
          for (int j = 0; j < i; j++) if (mq[p][j].id == mq[p][i].id) older = 1'b1;
          if ((mq[p][i].ready <= cycle) && !older) begin
            n++;
            if ($urandom_range(1, n) == 1) pick = i;
          end
        end
        if (pick >= 0) begin
          longint unsigned beat;
          beat = mq[p][pick].beat + longint'(mq[p][pick].sent);
          rvalid_q[p] <= 1'b1;
          rid_q[p] <= mq[p][pick].id;
          rdata_q[p] <= mem_beat(beat);
          rresp_q[p] <= err_beat.exists(beat) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          rlast_q[p] <= (mq[p][pick].sent + 1 == mq[p][pick].len);
          mq[p][pick].sent++;
          if (mq[p][pick].sent == mq[p][pick].len) mq[p].delete(pick);
        end else if (!stray_done && ($urandom_range(0, 999) < stray_pct)) begin
          logic [AXI_ID_W-1:0] id;
          bit busy;
          // Pick an ID with nothing outstanding on this port
          id   = AXI_ID_W'($urandom_range(0, 127));
          busy = (arvalid[p] && (arid[p] == id));
          foreach (mq[p][i]) if (mq[p][i].id == id) busy = 1'b1;
          if (id[AXI_ID_W-1] && (p == 0) &&
              (ctl_rd[id[CTRL_REQ_W+CTRL_TAG_W-1:CTRL_TAG_W]][id[CTRL_TAG_W-1:0]].size() != 0)) begin
            busy = 1'b1;
          end
          if (!busy) begin
            rvalid_q[p] <= 1'b1;
            rid_q[p] <= id;
            rdata_q[p] <= '0;
            rresp_q[p] <= AXI_RESP_OKAY;
            rlast_q[p] <= 1'b1;
            strays_sent++;
            stray_done = 1'b1;
          end else begin
            rvalid_q[p] <= 1'b0;
          end
        end else begin
          rvalid_q[p] <= 1'b0;
        end
      end
    end
  end

  // Scratchpad and pooling unit models
  longint en_count = 0;
  int granted = 2;
  int written = 0;
  int acc_owner[NUM_ACC];
  longint last_take[NUM_ACC][2];
  longint last_mean = -100;
  typedef struct {
    int bag;
    longint due;
  } done_s;
  done_s pool_q[$];
  longint grant_due[$];
  int pieces_seen = 0;
  int fp8_pieces = 0;
  longint first_piece = -1;
  longint last_piece_cycle = -1;

  assign granted_out = SERIAL_W'(granted);
  assign written_out = SERIAL_W'(written);

  // Check a piece against the expected one
  task automatic check_piece(rel_t pc);
    longint key;
    int bi;
    bag_s b;
    int pidx;
    int r;
    int p;
    int np;
    int d;
    bit fp32;
    bit empty;
    bit poison;
    err_e err;
    int chunk;
    int half;
    int gran;
    string wrong;

    key = key_of(int'(pc.ctl.meta.job), int'(pc.ctl.meta.sample), int'(pc.ctl.feature));
    if (!bag_of.exists(key)) begin
      fail($sformatf(
           "piece of unknown bag job %0d sample %0d feature %0d",
           pc.ctl.meta.job,
           pc.ctl.meta.sample,
           pc.ctl.feature
           ));
      return;
    end
    bi = bag_of[key];
    b  = bags[bi];
    if (b.next_piece >= b.pieces) begin
      fail($sformatf("extra piece of bag %0d", bi));
      return;
    end
    pidx = b.next_piece;
    d = b.dim;
    fp32 = (b.fmt == FMT_FP32);
    np = row_pieces(b.fmt, d);
    empty = (b.rows == 0);

    // Admission rules seen at release
    if (b.sample >= granted) fail($sformatf("bag %0d released before its sample owns a slot", bi));
    if (pc.ctl.meta.serial !== SERIAL_W'(b.sample))
      fail($sformatf("bag %0d serial %0d", bi, pc.ctl.meta.serial));
    if ((pc.ctl.fmt !== b.fmt) || (pc.ctl.mode !== b.mode) || (pc.ctl.recip !== b.recip) ||
        (pc.ctl.meta.last_feature !== FEAT_W'(b.last_feature)) || (pc.ctl.meta.dim !== DIM_W'(d / 16 - 1))) begin
      fail($sformatf("bag %0d fields", bi));
    end

    if (empty) begin
      chunk = pidx;
      if ((pc.ctl.empty !== 1'b1) || (pc.ctl.chunk !== CHUNK_W'(chunk)) || (pc.ctl.first_row !== 1'b1) ||
          (pc.ctl.last_row !== 1'b1) || (pc.last_piece !== (pidx == b.pieces - 1)) ||
          (pc.ctl.poison !== b.poison) || (pc.ctl.err !== b.err)) begin
        fail($sformatf("empty bag %0d piece %0d", bi, pidx));
      end
    end else begin
      int off;
      longint unsigned src;
      int elems;
      int span;
      r = b.row0 + pidx / np;
      p = pidx % np;
      chunk = fp32 ? p / 2 : p;
      half = fp32 ? p % 2 : 0;
      off = int'(rows[r].addr % BEAT_BYTES) + p * piece_bytes(b.fmt);
      gran = (off / 16) % 4;
      poison = b.poison || rows[r].poison || row_rd_err(r);
      err = err_merge(err_merge(b.err, rows[r].err), row_rd_err(r) ? ERR_RD : ERR_NONE);

      // A hit piece fails on a double error in a codeword of its own elements
      if (rows[r].hit) begin
        int first_byte;
        int last_byte;
        bit ue;
        first_byte = int'(rows[r].addr % BEAT_BYTES) + p * piece_bytes(b.fmt);
        last_byte = int'(rows[r].addr % BEAT_BYTES) +
            ((payload_bytes(b.fmt, d) < (p + 1) * piece_bytes(b.fmt)) ?
             payload_bytes(b.fmt, d) : (p + 1) * piece_bytes(b.fmt)) - 1;
        ue = 1'b0;
        for (int w = first_byte / 8; w <= last_byte / 8; w++) begin
          if (hot_double[rows[r].hot_beat+w/HOT_CODEWORDS][w%HOT_CODEWORDS]) ue = 1'b1;
        end
        hot_pieces++;
        if (ue) begin
          hot_ue_pieces++;
          poison = 1'b1;
          err = err_merge(err, ERR_ECC_UE);
        end
      end
      wrong = "";
      if (pc.ctl.empty !== 1'b0) wrong = $sformatf("empty (expected 0, actual %0d)", pc.ctl.empty);
      else if (pc.ctl.chunk !== CHUNK_W'(chunk))
        wrong = $sformatf("chunk (expected %0d, actual %0d)", chunk, pc.ctl.chunk);
      else if (pc.ctl.half !== half[0])
        wrong = $sformatf("half (expected %0d, actual %0d)", half, pc.ctl.half);
      else if (pc.ctl.first_row !== (r == b.row0))
        wrong = $sformatf("first_row (expected %0d, actual %0d)", r == b.row0, pc.ctl.first_row);
      else if (pc.ctl.last_row !== (r == b.row0 + b.rows - 1))
        wrong = $sformatf("last_row (expected %0d, actual %0d)", r == b.row0 + b.rows - 1,
                          pc.ctl.last_row);
      else if (pc.last_piece !== (p == np - 1))
        wrong = $sformatf("last_piece (expected %0d, actual %0d)", p == np - 1, pc.last_piece);
      else if (pc.ctl.poison !== poison)
        wrong = $sformatf("poison (expected %0d, actual %0d)", poison, pc.ctl.poison);
      else if (pc.ctl.err !== err)
        wrong = $sformatf("err (expected %0d, actual %0d)", err, pc.ctl.err);
      else if (pc.ctl.weight !== rows[r].weight)
        wrong = $sformatf("weight (expected %h, actual %h)", rows[r].weight, pc.ctl.weight);
      else if (pc.gran !== REL_GRAN_W'(gran))
        wrong = $sformatf("gran (expected %0d, actual %0d)", gran, pc.gran);
      else if (!has_scale(b.fmt) && ({pc.bias, pc.scale} !== '0))
        wrong = $sformatf("scale and bias (expected 0, actual %h %h)", pc.scale, pc.bias);
      if (wrong != "") begin
        fail($sformatf(
             "bag %0d (%s, D %0d) row %0d piece %0d: %s", bi, b.fmt.name(), d, r - b.row0, p, wrong
             ));
      end
      if (is_fp8(b.fmt)) fp8_pieces++;

      // Accumulator ownership and the multiplier barrier
      if (bags[bi].acc[chunk] < 0) begin
        for (int c = 0; c < 4; c++) begin
          if (bags[bi].acc[c] == int'(pc.ctl.acc))
            fail($sformatf("bag %0d uses accumulator %0d twice", bi, pc.ctl.acc));
        end
        if ((acc_owner[pc.ctl.acc] >= 0) && (acc_owner[pc.ctl.acc] != bi)) begin
          fail($sformatf(
               "bag %0d took accumulator %0d held by bag %0d", bi, pc.ctl.acc, acc_owner[pc.ctl.acc]
               ));
        end
        bags[bi].acc[chunk]   = int'(pc.ctl.acc);
        acc_owner[pc.ctl.acc] = bi;
      end else if (bags[bi].acc[chunk] != int'(pc.ctl.acc)) begin
        fail($sformatf("bag %0d chunk %0d moved accumulator", bi, chunk));
      end
      for (int a = 0; a < NUM_ACC; a++) begin
        int o;
        o = acc_owner[a];
        if ((o >= 0) && (o < bi) &&
            (((b.mode == MODE_MEAN) && (bags[o].mode == MODE_WSUM)) ||
             ((b.mode == MODE_WSUM) && (bags[o].mode == MODE_MEAN)))) begin
          fail($sformatf("bag %0d released while bag %0d uses the multiplier the other way", bi, o
               ));
        end
      end
      if ((b.mode == MODE_WSUM) && (en_count - last_mean < ROB_MULT_DRAIN)) begin
        fail($sformatf(
             "weighted bag %0d released %0d cycles after a mean piece", bi, en_count - last_mean));
      end
      if (b.mode == MODE_MEAN) last_mean = en_count;

      // Spacing in enabled cycles
      for (int h = 0; h < 2; h++) begin
        if (!fp32 || (h == half)) begin
          if (en_count - last_take[pc.ctl.acc][h] < FP_ADD_STAGES) begin
            fail($sformatf(
                 "accumulator %0d lanes %0d reused after %0d cycles",
                 pc.ctl.acc,
                 h,
                 en_count - last_take[pc.ctl.acc][h]
                 ));
          end
          last_take[pc.ctl.acc][h] = en_count;
        end
      end

      // The last piece of the bag into an accumulator frees it
      if ((r == b.row0 + b.rows - 1) && (!fp32 || (half == 1) || (p == np - 1))) begin
        acc_owner[pc.ctl.acc] = -1;
      end

      // Data and scale of good rows
      if (!poison) begin
        elems = piece_elems(b.fmt);
        if (d - p * elems < elems) elems = d - p * elems;
        span = elems * elem_bytes_x2(b.fmt) / 2;
        src = rows[r].addr + longint'(p * piece_bytes(b.fmt));
        for (int k = 0; k < span; k++) begin
          logic [7:0] want;
          want = rows[r].hit ? hot_byte(src + longint'(k)) : mem_byte(src + longint'(k));
          if (pc.data[8*(gran*16+k)+:8] !== want) begin
            fail($sformatf(
                 "bag %0d (%s, D %0d) row %0d piece %0d%s: data byte %0d (expected %h, actual %h)",
                 bi, b.fmt.name(), d, r - b.row0, p, rows[r].hit ? " (hit)" : "", k, want,
                 pc.data[8*(gran*16+k)+:8]));
            break;
          end
        end
        if (has_scale(b.fmt)) begin
          longint unsigned sa;
          logic [63:0] sb;
          sa = rows[r].addr + longint'(payload_bytes(b.fmt, d));
          for (int k = 0; k < 8; k++) begin
            sb[8*k+:8] = rows[r].hit ? hot_byte(sa + longint'(k)) : mem_byte(sa + longint'(k));
          end
          if ({pc.bias, pc.scale} !== sb)
            fail($sformatf("bag %0d row %0d scale and bias", bi, r - b.row0));
        end
      end
    end

    bags[bi].next_piece++;
    if (bags[bi].next_piece == b.pieces) begin
      done_s dn;

      // The piece that completes a sample waits for every earlier sample
      sample_released[b.sample] = sample_released[b.sample] + 1;
      if ((sample_released[b.sample] == sample_bags[b.sample]) && (written < b.sample)) begin
        fail($sformatf(
             "sample %0d completed by bag %0d before sample %0d was written", b.sample, bi, written
             ));
      end
      bags[bi].released = 1'b1;
      dn.bag = bi;
      dn.due = en_count + longint'(write_lat);
      pool_q.push_back(dn);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_en_q <= 1'b0;
    end else begin
      if (pipe_en_q) begin
        en_count++;
        if (deq_valid) begin
          check_piece(deq_piece);
          pieces_seen++;
          if (first_piece < 0) first_piece = cycle;
          last_piece_cycle = cycle;
        end
      end

      // Write the vector of a bag after the pipeline latency
      while ((pool_q.size() > 0) && (pool_q[0].due <= en_count)) begin
        int bi;
        bi = pool_q[0].bag;
        void'(pool_q.pop_front());
        bags[bi].written = 1'b1;
        sample_done[bags[bi].sample] = sample_done[bags[bi].sample] + 1;
      end

      // Samples complete in order, then free their slot later
      while (!hold_written && sample_bags.exists(
          written
      ) && (sample_done[written] == sample_bags[written])) begin
        written++;
        grant_due.push_back(cycle + longint'(ia_lat));
      end
      while (!hold_grant && (grant_due.size() > 0) && (grant_due[0] <= cycle)) begin
        void'(grant_due.pop_front());
        granted++;
      end

      pipe_en_q <= ($urandom_range(0, 99) >= pipe_stall_pct);
    end
  end

  // White-box coverage of the full reorder buffer, completion holds and the multiplier drain
  int entries_full = 0;
  int data_full = 0;
  int final_held = 0;
  int drain_waits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_issue.entry_credit_q == '0) entries_full++;
      for (int p = 0; p < P; p++) begin
        if (u_issue.data_credit_q[p] < ROW_BEATS_MAX) data_full++;
      end
      if (u_rob.u_win.head_held != '0) final_held++;
      if (u_rob.u_win.adm_cand && (u_rob.u_win.adm_mode == MODE_WSUM) &&
          (u_rob.u_win.mean_drain_q != '0))
        drain_waits++;
    end
  end

  // Run until every bag is written
  task automatic run_phase(string name, longint limit);
    longint start;
    int pieces0;
    start   = cycle;
    pieces0 = pieces_seen;
    phase_now = name;
    $display("rob: phase %s, %0d bags, %0d rows", name, bags.size() - bag_ptr,
             rows.size() - row_ptr);
    while (1) begin
      bit done;
      @(posedge clk);
      done = (bag_ptr == bags.size()) && (row_ptr == rows.size()) && (pool_q.size() == 0) &&
             (ctl_issued == ctl_done) && (direct_left == 0) && !drd_valid_q && (dexp.size() == 0);
      for (int i = 0; i < bags.size(); i++) if (!bags[i].written) done = 0;
      for (int p = 0; p < P; p++) if (mq[p].size() != 0) done = 0;
      if (done) break;
      if (cycle - start > limit) begin
        fail($sformatf("phase %s timed out after %0d cycles", name, limit));
        for (int i = 0; i < bags.size(); i++) begin
          if (!bags[i].written) begin
            $display("  bag %0d sample %0d feature %0d rows %0d pieces %0d/%0d", i, bags[i].sample,
                     bags[i].feature, bags[i].rows, bags[i].next_piece, bags[i].pieces);
            break;
          end
        end
        break;
      end
    end

    // Stop random control reads and strays, then drain the reads already made
    ctl_pct   = 0;
    stray_pct = 0;
    while ((ctl_issued != ctl_done) && (cycle - start <= limit)) @(posedge clk);
    if (ctl_issued != ctl_done) fail($sformatf("%0d control reads open", ctl_issued - ctl_done));
    repeat (20) @(posedge clk);
    hot_check_counts();
    $display("rob: phase %s done in %0d cycles, %0d pieces, %0d errors so far", name,
             cycle - start, pieces_seen - pieces0, errors);
  endtask

  task automatic set_defaults();
    ar_stall_pct = 10;
    lat_base = 20;
    lat_jitter = 40;
    pipe_stall_pct = 20;
    row_stall_pct = 10;
    bag_stall_pct = 10;
    write_lat = DEQ_STAGES + POOL_STAGES;
    ia_lat = 30;
    hold_grant = 0;
    hold_written = 0;
    ctl_pct = 0;
    stray_pct = 0;
    bag_lag = 0;
    hot_pct = 0;
    hot_ue_pct = 0;
    hot_clear();
  endtask

  // Phases
  task automatic phase_mixed(int samples);
    fmt_e fmts[];
    mode_e mode;
    int d;
    int f;
    set_defaults();
    ctl_pct   = 30;
    stray_pct = 5;
    bag_lag   = 2;
    hot_pct = 20;
    hot_ue_pct = 10;
    for (int s = 0; s < samples;) begin
      int job;
      int n;
      job = next_job++ % MAX_JOBS;
      mode = mode_e'($urandom_range(0, 2));
      d = 16 * $urandom_range(1, 16);
      f = $urandom_range(2, 6);
      fmts = new[5];
      for (int k = 0; k < 5; k++) fmts[k] = fmt_e'($urandom_range(0, 6));
      n = $urandom_range(1, 4);
      for (int k = 0; k < n; k++) begin
        add_sample(job, k == n - 1, f, mode, d, fmts, 0, 6, 4, 5);
        s++;
      end
    end

    // Fail a few beats, some of them shared by two rows
    for (int i = row_ptr; i < rows.size(); i++) begin
      if ($urandom_range(0, 99) < 3)
        err_beat[rows[i].addr/BEAT_BYTES+longint'($urandom_range(0, 1))] = 1'b1;
    end
    $display("rob: %0d FP8 rows cross a 4 KB page", fp8_split_rows(row_ptr));
    run_phase("mixed", 200000);
  endtask

  // Hits among misses in every format, at every granule offset, with double
  // errors inside and outside the row's elements
  task automatic phase_hot();
    fmt_e fmts[];
    int dims[6] = '{16, 32, 64, 96, 176, 256};
    int rows0;
    int pieces0;
    int ue0;
    set_defaults();
    ctl_pct = 10;
    hot_pct = 60;
    hot_ue_pct = 25;
    fmts = new[1];
    rows0 = hot_rows;
    pieces0 = hot_pieces;
    ue0 = hot_ue_pieces;
    for (int f = 0; f < 7; f++) begin
      fmts[0] = fmt_e'(f);
      foreach (dims[i]) begin
        int job;
        job = next_job++ % MAX_JOBS;
        for (int s = 0; s < 3; s++) add_sample(job, s == 2, 3, MODE_SUM, dims[i], fmts, 1, 8, 0, 0);
      end
    end

    // Failing beats under some hit rows, which must not be read
    for (int i = row_ptr; i < rows.size(); i++) begin
      if (rows[i].hit && ($urandom_range(0, 99) < 10)) err_beat[rows[i].addr/BEAT_BYTES] = 1'b1;
    end
    $display("rob: %0d hit rows, %0d cache beats pinned, %0d pins with a double error among their elements, %0d outside them",
             hot_rows - rows0, hot_fill, hot_pins_ue_checked, hot_pins_ue_unchecked);
    run_phase("hot", 200000);
    $display("rob: %0d hit pieces checked, %0d poisoned by a double error, %0d cache reads past an unchecked double error",
             hot_pieces - pieces0, hot_ue_pieces - ue0, hot_unchecked_reads);
    if (hot_ue_pieces == ue0) fail("no hit piece was poisoned");
    if (hot_unchecked_reads == 0) fail("no read passed an unchecked double error");
  endtask

  task automatic phase_split();
    fmt_e fmts[];
    int first;
    int split;
    longint unsigned page_end;
    set_defaults();
    fmts = new[1];

    // Rows that straddle a 4 KB page
    first = rows.size();
    for (int s = 0; s < 24; s++) begin
      int   sm;
      int   job;
      fmt_e fmt;
      int   d;
      job = next_job++ % MAX_JOBS;
      sm  = next_sample++;
      case (s % 4)
        0: begin
          fmt = FMT_FP32;
          d   = 256;
        end
        1: begin
          fmt = FMT_INT8;
          d   = 176;
        end
        default: begin
          fmt = (s % 4 == 2) ? FMT_FP8_E4M3 : FMT_FP8_E5M2;
          d   = 16 * $urandom_range(2, 16);
        end
      endcase
      add_bag(job, sm, 0, 1, 1'b1, FMT_BF16, MODE_SUM, d, 1,
              64'h11_0000_0000 + longint'(sm) * 64'h400, 1, 1'b0, 0);
      add_bag(job, sm, 1, 1, 1'b1, fmt, MODE_SUM, d, 6, 64'h0, 1, 1'b0, 0);
      for (int r = rows.size() - 6; r < rows.size(); r++) begin
        page_end = 64'h40_0000_0000 + longint'($urandom_range(1, 1000)) * 4096;
        if (is_fp8(fmt)) rows[r].addr = page_end - longint'(16 * $urandom_range(1, d / 16 - 1));
        else rows[r].addr = page_end - longint'(16 * $urandom_range(1, 40));
      end

      // An FP8 row that ends on the page boundary must not read the failing beat above it
      if (is_fp8(fmt)) begin
        page_end = 64'h41_0000_0000 + longint'(sm) * 4096;
        rows[rows.size()-6].addr = page_end - longint'(d);
        err_beat[page_end/BEAT_BYTES] = 1'b1;
      end
    end
    err_beat[rows[rows.size()-2].addr/BEAT_BYTES+1] = 1'b1;
    split = fp8_split_rows(first);
    $display("rob: %0d FP8 rows cross a 4 KB page", split);
    if (split == 0) fail("no FP8 row crosses a 4 KB page");
    run_phase("split", 100000);
  endtask

  task automatic phase_int8_d16();
    fmt_e fmts[];
    set_defaults();
    ar_stall_pct = 0;
    lat_jitter = 0;
    pipe_stall_pct = 0;
    row_stall_pct = 0;
    bag_stall_pct = 0;
    fmts = new[1];
    fmts[0] = FMT_INT8;
    for (int s = 0; s < 40; s++)
      add_sample(next_job % MAX_JOBS, s == 39, 4, MODE_SUM, 16, fmts, 6, 6, 0, 0);
    next_job++;
    run_phase("int8_d16", 50000);
    $display("rob: rows completing on both ports in one cycle: %0d", both_last);
    if ((P > 1) && (both_last == 0)) fail("no rows completed on both ports in one cycle");
  endtask

  task automatic phase_slverr_last();
    fmt_e fmts[];
    int sm;
    int job;
    int last_row;
    set_defaults();
    lat_jitter = 0;
    job = next_job++ % MAX_JOBS;
    sm = next_sample++;
    add_bag(job, sm, 0, 2, 1'b1, FMT_BF16, MODE_MEAN, 64, 1, 64'h12_0000_0000, 1, 1'b0, 0);
    add_bag(job, sm, 1, 2, 1'b1, FMT_BF16, MODE_MEAN, 64, 5, 64'h50_0000_0000, 1000, 1'b0, 0);
    add_bag(job, sm, 2, 2, 1'b1, FMT_BF16, MODE_MEAN, 64, 5, 64'h60_0000_0000, 1000, 1'b0, 0);

    // The last row of bag 1 fails and returns long after bag 2
    last_row = rows.size() - 6;
    rows[last_row].addr = 64'h70_0000_0000;
    err_beat[rows[last_row].addr/BEAT_BYTES] = 1'b1;
    extra_lat[rows[last_row].addr/BEAT_BYTES] = 400;
    run_phase("slverr_last", 20000);
  endtask

  task automatic phase_full();
    fmt_e fmts[];
    set_defaults();
    pipe_stall_pct = 100;
    fmts = new[1];
    fmts[0] = FMT_BF16;
    for (int s = 0; s < 16; s++)
      add_sample(next_job % MAX_JOBS, s == 15, 3, MODE_SUM, 32, fmts, 30, 40, 0, 0);
    fmts[0] = FMT_FP32;
    for (int s = 0; s < 16; s++)
      add_sample(next_job % MAX_JOBS, s == 15, 3, MODE_SUM, 256, fmts, 8, 20, 0, 0);
    next_job++;
    fork
      begin
        repeat (3000) @(posedge clk);
        pipe_stall_pct = 20;
      end
    join_none
    run_phase("full", 200000);
    $display("rob: cycles with every entry reserved: %0d, with a port's data store full: %0d",
             entries_full, data_full);
    if (entries_full == 0) fail("the row table never filled");
    if (data_full == 0) fail("no data store filled");
  endtask

  task automatic phase_rate(string name, fmt_e fmt, int d, int f, int nrows, real min_rate);
    fmt_e fmts[];
    longint t0;
    int p0;
    real rate;
    set_defaults();
    pipe_stall_pct = 100;
    ar_stall_pct = 0;
    fmts = new[1];
    fmts[0] = fmt;
    add_sample(next_job++ % MAX_JOBS, 1'b1, f, MODE_SUM, d, fmts, nrows, nrows, 0, 0);

    // Let every row land, then release at full rate
    fork
      begin
        repeat (1500) @(posedge clk);
        pipe_stall_pct = 0;
      end
    join_none
    first_piece = -1;
    p0 = pieces_seen;
    run_phase(name, 20000);
    rate = real'(pieces_seen - p0) / real'(last_piece_cycle - first_piece + 1);
    $display("rob: %s release rate %.3f pieces a cycle", name, rate);
    if (rate < min_rate) fail($sformatf("%s release rate %.3f below %.3f", name, rate, min_rate));
  endtask

  task automatic phase_admission();
    fmt_e fmts[];
    set_defaults();
    ia_lat = 400;
    write_lat = 40;
    fmts = new[2];
    fmts[0] = FMT_INT8;
    fmts[1] = FMT_FP16;

    // Alternate mean and weighted-sum jobs with slow slot grants
    for (int j = 0; j < 4; j++) begin
      int job;
      job = next_job++ % MAX_JOBS;
      for (int s = 0; s < 3; s++) begin
        add_sample(job, s == 2, 4, (j % 2 == 0) ? MODE_MEAN : MODE_WSUM, 64, fmts, 0, 4, 0, 0);
      end
    end
    fork
      begin
        hold_written = 1;
        repeat (800) @(posedge clk);
        hold_written = 0;
      end
    join_none
    run_phase("admission", 100000);
    $display(
        "rob: cycles with a completing piece held: %0d, weighted bag waiting for the drain: %0d",
        final_held, drain_waits);
    if (final_held == 0) fail("no completing piece was held");
    if (drain_waits == 0) fail("no weighted bag waited for the multiplier drain");
  endtask

  task automatic phase_starve(int d);
    fmt_e fmts [];
    int   first[$ ];
    set_defaults();
    lat_jitter = 5;
    fmts = new[1];
    fmts[0] = FMT_BF16;
    for (int s = 0; s < 8; s++) begin
      add_sample(next_job % MAX_JOBS, s == 7, 2, MODE_SUM, d, fmts, 2, 3, 0, 0);
      if (s < 2) first.push_back(bags[bags.size()-1].row0);
    end
    next_job++;

    // The first table row of samples 0 and 1 returns far behind the rest
    foreach (first[i]) begin
      rows[first[i]].addr = 64'h80_0000_0000 + longint'(i) * 4096;
      extra_lat[rows[first[i]].addr/BEAT_BYTES] = 3000;
    end
    run_phase($sformatf("starve_d%0d", d), 50000);
  endtask

  task automatic phase_far_ahead();
    fmt_e fmts[];
    set_defaults();
    fmts = new[1];
    fmts[0] = FMT_INT4;

    // A bag of 600 rows behind tokens that run far ahead of allocation
    bag_lag = 0;
    add_sample(next_job % MAX_JOBS, 1'b0, 2, MODE_SUM, 32, fmts, 600, 600, 2, 0);
    for (int s = 0; s < 6; s++)
      add_sample(next_job % MAX_JOBS, s == 5, 3, MODE_SUM, 32, fmts, 1, 3, 0, 0);
    next_job++;
    run_phase("far_ahead", 100000);
  endtask

  task automatic phase_ctl_shared();
    fmt_e fmts[];
    int shared0;
    set_defaults();
    ctl_pct = 100;
    lat_base = 30;
    lat_jitter = 30;
    fmts = new[1];
    fmts[0] = FMT_INT8;
    shared0 = ctl_shared;
    ctl_depth_max = 0;

    // Table array split at 4 KB, two bursts on one command tag
    for (int k = 0; k < 8; k++) begin
      longint unsigned base;
      base = 64'h38_0000_0000 + longint'(k) * 64'h1_0000;
      ctl_dir[0].push_back('{tag: k, addr: base + 64'hf80, len: 1});
      ctl_dir[0].push_back('{tag: k, addr: base + 64'h1000, len: 5});
    end

    // Three bursts on one index-stream tag
    for (int k = 0; k < 8; k++) begin
      longint unsigned base;
      base = 64'h39_0000_0000 + longint'(k) * 64'h1_0000;
      ctl_dir[2].push_back('{tag: 8 + k, addr: base + 64'h40, len: 3});
      ctl_dir[2].push_back('{tag: 8 + k, addr: base + 64'h200, len: 0});
      ctl_dir[2].push_back('{tag: 8 + k, addr: base + 64'hc00, len: 15});
    end

    // Row traffic alongside, and other tags until the shared ones have left
    for (int s = 0; s < 6; s++)
      add_sample(next_job % MAX_JOBS, s == 5, 3, MODE_SUM, 64, fmts, 2, 6, 0, 0);
    next_job++;
    fork
      begin
        while ((ctl_dir[0].size() != 0) || (ctl_dir[2].size() != 0)) @(posedge clk);
        repeat (300) @(posedge clk);
        ctl_pct = 0;
      end
    join_none
    run_phase("ctl_shared", 50000);
    $display("rob: %0d control bursts issued behind one on the same ID, at most %0d on one ID",
             ctl_shared - shared0, ctl_depth_max);
    if (ctl_depth_max < 3) fail("never three control bursts outstanding on one ID");
  endtask

  // Direct reads beside control reads and strays on both ports, then beside rows
  task automatic phase_direct();
    fmt_e fmts[];
    int sent0;
    int near0;
    set_defaults();
    ctl_pct = 60;
    stray_pct = 5;
    sent0 = direct_sent;
    near0 = direct_near_ctl;
    direct_left = 300;
    fork
      begin
        while (direct_left != 0) @(posedge clk);
        ctl_pct = 0;
      end
    join_none
    run_phase("direct", 100000);

    set_defaults();
    ctl_pct = 30;
    fmts = new[3];
    fmts[0] = FMT_BF16;
    fmts[1] = FMT_INT8;
    fmts[2] = FMT_FP32;
    for (int s = 0; s < 8; s++)
      add_sample(next_job % MAX_JOBS, s == 7, 3, MODE_SUM, 64, fmts, 2, 6, 0, 0);
    next_job++;
    direct_left = 150;
    run_phase("direct_rows", 100000);
    $display("rob: %0d direct reads, %0d beats, %0d split at 4 KB, %0d failing beats, %0d taken beside a control read",
             direct_sent - sent0, direct_beats, direct_splits, direct_errs,
             direct_near_ctl - near0);
    if (direct_splits == 0 || direct_errs == 0 || direct_near_ctl == near0)
      fail("direct reads never split, failed or met a control read");
  endtask

  task automatic phase_throughput(string name, fmt_e fmt, int d, int f, int nrows, int samples,
                                  int write_latency);
    fmt_e fmts [];
    int   p0;
    real  rate;
    set_defaults();
    lat_base = 180;
    lat_jitter = 40;
    ar_stall_pct = 10;
    pipe_stall_pct = 0;
    row_stall_pct = 0;
    bag_stall_pct = 0;
    write_lat = write_latency;
    ia_lat = 20;
    fmts = new[1];
    fmts[0] = fmt;
    for (int s = 0; s < samples; s++)
      add_sample(next_job % MAX_JOBS, s == samples - 1, f, MODE_SUM, d, fmts, nrows, nrows, 0, 0);
    next_job++;
    first_piece = -1;
    p0 = pieces_seen;
    run_phase(name, 100000);
    rate = real'(pieces_seen - p0) / real'(last_piece_cycle - first_piece + 1);
    $display("rob: %s, %s D=%0d, %0d rows a bag: %.3f pieces a cycle with %0d-cycle write latency",
             name, fmt.name(), d, nrows, rate, write_latency);
    if (rate < 0.9) fail($sformatf("%s release throughput %.3f below 0.9", name, rate));
  endtask

  // Phases named in a comma-separated list, or every one but the throughput runs
  function automatic bit want(string list, string name);
    int start;
    if ((list == "all") && (name.substr(0, 9) != "throughput")) return 1'b1;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if ((i == list.len()) || (list[i] == ",")) begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  // Sequence
  initial begin
    string phases;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phases=%s", phases)) phases = "all";
    void'($urandom(seed));
    for (int a = 0; a < NUM_ACC; a++) begin
      acc_owner[a] = -1;
      last_take[a][0] = -100;
      last_take[a][1] = -100;
    end
    set_defaults();
    $display("rob: %0d ports, %0d IDs a port, seed %0d, phases %s", P, IDS_PER_PORT, seed, phases);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if (want(phases, "mixed")) phase_mixed(300);
    if (want(phases, "ctl_shared")) phase_ctl_shared();
    if (want(phases, "hot")) phase_hot();
    if (want(phases, "split")) phase_split();
    if (want(phases, "int8_d16")) phase_int8_d16();
    if (want(phases, "slverr_last")) phase_slverr_last();
    if (want(phases, "full")) phase_full();
    if (want(phases, "rate")) begin
      phase_rate("rate_int8_d64", FMT_INT8, 64, 5, 60, 0.9);
      phase_rate("rate_bf16_d128", FMT_BF16, 128, 3, 120, 0.9);
      phase_rate("rate_fp32_d16", FMT_FP32, 16, 2, 60, 0.2);
    end
    if (want(phases, "admission")) phase_admission();
    if (want(phases, "starve")) begin
      phase_starve(16);
      phase_starve(256);
    end
    if (want(phases, "far_ahead")) phase_far_ahead();
    if (want(phases, "direct")) phase_direct();
    if (want(phases, "throughput") || want(phases, "throughput_short")) begin
      int lat;
      if (!$value$plusargs("write_lat=%d", lat)) lat = DEQ_STAGES + POOL_STAGES;
      if (want(phases, "throughput")) phase_throughput("throughput", FMT_BF16, 128, 3, 32, 48, lat);
      if (want(phases, "throughput_short"))
        phase_throughput("throughput_short", FMT_BF16, 128, 16, 4, 24, lat);
    end
    if (strays_sent != strays_seen)
      fail($sformatf("%0d strays sent, %0d flagged", strays_sent, strays_seen));
    if (cmd_ar_tags.size() != 0)
      fail($sformatf("%0d command processor reads never reported", cmd_ar_tags.size()));
    $display("rob: %0d command processor address handshakes reported", cmd_ar_seen);
    $display("rob: %0d strays flagged, %0d control reads, %0d row and control addresses",
             strays_seen, ctl_done, ar_count);
    $display("rob: %0d FP8 pieces checked", fp8_pieces);
    $display("rob: %0d hit rows, %0d hit pieces checked, %0d poisoned by the cache", hot_rows,
             hot_pieces, hot_ue_pieces);
    if (errors == 0) $display("PASS rob");
    else $display("FAIL rob: %0d errors", errors);
    $finish;
  end

endmodule
