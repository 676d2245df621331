module tb_trivium;
  import ery_pkg::*;

  localparam string VectorFile = "dv/tests/fixtures/trivium_vectors.txt";
  localparam int unsigned VectorBytes = 16;
  localparam int unsigned SetupClocks = 144;
  localparam int unsigned RandomSessions = 12;
  localparam int unsigned WordsPerSession = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic clear = 1'b1;
  logic load = 1'b0;
  logic [79:0] key = '0;
  logic [79:0] iv = '0;
  logic running;
  logic ks_valid;
  logic ks_ready = 1'b0;
  logic [7:0] ks_data;
  logic ks_first;

  int errors = 0;
  logic [7:0] words[$];
  int unsigned ready_pct = 100;
  int unsigned seed;

  ery_trivium dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (clear),
      .load_i    (load),
      .key_i     (key),
      .iv_i      (iv),
      .running_o (running),
      .ks_valid_o(ks_valid),
      .ks_ready_i(ks_ready),
      .ks_data_o (ks_data),
      .ks_first_o(ks_first)
  );

  // reference model, shared with the top-level testbench
  ery_tb_trivium u_model ();
  logic [288:1] model;

  function automatic logic [7:0] model_word();
    logic [7:0] word;
    for (int b = 0; b < 8; b++) begin
      word[b] = u_model.keystream(model);
      model   = u_model.advance(model);
    end
    return word;
  endfunction

  always @(negedge clk) begin
    ks_ready <= ($urandom_range(99) < ready_pct);
  end

  task automatic start(logic [79:0] k, logic [79:0] v, output int unsigned setup_clocks);
    @(negedge clk);
    clear = 1'b0;
    key = k;
    iv = v;
    load = 1'b1;
    @(negedge clk);
    load = 1'b0;
    key = 80'($urandom());
    iv = 80'($urandom());
    setup_clocks = 0;
    while (!ks_valid) begin
      @(negedge clk);
      setup_clocks++;
      if (setup_clocks > 1000) break;
    end
  endtask

  // take count words; returns them in order, checking the first flag
  task automatic take(int unsigned count);
    words.delete();
    while (words.size() < count) begin
      @(posedge clk);
      if (ks_valid && ks_ready) begin
        if (ks_first != (words.size() == 0)) begin
          errors++;
          $error("first flag %0b on word %0d", ks_first, words.size());
        end
        words.push_back(ks_data);
      end
      if (!ks_valid) begin
        errors++;
        $error("keystream stopped while running");
        break;
      end
    end
  endtask

  task automatic check_vectors(output int unsigned checked);
    int fd;
    int count;
    string line;
    string word;
    logic [79:0] key_text;
    logic [79:0] iv_text;
    logic [8*VectorBytes-1:0] stream;
    int unsigned setup_clocks;
    checked = 0;
    fd = $fopen(VectorFile, "r");
    if (fd == 0) begin
      errors++;
      $error("cannot open %s", VectorFile);
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      count = $sscanf(line, "%s %h %h %h", word, key_text, iv_text, stream);
      if (count != 4 || word != "vector") continue;
      ready_pct = 60;
      start(u_model.from_vector(key_text), u_model.from_vector(iv_text), setup_clocks);
      if (setup_clocks != SetupClocks) begin
        errors++;
        $error("setup took %0d clocks", setup_clocks);
      end
      take(VectorBytes);
      for (int n = 0; n < VectorBytes; n++) begin
        if (words[n] !== stream[8*(VectorBytes-1-n)+:8]) begin
          errors++;
          $error("vector %0d byte %0d: %02h, published %02h", checked, n, words[n],
                 stream[8*(VectorBytes-1-n)+:8]);
        end
      end
      checked++;
    end
    $fclose(fd);
  endtask

  initial begin
    int unsigned checked;
    int unsigned setup_clocks;
    int unsigned words_checked;
    logic [79:0] k;
    logic [79:0] v;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (ks_valid || running) begin
      errors++;
      $error("keystream offered after reset with no load");
    end

    // published vectors
    check_vectors(checked);
    $display("%0d published vectors checked", checked);
    if (checked < 3) begin
      errors++;
      $error("fewer than three published vectors");
    end

    // random keys and IVs against the model, under random backpressure
    words_checked = 0;
    for (int s = 0; s < RandomSessions; s++) begin
      k = {$urandom(), $urandom(), 16'($urandom())};
      v = {$urandom(), $urandom(), 16'($urandom())};
      ready_pct = $urandom_range(100, 5);
      model = u_model.setup(k, v);
      start(k, v, setup_clocks);
      take(WordsPerSession);
      foreach (words[i]) begin
        logic [7:0] expected;
        expected = model_word();
        if (words[i] !== expected) begin
          errors++;
          $error("session %0d word %0d: %02h, model %02h", s, i, words[i], expected);
        end
        words_checked++;
      end

      // a reload in the middle restarts the setup; a clear stops the stream
      if (s % 3 == 1) begin
        @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        @(posedge clk);
        #1;
        if (ks_valid || running) begin
          errors++;
          $error("keystream after clear");
        end
      end
    end
    $display("%0d random words checked against the model", words_checked);

    // no keystream during setup
    ready_pct = 100;
    @(negedge clk);
    clear = 1'b0;
    load  = 1'b1;
    @(negedge clk);
    load = 1'b0;
    for (int i = 0; i < SetupClocks - 1; i++) begin
      if (ks_valid) begin
        errors++;
        $error("keystream during setup, clock %0d", i);
        break;
      end
      @(negedge clk);
    end

    // reset in the middle of a session
    rst_n = 1'b0;
    #1;
    if (ks_valid || running) begin
      errors++;
      $error("keystream during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    if (ery_tb_pkg::error_count != 0) begin
      errors++;
      $error("%0d errors from the model", ery_tb_pkg::error_count);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $error("timeout");
    $finish;
  end

endmodule
