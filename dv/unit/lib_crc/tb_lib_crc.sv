module tb_lib_crc;
  import ery_crc_pkg::*;

  // normal (unreflected) forms as the standards give them
  localparam logic [31:0] Poly32Normal = 32'h1EDC6F41;
  localparam logic [63:0] Poly64Normal = 64'h42F0E1EBA9EA3693;

  logic clk;
  logic rst_n;
  logic clear;
  logic valid;
  logic [31:0] data;
  logic [31:0] crc32_out;
  logic [63:0] crc64_out;

  int unsigned seed;
  int errors;
  int checks;

  logic [31:0] table32[256];
  logic [63:0] table64[256];
  logic [31:0] model32;
  logic [63:0] model64;

  ery_crc32c u_crc32c (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .valid_i(valid),
      .data_i (data),
      .crc_o  (crc32_out)
  );

  ery_crc64 u_crc64 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .valid_i(valid),
      .data_i (data),
      .crc_o  (crc64_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // byte-wise table reference
  task automatic build_tables();
    logic [31:0] reflected32;
    logic [63:0] reflected64;
    logic [31:0] entry32;
    logic [63:0] entry64;
    for (int i = 0; i < 32; i++) reflected32[31-i] = Poly32Normal[i];
    for (int i = 0; i < 64; i++) reflected64[63-i] = Poly64Normal[i];
    for (int b = 0; b < 256; b++) begin
      entry32 = 32'(b);
      entry64 = 64'(b);
      for (int i = 0; i < 8; i++) begin
        entry32 = entry32[0] ? (entry32 >> 1) ^ reflected32 : entry32 >> 1;
        entry64 = entry64[0] ? (entry64 >> 1) ^ reflected64 : entry64 >> 1;
      end
      table32[b] = entry32;
      table64[b] = entry64;
    end
  endtask

  function automatic logic [31:0] byte32(logic [31:0] state, logic [7:0] value);
    return (state >> 8) ^ table32[state[7:0]^value];
  endfunction

  function automatic logic [63:0] byte64(logic [63:0] state, logic [7:0] value);
    return (state >> 8) ^ table64[state[7:0]^value];
  endfunction

  function automatic logic [31:0] word32(logic [31:0] state, logic [31:0] word);
    for (int i = 0; i < 4; i++) state = byte32(state, word[8*i+:8]);
    return state;
  endfunction

  function automatic logic [63:0] word64(logic [63:0] state, logic [31:0] word);
    for (int i = 0; i < 4; i++) state = byte64(state, word[8*i+:8]);
    return state;
  endfunction

  task automatic expect32(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("FAIL %s: got %h expected %h", what, got, want);
    end
  endtask

  task automatic expect64(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("FAIL %s: got %h expected %h", what, got, want);
    end
  endtask

  // the reference against the published check values
  task automatic check_reference();
    string text;
    logic [31:0] state32;
    logic [63:0] state64;
    text = "123456789";
    state32 = '1;
    state64 = '1;
    for (int i = 0; i < text.len(); i++) begin
      state32 = byte32(state32, text[i]);
      state64 = byte64(state64, text[i]);
    end
    expect32("reference crc32c check", ~state32, 32'hE306_9283);
    expect64("reference crc64 check", ~state64, 64'h995D_C9BB_DF19_39FA);
  endtask

  task automatic step(input logic do_clear, input logic do_valid, input logic [31:0] word);
    clear <= do_clear;
    valid <= do_valid;
    data  <= word;
    @(posedge clk);
    if (do_clear) begin
      model32 = '1;
      model64 = '1;
    end
    if (do_valid) begin
      model32 = word32(model32, word);
      model64 = word64(model64, word);
    end
    clear <= 1'b0;
    valid <= 1'b0;
    #1;
    expect32("crc32c module", crc32_out, ~model32);
    expect64("crc64 module", crc64_out, ~model64);
  endtask

  task automatic run_vector(input string name, input logic [255:0] bytes, input logic [31:0] want32,
                            input logic [63:0] want64);
    for (int w = 0; w < 8; w++) begin
      step(w == 0, 1'b1, bytes[32*w+:32]);
    end
    expect32({name, " crc32c"}, crc32_out, want32);
    expect64({name, " crc64"}, crc64_out, want64);
  endtask

  initial begin
    logic [255:0] bytes;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    build_tables();
    check_reference();

    // package functions against the reference
    for (int n = 0; n < 2000; n++) begin
      logic [63:0] state;
      logic [31:0] word;
      state = {$urandom(), $urandom()};
      word  = $urandom();
      expect32("crc32c_word", crc32c_word(state[31:0], word), word32(state[31:0], word));
      expect64("crc64_word", crc64_word(state, word), word64(state, word));
    end

    clear = 1'b0;
    valid = 1'b0;
    data = '0;
    rst_n = 1'b0;
    model32 = '1;
    model64 = '1;
    repeat (3) @(posedge clk);
    #1;
    expect32("crc32c after reset", crc32_out, 32'h0);
    expect64("crc64 after reset", crc64_out, 64'h0);
    rst_n = 1'b1;

    // published vectors of 32 bytes
    for (int i = 0; i < 32; i++) bytes[8*i+:8] = 8'h00;
    run_vector("zeros", bytes, 32'h8A91_36AA, 64'hC95A_F861_7CD5_330C);
    for (int i = 0; i < 32; i++) bytes[8*i+:8] = 8'hFF;
    run_vector("ones", bytes, 32'h62A8_AB43, 64'hE95D_CE9E_FAA0_9ACF);
    for (int i = 0; i < 32; i++) bytes[8*i+:8] = 8'(i);
    run_vector("rising", bytes, 32'h46DD_794E, 64'h7FE5_71A5_8708_4D10);
    for (int i = 0; i < 32; i++) bytes[8*i+:8] = 8'(31 - i);
    run_vector("falling", bytes, 32'h113F_DB5C, 64'h5A4B_06E9_F8EA_057F);

    // a clear alone gives the empty stream
    step(1'b1, 1'b0, 32'h0);
    expect32("crc32c after clear", crc32_out, 32'h0);

    // random streams with gaps and clears
    for (int n = 0; n < 20000; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      step(pick < 3, pick >= 3 && pick < 70 || pick == 0, $urandom());
    end

    // reset in mid-stream, then a word on the first clock after it
    step(1'b0, 1'b1, 32'h1234_5678);
    rst_n <= 1'b0;
    @(posedge clk);
    #1;
    expect32("crc32c in reset", crc32_out, 32'h0);
    rst_n <= 1'b1;
    model32 = '1;
    model64 = '1;
    step(1'b0, 1'b1, 32'hDEAD_BEEF);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("crc: %0d errors", errors);
    $finish;
  end

endmodule
