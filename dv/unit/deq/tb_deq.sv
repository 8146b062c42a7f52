// Dequantizer testbench

module tb_deq
  import fsh_pkg::*;
;

  localparam int DATA_BITS = POOL_LANES * 32;
  localparam int PIECE_BYTES = 128;
  localparam int GRAN_BYTES = 16;
  localparam int ROW_BYTES_MAX = 4 * DEFAULT_D_MAX;
  localparam int END_RECORD = 8'hff;
  localparam int FORMATS = 7;
  localparam int FP8_ENCODINGS = 2;
  localparam int GRANULES = 4;
  localparam int CODES8 = 256;
  localparam int CODES4 = 16;
  localparam int CODES16 = 65536;
  localparam int UNCHECKED_PERCENT = 2;
  localparam int PATTERN_CYCLES = 1000;
  localparam int STALL_LIMIT = 2000;
  localparam int RESET_ROW = 50000;
  localparam int RESET_CYCLES = 3;
  localparam int REPORT_ROWS = 25000;
  localparam int CODES_RESET_ROW = 1000;
  localparam int CODES_REPORT_ROWS = 500;
  localparam logic [31:0] GRANULES_GIVEN = 32'h8000_0000;
  localparam int SHOWN_ERRORS = 10;

  // Piece in the release register or in the pipeline
  class piece_item;
    rel_t piece;
    logic [DATA_BITS-1:0] expect_data;
    logic [POOL_LANES-1:0] mask;
    int row;
    int classes;
    longint stamp;
  endclass

  // Stimulus, expected lanes and checks. The work is kept in class methods
  // because Verilator inlines module tasks at every call and unrolls their lane
  // loops there, which took the build past two minutes.
  class deq_bench;
    string format_names[FORMATS] = '{
        "FP32", "FP16", "BF16", "INT8", "INT4", "FP8 E4M3", "FP8 E5M2"
    };
    string class_names[12] = '{
        "special",
        "random",
        "moderate",
        "subnormal",
        "tiny",
        "huge",
        "overflow",
        "short",
        "cancel",
        "tie",
        "near",
        "float"
    };

    // Vector file and the current row
    int fd;
    bit file_done;
    bit fp8_codes;
    int report_rows;
    logic [7:0] row_image[ROW_BYTES_MAX];
    logic [31:0] expect_words[DEFAULT_D_MAX];

    // Pieces waiting, in the release register and in the pipeline
    piece_item pending[$];
    piece_item held;
    piece_item flight[$];

    // Run state and coverage
    int errors;
    longint cycle;
    longint enabled_edges;
    longint last_progress;
    int rows_read;
    int rows_by_format[FORMATS];
    int pieces_taken;
    int pieces_checked;
    int pieces_unchecked;
    longint lanes_checked[FORMATS];
    int stall_cycles;
    int bubble_cycles;
    int requeued;
    int en_percent;
    int valid_percent;
    int en_hold;
    bit burst_en;
    bit int8_seen[CODES8][POOL_LANES];
    bit int4_seen[CODES4][POOL_LANES];
    bit half_seen[2][CODES16];
    bit fp8_seen[FP8_ENCODINGS][CODES8][POOL_LANES][GRANULES];
    bit fp8_failed[FP8_ENCODINGS][CODES8];
    int gran_seen[FORMATS][GRANULES];

    function new(string path, bit codes_run);
      fd = $fopen(path, "rb");
      if (fd == 0) $fatal(1, "FAIL deq: cannot open %s", path);
      fp8_codes = codes_run;
      report_rows = codes_run ? CODES_REPORT_ROWS : REPORT_ROWS;
      if (codes_run) $display("deq: reading %s, FP8 codes", path);
      else $display("deq: reading %s", path);
      pick_pattern();
    endfunction

    function void error(string message);
      errors++;
      if (errors <= SHOWN_ERRORS) $display("ERROR deq cycle %0d: %s", cycle, message);
      if ($test$plusargs("stop_on_error")) $fatal(1, "FAIL deq: stopped at the first error");
    endfunction

    static function int row_size(int fmt, int dim);
      case (fmt)
        FMT_FP32: return 4 * dim;
        FMT_FP16, FMT_BF16: return 2 * dim;
        FMT_INT8: return dim + 8;
        FMT_FP8_E4M3, FMT_FP8_E5M2: return dim;
        default: return dim / 2 + 8;
      endcase
    endfunction

    // Byte offset of a piece in its row
    static function int piece_offset(int fmt, int chunk, int half);
      case (fmt)
        FMT_FP32: return (chunk * POOL_LANES + half * POOL_LANES / 2) * 4;
        FMT_FP16, FMT_BF16: return chunk * POOL_LANES * 2;
        FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return chunk * POOL_LANES;
        default: return chunk * POOL_LANES / 2;
      endcase
    endfunction

    // Input code of a lane, taken from the window as the lane table places it
    static function logic [31:0] lane_code(rel_t piece, int lane);
      int start = GRAN_BYTES * int'(piece.gran);
      case (piece.ctl.fmt)
        FMT_FP32: return piece.data[8*(start+4*(lane%(POOL_LANES/2)))+:32];
        FMT_FP16, FMT_BF16: return 32'(piece.data[8*(start+2*lane)+:16]);
        FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return 32'(piece.data[8*(start+lane)+:8]);
        default: return 32'(piece.data[8*(start+lane/2)+4*(lane%2)+:4]);
      endcase
    endfunction

    function rel_t random_piece();
      logic [(($bits(rel_t) + 31) / 32)*32-1:0] bits;
      for (int i = 0; i < $bits(bits); i += 32) bits[i+:32] = $urandom;
      return rel_t'(bits[$bits(rel_t)-1:0]);
    endfunction

    // A legal piece of random contents
    function rel_t stray_piece();
      rel_t piece = random_piece();
      int dim_code = $urandom_range((1 << DIM_W) - 1);
      int chunk = $urandom_range(dim_code / 4);
      piece.ctl.fmt = fmt_e'($urandom_range(FMT_FP8_E5M2));
      piece.ctl.meta.dim = DIM_W'(dim_code);
      piece.ctl.chunk = CHUNK_W'(chunk);
      piece.ctl.half = piece.ctl.fmt == FMT_FP32 && dim_code >= 4 * chunk + 2 && 1'($urandom);
      return piece;
    endfunction

    // Cut one piece of the current row
    function piece_item make_piece(int fmt, int dim_code, int chunk, int half, logic [31:0] scale,
                                   logic [31:0] bias, int classes, logic [31:0] placement);
      piece_item item = new();
      int gran = $urandom_range(GRANULES - 1);
      int offset = piece_offset(fmt, chunk, half);
      int size = row_size(fmt, (dim_code + 1) * DIM_STEP);
      rel_t piece = random_piece();

      piece.ctl.fmt = fmt_e'(fmt);
      piece.ctl.mode = mode_e'($urandom_range(MODE_WSUM));
      piece.ctl.meta.dim = DIM_W'(dim_code);
      piece.ctl.chunk = CHUNK_W'(chunk);
      piece.ctl.half = half[0];
      piece.ctl.empty = 1'b0;
      piece.ctl.poison = 1'b0;
      if (placement & GRANULES_GIVEN) gran = int'(placement[2*chunk+:2]);
      piece.gran = REL_GRAN_W'(gran);
      if (fmt == FMT_INT8 || fmt == FMT_INT4) begin
        piece.scale = scale;
        piece.bias  = bias;
      end
      for (int j = 0; j < PIECE_BYTES && offset + j < size; j++) begin
        piece.data[8*(GRAN_BYTES*gran+j)+:8] = row_image[offset+j];
      end

      item.mask = pool_lane_mask(piece.ctl.meta.dim, piece.ctl.chunk, fmt == FMT_FP32, half[0]);
      item.expect_data = '0;
      for (int lane = 0; lane < POOL_LANES; lane++) begin
        if (item.mask[lane]) item.expect_data[32*lane+:32] = expect_words[chunk*POOL_LANES+lane];
      end

      item.piece = piece;
      item.row = rows_read - 1;
      item.classes = classes;
      return item;
    endfunction

    // Queue a piece, and now and then a poisoned or empty copy, whose lanes carry no data
    function void queue_piece(piece_item item);
      piece_item copy;
      pending.push_back(item);
      if ($urandom_range(99) >= UNCHECKED_PERCENT) return;
      copy = new item;
      copy.mask = '0;
      copy.piece.gran = REL_GRAN_W'($urandom);
      if (!copy.piece.ctl.half && $urandom_range(1) == 0) copy.piece.ctl.empty = 1'b1;
      else copy.piece.ctl.poison = 1'b1;
      pending.push_back(copy);
    endfunction

    // Read the next row and queue its pieces
    function void read_row();
      logic [127:0] header;
      int fmt;
      int dim_code;
      int dim;
      int classes;
      logic [31:0] scale;
      logic [31:0] bias;
      logic [31:0] placement;
      int count;
      int size;

      count = $fread(header, fd);
      if (count != 16) $fatal(1, "FAIL deq: vector file ends without its end record");
      fmt = int'(header[103:96]);
      if (fmt == END_RECORD) begin
        file_done = 1'b1;
        $fclose(fd);
        return;
      end
      if (fmt >= FORMATS) $fatal(1, "FAIL deq: unparsed record after row %0d", rows_read);
      dim_code = int'(header[111:104]);
      classes = int'(header[119:112]);
      scale = header[95:64];
      bias = header[63:32];
      placement = header[31:0];
      dim = (dim_code + 1) * DIM_STEP;
      if (dim > DEFAULT_D_MAX) $fatal(1, "FAIL deq: row %0d has D %0d", rows_read, dim);
      size = row_size(fmt, dim);
      count = $fread(row_image, fd, 0, size);
      if (count != size) $fatal(1, "FAIL deq: row %0d image cut short", rows_read);
      count = $fread(expect_words, fd, 0, dim);
      if (count != 4 * dim) $fatal(1, "FAIL deq: row %0d expected lanes cut short", rows_read);
      rows_read++;
      rows_by_format[fmt]++;
      if (rows_read % report_rows == 0) begin
        $display("deq: %0d rows read, %0d pieces checked, cycle %0d", rows_read, pieces_checked,
                 cycle);
      end

      // Release FP32 halves in either order
      for (int chunk = 0; chunk * POOL_LANES < dim; chunk++) begin
        if (fmt == FMT_FP32 && dim_code >= 4 * chunk + 2) begin
          int first = $urandom_range(1);
          queue_piece(make_piece(fmt, dim_code, chunk, first, scale, bias, classes, placement));
          queue_piece(make_piece(fmt, dim_code, chunk, 1 - first, scale, bias, classes, placement));
        end else begin
          queue_piece(make_piece(fmt, dim_code, chunk, 0, scale, bias, classes, placement));
        end
      end
    endfunction

    function string describe(piece_item item, int lane);
      int fmt = int'(item.piece.ctl.fmt);
      string text = $sformatf(
          "row %0d %s D %0d chunk %0d half %0d gran %0d lane %0d code %h",
          item.row,
          format_names[fmt],
          (int'(item.piece.ctl.meta.dim) + 1) * DIM_STEP,
          item.piece.ctl.chunk,
          item.piece.ctl.half,
          item.piece.gran,
          lane,
          lane_code(item.piece, lane)
      );
      if (fmt != FMT_INT8 && fmt != FMT_INT4) return text;
      return $sformatf("%s scale %h (%s) bias %h (%s)", text, item.piece.scale,
                       class_names[item.classes%16], item.piece.bias, class_names[item.classes/16]);
    endfunction

    // Compare the output of the cycle that ended with the piece due in it
    function void check_output(bit en, logic valid, dpiece_t out);
      piece_item item;
      longint due = enabled_edges - DEQ_STAGES + 1;
      while (flight.size() != 0 && flight[0].stamp < due) begin
        error($sformatf("row %0d chunk %0d never appeared", flight[0].row,
                        flight[0].piece.ctl.chunk));
        void'(flight.pop_front());
      end
      if (flight.size() == 0 || flight[0].stamp != due) begin
        if (valid !== 1'b0) error($sformatf("valid %b with no piece due", valid));
        return;
      end

      item = flight[0];
      if (valid !== 1'b1) error($sformatf("valid %b, row %0d due", valid, item.row));
      if (out.ctl !== item.piece.ctl) begin
        error($sformatf("row %0d control %h, expected %h", item.row, out.ctl, item.piece.ctl));
      end
      for (int lane = 0; lane < POOL_LANES; lane++) begin
        if (item.mask[lane] && out.data[32*lane+:32] !== item.expect_data[32*lane+:32]) begin
          error($sformatf("%s: got %h, expected %h", describe(item, lane), out.data[32*lane+:32],
                          item.expect_data[32*lane+:32]));
          if (fmt_fp8(item.piece.ctl.fmt)) begin
            fp8_failed[int'(item.piece.ctl.fmt)-FMT_FP8_E4M3][lane_code(item.piece, lane)] = 1'b1;
          end
        end
      end
      if (!en) return;

      // Count what the enabled edge takes
      void'(flight.pop_front());
      last_progress = cycle;
      if (item.mask == '0) begin
        pieces_unchecked++;
        return;
      end
      pieces_checked++;
      gran_seen[item.piece.ctl.fmt][item.piece.gran]++;
      for (int lane = 0; lane < POOL_LANES; lane++) begin
        if (item.mask[lane]) begin
          logic [31:0] code = lane_code(item.piece, lane);
          lanes_checked[item.piece.ctl.fmt]++;
          case (item.piece.ctl.fmt)
            FMT_INT8: int8_seen[code[7:0]][lane] = 1'b1;
            FMT_INT4: int4_seen[code[3:0]][lane] = 1'b1;
            FMT_FP16: half_seen[0][code[15:0]] = 1'b1;
            FMT_BF16: half_seen[1][code[15:0]] = 1'b1;
            FMT_FP8_E4M3, FMT_FP8_E5M2: begin
              int encoding = int'(item.piece.ctl.fmt) - FMT_FP8_E4M3;
              fp8_seen[encoding][code[7:0]][lane][item.piece.gran] = 1'b1;
            end
            default: ;
          endcase
        end
      end
    endfunction

    // Pick the enable and valid mix of the next stretch
    function void pick_pattern();
      case ($urandom_range(5))
        0, 1: begin
          en_percent = 100;
          valid_percent = 100;
        end
        2: begin
          en_percent = 75;
          valid_percent = 100;
        end
        3: begin
          en_percent = 100;
          valid_percent = 70;
        end
        4: begin
          en_percent = 60;
          valid_percent = 85;
        end
        default: begin
          en_percent = 101;
          valid_percent = 95;
        end
      endcase
    endfunction

    function bit next_enable();
      if (en_percent <= 100) return $urandom_range(99) < en_percent;
      // long stalls and long runs
      if (en_hold == 0) begin
        burst_en = !burst_en;
        en_hold  = burst_en ? $urandom_range(1, 40) : $urandom_range(1, 12);
      end
      en_hold--;
      return burst_en;
    endfunction

    // Put pieces lost in a reset back at the head of the queue
    function void requeue();
      if (held != null) begin
        pending.push_front(held);
        requeued++;
        held = null;
      end
      while (flight.size() != 0) begin
        pending.push_front(flight.pop_back());
        requeued++;
      end
    endfunction

    // One clock edge: check the ended cycle, then choose the next one's inputs
    function void step(bit en, bit rst_n, logic valid, dpiece_t out, output bit en_next,
                       output bit load, output logic next_valid, output rel_t next_piece);
      cycle++;
      check_output(en, valid, out);
      if (!en) stall_cycles++;
      if (!rst_n) begin
        requeue();
      end else if (en) begin
        enabled_edges++;
        if (held != null) begin
          held.stamp = enabled_edges;
          flight.push_back(held);
          held = null;
          pieces_taken++;
        end else begin
          bubble_cycles++;
        end
      end

      // A piece the enable did not take is shown again in the next enabled cycle
      if (held != null) begin
        pending.push_front(held);
        held = null;
      end

      if (cycle % PATTERN_CYCLES == 0) pick_pattern();
      en_next = next_enable();
      load = 1'b1;
      next_valid = 1'b0;
      next_piece = random_piece();
      if (!rst_n) return;

      // A stalled cycle keeps the input or shows a stray piece, which the unit must ignore
      if (!en_next) begin
        load = 1'($urandom);
        next_valid = 1'($urandom);
        next_piece = stray_piece();
        return;
      end
      if (pending.size() == 0 && !file_done) read_row();
      if (pending.size() == 0 || $urandom_range(99) >= valid_percent) return;
      held = pending.pop_front();
      next_valid = 1'b1;
      next_piece = held.piece;
    endfunction

    function bit finished();
      return file_done && pending.size() == 0 && held == null && flight.size() == 0;
    endfunction

    function void require(bit condition, string message);
      if (!condition) error($sformatf("coverage: %s", message));
    endfunction

    // Count the FP8 codes, code and lane pairs, and pairs at each granule seen
    function void fp8_counts(int encoding, output int codes, output int pairs, output int triples,
                             output string failed);
      codes = 0;
      pairs = 0;
      triples = 0;
      failed = "";
      for (int code = 0; code < CODES8; code++) begin
        bit code_seen = 1'b0;
        for (int lane = 0; lane < POOL_LANES; lane++) begin
          bit lane_seen = 1'b0;
          for (int g = 0; g < GRANULES; g++) begin
            triples += int'(fp8_seen[encoding][code][lane][g]);
            lane_seen |= fp8_seen[encoding][code][lane][g];
          end
          pairs += int'(lane_seen);
          code_seen |= lane_seen;
        end
        codes += int'(code_seen);
        if (fp8_failed[encoding][code]) failed = $sformatf("%s %02h", failed, code);
      end
    endfunction

    // Summary and coverage
    function void report(int resets);
      int int8_missing = 0;
      int int4_missing = 0;
      int half_missing[2] = '{0, 0};
      int fp8_codes_seen[FP8_ENCODINGS];
      int fp8_pairs[FP8_ENCODINGS];
      int fp8_triples[FP8_ENCODINGS];
      string fp8_failures[FP8_ENCODINGS];
      foreach (int8_seen[code, lane]) int8_missing += int'(!int8_seen[code][lane]);
      foreach (int4_seen[code, lane]) int4_missing += int'(!int4_seen[code][lane]);
      foreach (half_seen[f, code]) half_missing[f] += int'(!half_seen[f][code]);
      $display("deq: %0d rows (FP32 %0d, FP16 %0d, BF16 %0d, INT8 %0d, INT4 %0d, FP8 E4M3 %0d, FP8 E5M2 %0d)",
               rows_read, rows_by_format[FMT_FP32], rows_by_format[FMT_FP16], rows_by_format[FMT_BF16], rows_by_format[FMT_INT8], rows_by_format[FMT_INT4],
               rows_by_format[FMT_FP8_E4M3], rows_by_format[FMT_FP8_E5M2]);
      $display("deq: %0d pieces taken, %0d checked, %0d poisoned or empty, %0d requeued by the reset",
               pieces_taken, pieces_checked, pieces_unchecked, requeued);
      $display("deq: lanes checked FP32 %0d, FP16 %0d, BF16 %0d, INT8 %0d, INT4 %0d, FP8 E4M3 %0d, FP8 E5M2 %0d",
               lanes_checked[FMT_FP32], lanes_checked[FMT_FP16], lanes_checked[FMT_BF16],
               lanes_checked[FMT_INT8], lanes_checked[FMT_INT4], lanes_checked[FMT_FP8_E4M3],
               lanes_checked[FMT_FP8_E5M2]);
      $display("deq: %0d cycles, %0d stalled, %0d bubbles", cycle, stall_cycles, bubble_cycles);
      for (int e = 0; e < FP8_ENCODINGS; e++) begin
        fp8_counts(e, fp8_codes_seen[e], fp8_pairs[e], fp8_triples[e], fp8_failures[e]);
        $display("deq: %s, %0d of %0d codes checked, %0d of %0d code and lane pairs, %0d of %0d at every granule",
                 format_names[FMT_FP8_E4M3+e], fp8_codes_seen[e], CODES8, fp8_pairs[e],
                 CODES8 * POOL_LANES, fp8_triples[e], CODES8 * POOL_LANES * GRANULES);
        if (fp8_failures[e] != "") begin
          $display("deq: %s codes with a wrong lane:%s", format_names[FMT_FP8_E4M3+e],
                   fp8_failures[e]);
        end
      end
      require(resets == 1, "a reset in mid-run");
      require(stall_cycles > 0 && bubble_cycles > 0, "stalls and bubbles");
      require(pieces_unchecked > 0, "poisoned and empty pieces");

      // The FP8 codes run needs every code on every lane at every granule
      if (fp8_codes) begin
        for (int e = 0; e < FP8_ENCODINGS; e++) begin
          require(fp8_triples[e] == CODES8 * POOL_LANES * GRANULES,
                  $sformatf("every %s code on every lane at every granule",
                            format_names[FMT_FP8_E4M3+e]));
        end
        for (int f = 0; f < FORMATS; f++) begin
          require(fmt_fp8(fmt_e'(f)) == (rows_by_format[f] > 0),
                  $sformatf("%s rows only in FP8 formats", format_names[f]));
        end
      end else begin
        $display("deq: INT8 %0d and INT4 %0d code and lane pairs missed, FP16 %0d and BF16 %0d codes missed",
                 int8_missing, int4_missing, half_missing[0], half_missing[1]);
        require(int8_missing == 0, "every INT8 code on every lane");
        require(int4_missing == 0, "every INT4 code on every lane");
        require(half_missing[0] == 0 && half_missing[1] == 0, "every FP16 and BF16 code");
        for (int f = 0; f < FORMATS; f++) begin
          require(rows_by_format[f] > 0, $sformatf("%s rows", format_names[f]));
        end
      end
      for (int f = 0; f < FORMATS; f++) begin
        if (rows_by_format[f] == 0) continue;
        for (int g = 0; g < GRANULES; g++)
        require(gran_seen[f][g] > 0, $sformatf("%s granule %0d", format_names[f], g));
      end
      if (errors == 0) $display("PASS deq");
      else $display("FAIL deq: %0d errors", errors);
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic pool_pipe_en;
  logic rob_deq_valid;
  rel_t rob_deq_piece;
  logic deq_pool_valid;
  dpiece_t deq_pool_piece;

  always #1 clk = ~clk;

  fsh_deq u_deq (
      .clk           (clk),
      .rst_n         (rst_n),
      .pool_pipe_en  (pool_pipe_en),
      .rob_deq_valid (rob_deq_valid),
      .rob_deq_piece (rob_deq_piece),
      .deq_pool_valid(deq_pool_valid),
      .deq_pool_piece(deq_pool_piece)
  );

  deq_bench bench;
  int resets;

  // Check the ended cycle and drive the next
  task automatic clock();
    bit en_next;
    bit load;
    logic next_valid;
    rel_t next_piece;
    @(posedge clk);
    bench.step(pool_pipe_en, rst_n, deq_pool_valid, deq_pool_piece, en_next, load, next_valid,
               next_piece);
    pool_pipe_en <= en_next;
    if (load || !rst_n) begin
      rob_deq_valid <= next_valid;
      rob_deq_piece <= next_piece;
    end
  endtask

  initial begin
    string path;
    bit fp8_codes;
    int reset_row;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL deq: no +vectors= file given");
    fp8_codes = $test$plusargs("fp8_codes");
    reset_row = fp8_codes ? CODES_RESET_ROW : RESET_ROW;
    void'($value$plusargs("reset_row=%d", reset_row));
    bench = new(path, fp8_codes);

    rst_n = 1'b0;
    pool_pipe_en = 1'b0;
    rob_deq_valid = 1'b0;
    rob_deq_piece = bench.random_piece();
    repeat (4) @(posedge clk);
    if (deq_pool_valid !== 1'b0) bench.error("valid out of reset");
    @(negedge clk) rst_n = 1'b1;

    $display("deq: running");
    forever begin
      clock();
      if (bench.finished()) break;
      if (bench.cycle - bench.last_progress > STALL_LIMIT) begin
        bench.error($sformatf("no piece left the unit for %0d cycles", STALL_LIMIT));
        break;
      end

      // Reset once in mid-run with pieces in the pipeline
      if (resets == 0 && bench.rows_read >= reset_row && bench.flight.size() > 2) begin
        @(negedge clk) rst_n = 1'b0;
        bench.requeue();
        #0.1;
        if (deq_pool_valid !== 1'b0) bench.error("valid still set after the reset was asserted");
        resets++;
        repeat (RESET_CYCLES) clock();
        @(negedge clk) rst_n = 1'b1;
      end
    end

    // Nothing more may come out
    repeat (2 * DEQ_STAGES) clock();
    bench.report(resets);
    $finish;
  end

endmodule
