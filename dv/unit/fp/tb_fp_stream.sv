// Vector stream for one floating-point primitive

module tb_fp_stream #(
    parameter string NAME       = "",
    parameter int    STAGES     = 0,
    parameter int    A_W        = 32,
    parameter int    B_W        = 32,
    parameter int    R_W        = 32,
    parameter bit    TWO_INPUTS = 1'b1
) (
    input  logic           clk,
    output logic           en,
    output logic [A_W-1:0] a,
    output logic [B_W-1:0] b,
    input  logic [R_W-1:0] result,
    output logic           done,
    output int             vectors,
    output int             misses
);

  localparam int MAX_CLASSES = 64;
  localparam int PROGRESS_STEP = 100000;

  string directory;
  int stall_percent;
  int print_limit;
  string class_names[$];
  int unsigned vector_class[$];
  logic [31:0] vector_a[$];
  logic [31:0] vector_b[$];
  logic [31:0] vector_expected[$];
  int class_vectors[MAX_CLASSES];
  int class_misses[MAX_CLASSES];
  int stall_errors;
  int checked;

  task automatic load();
    int fd;
    int code;
    int unsigned label;
    logic [31:0] x;
    logic [31:0] y;
    logic [31:0] expected;
    string name;

    fd = $fopen({directory, "/", NAME, ".classes"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s/%s.classes", NAME, directory, NAME);
    while ($fscanf(fd, "%s", name) == 1) class_names.push_back(name);
    $fclose(fd);
    if (class_names.size() == 0 || class_names.size() > MAX_CLASSES) begin
      $fatal(1, "%s: %0d vector classes", NAME, class_names.size());
    end

    fd = $fopen({directory, "/", NAME, ".vec"}, "r");
    if (fd == 0) $fatal(1, "%s: cannot open %s/%s.vec", NAME, directory, NAME);
    forever begin
      code = $fscanf(fd, "%h %h %h %h\n", label, x, y, expected);
      if (code != 4) begin
        if ($feof(fd)) break;
        $fatal(1, "%s: unparsed vector line %0d", NAME, vector_a.size() + 1);
      end
      if (label >= class_names.size()) $fatal(1, "%s: unknown class %0d", NAME, label);
      vector_class.push_back(label);
      vector_a.push_back(x);
      vector_b.push_back(y);
      vector_expected.push_back(expected);
    end
    $fclose(fd);
    if (vector_a.size() == 0) $fatal(1, "%s: no vectors", NAME);
    $display("tb_fp: %s loaded %0d vectors, %0d stages", NAME, vector_a.size(), STAGES);
  endtask

  function automatic void check(int index, logic [R_W-1:0] got);
    int label;
    label = vector_class[index];
    class_vectors[label]++;
    checked++;
    if (got !== vector_expected[index][R_W-1:0]) begin
      misses++;
      class_misses[label]++;
      if (misses <= print_limit) begin
        if (TWO_INPUTS) begin
          $display("MISS %s vector %0d class %s a %h b %h got %h expected %h", NAME, index,
                   class_names[label], vector_a[index][A_W-1:0], vector_b[index][B_W-1:0], got,
                   vector_expected[index][R_W-1:0]);
        end else begin
          $display("MISS %s vector %0d class %s in %h got %h expected %h", NAME, index,
                   class_names[label], vector_a[index][A_W-1:0], got,
                   vector_expected[index][R_W-1:0]);
        end
      end
    end
    if (checked % PROGRESS_STEP == 0) begin
      $display("tb_fp: %s %0d of %0d checked", NAME, checked, vector_a.size());
    end
  endfunction

  function automatic void summarize();
    $display("tb_fp: %s %0d vectors, %0d misses, %0d stall errors", NAME, checked,
             misses - stall_errors, stall_errors);
    foreach (class_names[label]) begin
      string padded;
      padded = class_names[label];
      while (padded.len() < 24) padded = {padded, " "};
      $display("tb_fp:   %s %8d vectors %8d misses", padded, class_vectors[label],
               class_misses[label]);
    end
    if (misses > print_limit) begin
      $display("tb_fp: %s printed the first %0d misses only", NAME, print_limit);
    end
  endfunction

  // stream the vectors
  initial begin
    int issued;
    int index;
    int shadow[$];
    logic enable;
    logic [R_W-1:0] held;

    en = 1'b0;
    a = '0;
    b = '0;
    done = 1'b0;
    misses = 0;
    vectors = 0;
    stall_errors = 0;
    checked = 0;
    if (!$value$plusargs("vectors=%s", directory)) $fatal(1, "%s: +vectors=DIR missing", NAME);
    if (!$value$plusargs("stall_percent=%d", stall_percent)) stall_percent = 25;
    if (!$value$plusargs("print_limit=%d", print_limit)) print_limit = 100;
    if (stall_percent < 0 || stall_percent > 90) $fatal(1, "%s: stall percent out of range", NAME);
    load();
    vectors = vector_a.size();

    @(negedge clk);
    if (STAGES == 0) begin
      // Apply at the falling edge and check at the rising edge.
      for (int i = 0; i < vectors; i++) begin
        a = vector_a[i][A_W-1:0];
        b = vector_b[i][B_W-1:0];
        @(posedge clk);
        check(i, result);
        @(negedge clk);
      end
    end else begin
      // Track each vector through the pipeline, moving only on enabled edges.
      issued = 0;
      held   = result;
      while (checked < vectors) begin
        enable = $urandom_range(99) >= stall_percent;
        index  = -1;
        if (enable && issued < vectors) begin
          index = issued;
          issued++;
          a = vector_a[index][A_W-1:0];
          b = vector_b[index][B_W-1:0];
        end else begin
          a = A_W'($urandom);
          b = B_W'($urandom);
        end
        en = enable;
        @(negedge clk);

        if (enable) begin
          shadow.push_front(index);
          if (shadow.size() == STAGES) begin
            index = shadow.pop_back();
            if (index >= 0) check(index, result);
          end
        end else if (result !== held) begin
          stall_errors++;
          misses++;
          if (misses <= print_limit) begin
            $display("MISS %s output changed during a stall, %h to %h", NAME, held, result);
          end
        end
        held = result;
      end
      en = 1'b0;
    end

    summarize();
    done = 1'b1;
  end

endmodule
