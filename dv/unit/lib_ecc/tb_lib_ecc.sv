module tb_lib_ecc;
  import ery_ecc_pkg::*;

  int unsigned seed;
  int errors;
  int checks;

  function automatic bit odd_weight_three_up(logic [7:0] column);
    return ($countones(column) % 2 == 1) && ($countones(column) >= 3);
  endfunction

  task automatic check39(input logic [31:0] data, input bit all_pairs);
    logic [38:0] codeword;
    ecc39_dec_t result;

    codeword = ecc39_encode(data);
    checks++;
    if (codeword[31:0] !== data) begin
      errors++;
      $display("FAIL ecc39 layout data %h codeword %h", data, codeword);
    end

    result = ecc39_decode(codeword);
    checks++;
    if (result !== {data, 1'b0, 1'b0}) begin
      errors++;
      $display("FAIL ecc39 clean data %h got %h c%0b u%0b", data, result.data, result.corrected,
               result.uncorrectable);
    end

    for (int i = 0; i < 39; i++) begin
      result = ecc39_decode(codeword ^ (39'd1 << i));
      checks++;
      if (result !== {data, 1'b1, 1'b0}) begin
        errors++;
        $display("FAIL ecc39 single bit %0d data %h got %h c%0b u%0b", i, data, result.data,
                 result.corrected, result.uncorrectable);
      end
    end

    if (all_pairs) begin
      for (int i = 0; i < 39; i++) begin
        for (int j = i + 1; j < 39; j++) begin
          result = ecc39_decode(codeword ^ (39'd1 << i) ^ (39'd1 << j));
          checks++;
          if (result.corrected !== 1'b0 || result.uncorrectable !== 1'b1) begin
            errors++;
            $display("FAIL ecc39 double bits %0d %0d data %h c%0b u%0b", i, j, data,
                     result.corrected, result.uncorrectable);
          end
        end
      end
    end
  endtask

  task automatic check72(input logic [63:0] data, input bit all_pairs);
    logic [71:0] codeword;
    ecc72_dec_t result;

    codeword = ecc72_encode(data);
    checks++;
    if (codeword[63:0] !== data) begin
      errors++;
      $display("FAIL ecc72 layout data %h codeword %h", data, codeword);
    end

    result = ecc72_decode(codeword);
    checks++;
    if (result !== {data, 1'b0, 1'b0}) begin
      errors++;
      $display("FAIL ecc72 clean data %h got %h c%0b u%0b", data, result.data, result.corrected,
               result.uncorrectable);
    end

    for (int i = 0; i < 72; i++) begin
      result = ecc72_decode(codeword ^ (72'd1 << i));
      checks++;
      if (result !== {data, 1'b1, 1'b0}) begin
        errors++;
        $display("FAIL ecc72 single bit %0d data %h got %h c%0b u%0b", i, data, result.data,
                 result.corrected, result.uncorrectable);
      end
    end

    if (all_pairs) begin
      for (int i = 0; i < 72; i++) begin
        for (int j = i + 1; j < 72; j++) begin
          result = ecc72_decode(codeword ^ (72'd1 << i) ^ (72'd1 << j));
          checks++;
          if (result.corrected !== 1'b0 || result.uncorrectable !== 1'b1) begin
            errors++;
            $display("FAIL ecc72 double bits %0d %0d data %h c%0b u%0b", i, j, data,
                     result.corrected, result.uncorrectable);
          end
        end
      end
    end
  endtask

  // columns of the check matrix, read back through the encoder
  task automatic check_columns();
    logic [38:0] columns39[32];
    logic [71:0] columns72[64];

    for (int j = 0; j < 32; j++) begin
      columns39[j] = ecc39_encode(32'd1 << j);
      checks++;
      if (!odd_weight_three_up({1'b0, columns39[j][38:32]})) begin
        errors++;
        $display("FAIL ecc39 column %0d weight %b", j, columns39[j][38:32]);
      end
      for (int k = 0; k < j; k++) begin
        if (columns39[k][38:32] == columns39[j][38:32]) begin
          errors++;
          $display("FAIL ecc39 columns %0d and %0d equal", k, j);
        end
      end
    end

    for (int j = 0; j < 64; j++) begin
      columns72[j] = ecc72_encode(64'd1 << j);
      checks++;
      if (!odd_weight_three_up(columns72[j][71:64])) begin
        errors++;
        $display("FAIL ecc72 column %0d weight %b", j, columns72[j][71:64]);
      end
      for (int k = 0; k < j; k++) begin
        if (columns72[k][71:64] == columns72[j][71:64]) begin
          errors++;
          $display("FAIL ecc72 columns %0d and %0d equal", k, j);
        end
      end
    end
  endtask

  // the code is linear: the check bits of a ^ b are those of a and b xored
  task automatic check_linear(input logic [63:0] a, input logic [63:0] b);
    checks += 2;
    if (ecc39_encode(a[31:0] ^ b[31:0]) !== (ecc39_encode(a[31:0]) ^ ecc39_encode(b[31:0]))) begin
      errors++;
      $display("FAIL ecc39 not linear for %h %h", a[31:0], b[31:0]);
    end
    if (ecc72_encode(a ^ b) !== (ecc72_encode(a) ^ ecc72_encode(b))) begin
      errors++;
      $display("FAIL ecc72 not linear for %h %h", a, b);
    end
  endtask

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;

    check_columns();

    // corner words with every double flip
    check39(32'h0000_0000, 1'b1);
    check39(32'hFFFF_FFFF, 1'b1);
    check39(32'hA5A5_5A5A, 1'b1);
    check72(64'h0, 1'b1);
    check72('1, 1'b1);
    check72(64'h0123_4567_89AB_CDEF, 1'b1);

    for (int j = 0; j < 32; j++) check39(32'd1 << j, 1'b0);
    for (int j = 0; j < 64; j++) check72(64'd1 << j, 1'b0);

    for (int n = 0; n < 400; n++) begin
      logic [63:0] a;
      logic [63:0] b;
      a = random64();
      b = random64();
      check39(a[31:0], n < 4);
      check72(b, n < 4);
      check_linear(a, b);
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("ecc: %0d errors", errors);
    $finish;
  end

endmodule
