module tb_lib_sync;

  logic clk;
  logic rst_n;
  logic d;
  logic q2;
  logic q3;
  logic q3_set;
  logic q2_free;
  logic async_rst_n;
  logic sync_rst_n;
  logic enable;
  logic test_enable;
  logic gated_clk;

  logic [7:0] history;
  logic [7:0] set_history;
  logic [7:0] free_history;
  logic model_enable;
  time last_rise;
  time last_fall;
  int errors;
  int checks;
  int unsigned seed;

  ery_sync_bit u_sync2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q2)
  );

  ery_sync_bit #(
      .Stages(3)
  ) u_sync3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q3)
  );

  ery_sync_bit #(
      .Stages    (3),
      .ResetValue(1'b1)
  ) u_sync3_set (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q3_set)
  );

  ery_sync_bit_free u_sync2_free (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q2_free)
  );

  ery_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(async_rst_n),
      .rst_no(sync_rst_n)
  );

  ery_clk_gate u_clk_gate (
      .clk_i    (clk),
      .en_i     (enable),
      .test_en_i(test_enable),
      .clk_o    (gated_clk)
  );

  initial begin
    clk = 1'b0;
    #2;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s at %0t", what, $time);
  endtask

  // synchronizer delay
  always @(posedge clk) begin
    history <= {history[6:0], d};
    set_history <= {set_history[6:0], d};
    free_history <= {free_history[6:0], d};
  end

  task automatic check_sync(input int unsigned length);
    for (int n = 0; n < length; n++) begin
      @(posedge clk);
      #1;
      checks++;
      if (q2 !== history[1]) fail("two-stage output");
      if (q3 !== history[2]) fail("three-stage output");
      if (q3_set !== set_history[2]) fail("three-stage set output");
      if (q2_free !== free_history[1]) fail("two-stage output without reset");
      d = 1'($urandom());
    end
  endtask

  // reset synchronizer: asserted at once, released on the second edge
  task automatic check_rst_sync(input int unsigned offset);
    int unsigned edges;
    @(posedge clk);
    repeat (offset) #1;
    async_rst_n = 1'b0;
    #1;
    checks++;
    if (sync_rst_n !== 1'b0) fail("reset output not asserted at once");
    repeat (3) @(posedge clk);
    repeat (offset) #1;
    async_rst_n = 1'b1;
    edges = 0;
    while (sync_rst_n !== 1'b1 && edges < 5) begin
      @(posedge clk);
      #1;
      edges++;
    end
    checks++;
    if (edges != 2) fail($sformatf("reset released after %0d edges", edges));
  endtask

  // gated clock against a model of the latch
  always_latch begin
    if (!clk) model_enable = enable | test_enable;
  end

  always @(gated_clk) begin
    if (gated_clk === 1'b1) begin
      last_rise = $time;
      if (clk !== 1'b1) fail("gated clock rises while the clock is low");
    end else begin
      last_fall = $time;
    end
  end

  always @(posedge clk) begin
    #1;
    checks++;
    if (gated_clk !== model_enable) fail("gated clock high phase");
  end

  always @(negedge clk) begin
    #1;
    checks++;
    if (gated_clk !== 1'b0) fail("gated clock low phase");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    d = 1'b0;
    enable = 1'b0;
    test_enable = 1'b0;
    rst_n = 1'b1;
    async_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    async_rst_n = 1'b0;

    // reset values
    repeat (3) @(posedge clk);
    #1;
    checks++;
    if (q2 !== 1'b0 || q3 !== 1'b0 || q3_set !== 1'b1) fail("synchronizer reset value");
    d = 1'b1;
    @(posedge clk);
    #1;
    if (q2 !== 1'b0 || q3 !== 1'b0 || q3_set !== 1'b1) fail("synchronizer moved in reset");
    checks++;
    if (q2_free !== 1'b0) fail("synchronizer without reset not settled in reset");
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    checks++;
    if (q2_free !== 1'b1) fail("synchronizer without reset held in reset");
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    history = 8'b0000_0001;
    set_history = 8'b1111_1111;
    d = 1'b1;
    check_sync(500);

    async_rst_n = 1'b1;
    for (int n = 0; n < 20; n++) check_rst_sync(1 + n % 8);

    // enables change at any time, in either clock phase
    for (int n = 0; n < 2000; n++) begin
      repeat ($urandom_range(7) + 1) #1;
      if ($urandom_range(3) == 0) test_enable = 1'($urandom());
      else enable = 1'($urandom());
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("sync: %0d errors", errors);
    $finish;
  end

endmodule
