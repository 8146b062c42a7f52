// SECDED encoder and decoder test

module tb_secded (
    output logic done,
    output int   errors
);

  logic [63:0] enc_data;
  logic [ 7:0] enc_check;
  logic [63:0] dec_data_in;
  logic [ 7:0] dec_check_in;
  logic [63:0] dec_data_out;
  logic        dec_err_single;
  logic        dec_err_double;

  fsh_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  fsh_secded_dec u_dec (
      .data_in   (dec_data_in),
      .check_in  (dec_check_in),
      .data_out  (dec_data_out),
      .err_single(dec_err_single),
      .err_double(dec_err_double)
  );

  // Apply a codeword and compare against the flip bookkeeping
  task automatic apply(input logic [71:0] codeword, input logic [63:0] data, input int flips,
                       input int first, input int second);
    dec_data_in  = codeword[63:0];
    dec_check_in = codeword[71:64];
    #1ps;
    if (flips == 0 && (dec_data_out != data || dec_err_single || dec_err_double)) begin
      errors++;
      if (errors < 10) $display("ERROR secded: clean word %h reported an error", data);
    end
    if (flips == 1 && (dec_data_out != data || !dec_err_single || dec_err_double)) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR secded: word %h flip %0d gave %h single %0b double %0b", data, first,
                 dec_data_out, dec_err_single, dec_err_double);
      end
    end
    if (flips == 2 && (dec_err_single || !dec_err_double)) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR secded: word %h flips %0d %0d gave single %0b double %0b", data, first,
                 second, dec_err_single, dec_err_double);
      end
    end
  endtask

  initial begin
    string        path;
    int           file;
    int           count;
    int           words_done;
    logic  [63:0] data;
    logic  [ 7:0] check;
    logic  [71:0] codeword;
    done   = 1'b0;
    errors = 0;

    // Open the reference vectors
    if (!$value$plusargs("secded_vectors=%s", path)) begin
      $display("ERROR secded: no +secded_vectors given");
      errors++;
      done = 1'b1;
    end else begin
      file = $fopen(path, "r");
      if (file == 0) begin
        $display("ERROR secded: cannot open %s", path);
        errors++;
      end else if ($fscanf(file, "%d", count) != 1 || count < 1) begin
        $display("ERROR secded: bad vector count in %s", path);
        errors++;
      end else begin
        words_done = 0;
        for (int w = 0; w < count; w++) begin
          if ($fscanf(file, "%h %h", data, check) != 2) begin
            $display("ERROR secded: vector %0d unreadable", w);
            errors++;
            break;
          end

          // Encoder against the reference
          enc_data = data;
          #1ps;
          if (enc_check !== check) begin
            errors++;
            if (errors < 10)
              $display("ERROR secded: data %h check %h expected %h", data, enc_check, check);
          end

          // Clean, single and double flips
          codeword = {check, data};
          apply(codeword, data, 0, 0, 0);
          for (int i = 0; i < 72; i++) begin
            apply(codeword ^ (72'(1) << i), data, 1, i, 0);
            for (int j = i + 1; j < 72; j++) begin
              apply(codeword ^ (72'(1) << i) ^ (72'(1) << j), data, 2, i, j);
            end
          end
          words_done++;
          if (words_done % 1000 == 0) $display("secded: %0d of %0d words", words_done, count);
        end
        $display("secded: %0d words, %0d flip patterns each, %0d errors", words_done,
                 1 + 72 + 72 * 71 / 2, errors);
        if (words_done != count) errors++;
      end
      done = 1'b1;
    end
  end

endmodule
