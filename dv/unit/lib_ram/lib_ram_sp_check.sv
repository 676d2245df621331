module lib_ram_sp_check #(
    parameter int unsigned Depth = 256,
    parameter int unsigned DataWidth = 32,
    parameter bit Ecc = 1'b1,
    parameter int unsigned Stream = 1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned RawWidth = !Ecc ? DataWidth : (DataWidth == 64) ? 72 : DataWidth + 7
) (
    output logic done_o,
    output int   errors_o
);

  logic                 clk;
  logic                 rst_n;
  logic                 init_done;
  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [DataWidth-1:0] wdata;
  logic [DataWidth-1:0] rdata;
  logic                 ecc_corr;
  logic                 ecc_uncorr;
  logic                 test_en;
  logic                 test_req;
  logic                 test_we;
  logic [AddrWidth-1:0] test_addr;
  logic [ RawWidth-1:0] test_wdata;
  logic [ RawWidth-1:0] test_rdata;

  logic [DataWidth-1:0] model      [Depth];
  int                   errors;
  int                   checks;

  ery_ram_sp #(
      .Depth    (Depth),
      .DataWidth(DataWidth),
      .Ecc      (Ecc)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_done_o (init_done),
      .req_i       (req),
      .we_i        (we),
      .addr_i      (addr),
      .wdata_i     (wdata),
      .rdata_o     (rdata),
      .ecc_corr_o  (ecc_corr),
      .ecc_uncorr_o(ecc_uncorr),
      .test_en_i   (test_en),
      .test_req_i  (test_req),
      .test_we_i   (test_we),
      .test_addr_i (test_addr),
      .test_wdata_i(test_wdata),
      .test_rdata_o(test_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [DataWidth-1:0] random_data();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    return value[DataWidth-1:0];
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr(input bit near);
    int unsigned value;
    value = near ? $urandom_range(3) : $urandom_range(Depth - 1);
    return AddrWidth'(value);
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("FAIL ram_sp %0dx%0d ecc %0d: %s at %0t", Depth, DataWidth, Ecc, what, $time);
  endtask

  task automatic idle();
    req        = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    test_req   = 1'b0;
    test_we    = 1'b0;
    test_addr  = '0;
    test_wdata = '0;
  endtask

  task automatic clock();
    @(posedge clk);
    #1;
  endtask

  // one functional access, checked one clock later
  task automatic access (input logic write, input logic [AddrWidth-1:0] where,
                         input logic [DataWidth-1:0] value);
    req   = 1'b1;
    we    = write;
    addr  = where;
    wdata = value;
    clock();
    idle();
    checks++;
    if (write) begin
      model[where] = value;
      if (ecc_corr || ecc_uncorr) fail("ecc flag after a write");
    end else begin
      if (rdata !== model[where]) begin
        fail($sformatf("read %0d got %h expected %h", where, rdata, model[where]));
      end
      if (ecc_corr || ecc_uncorr) fail($sformatf("ecc flag on clean read %0d", where));
    end
  endtask

  task automatic raw_access(input logic write, input logic [AddrWidth-1:0] where,
                            input logic [RawWidth-1:0] value, output logic [RawWidth-1:0] raw);
    test_req   = 1'b1;
    test_we    = write;
    test_addr  = where;
    test_wdata = value;
    clock();
    idle();
    raw = test_rdata;
    if (ecc_corr || ecc_uncorr) fail("ecc flag on a test port access");
  endtask

  // reset, then the init sweep must take one clock per word
  task automatic reset_and_init(input int unsigned hold);
    int unsigned count;
    rst_n = 1'b0;
    idle();
    test_en = 1'b0;
    repeat (hold) clock();
    if (init_done) fail("init done in reset");
    rst_n = 1'b1;
    count = 0;
    while (!init_done && count <= Depth + 4) begin
      clock();
      count++;
    end
    checks++;
    if (count != Depth) fail($sformatf("init sweep took %0d clocks", count));
    for (int i = 0; i < Depth; i++) model[i] = '0;
  endtask

  task automatic random_traffic(input int unsigned length);
    for (int n = 0; n < length; n++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 15) begin
        clock();
      end else begin
        access (pick < 55, random_addr(pick % 4 == 0), random_data());
      end
    end
  endtask

  // flips through the raw port, read back through the decoder
  task automatic test_port_checks(input int unsigned rounds);
    logic [AddrWidth-1:0] where;
    logic [RawWidth-1:0] raw;
    logic [RawWidth-1:0] again;
    logic [RawWidth-1:0] flipped;
    int unsigned first;
    int unsigned second;

    for (int n = 0; n < rounds; n++) begin
      where = random_addr(1'b0);
      access (1'b1, where, random_data());

      test_en = 1'b1;
      clock();
      raw_access(1'b0, where, '0, raw);
      checks++;
      if (raw[DataWidth-1:0] !== model[where])
        fail("raw word does not hold the data in its low bits");

      first   = $urandom_range(RawWidth - 1);
      second  = (first + 1 + $urandom_range(RawWidth - 2)) % RawWidth;
      flipped = raw ^ (RawWidth'(1) << first);
      raw_access(1'b1, where, flipped, again);
      raw_access(1'b0, where, '0, again);
      checks++;
      if (again !== flipped) fail("raw write then raw read differ");
      test_en = 1'b0;
      clock();

      req  = 1'b1;
      we   = 1'b0;
      addr = where;
      clock();
      idle();
      checks++;
      if (Ecc) begin
        if (rdata !== model[where] || ecc_corr !== 1'b1 || ecc_uncorr !== 1'b0) begin
          fail($sformatf("single flip %0d not corrected", first));
        end
      end else begin
        model[where] = flipped[DataWidth-1:0];
        if (rdata !== model[where] || ecc_corr || ecc_uncorr) fail("raw array read");
      end

      test_en = 1'b1;
      clock();
      raw_access(1'b1, where, raw ^ (RawWidth'(1) << first) ^ (RawWidth'(1) << second), again);
      test_en = 1'b0;
      clock();

      req  = 1'b1;
      we   = 1'b0;
      addr = where;
      clock();
      idle();
      checks++;
      if (Ecc && (ecc_corr !== 1'b0 || ecc_uncorr !== 1'b1)) begin
        fail($sformatf("double flip %0d %0d not flagged", first, second));
      end
      access (1'b1, where, random_data());
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    done_o = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    errors = 0;
    checks = 0;
    seed   = seed * 7919 + Stream;
    void'($urandom(seed));
    rst_n   = 1'b1;
    test_en = 1'b0;
    idle();
    #1;

    reset_and_init(3);
    for (int i = 0; i < Depth; i++) access (1'b0, AddrWidth'(i), '0);
    random_traffic(cycles);
    test_port_checks(40);
    random_traffic(cycles / 4);

    // reset in mid-traffic, and an access on the first clock after the sweep
    fork
      random_traffic(cycles);
      begin
        repeat ($urandom_range(cycles / 2)) @(posedge clk);
        #3 rst_n = 1'b0;
      end
    join_any
    disable fork;
    reset_and_init(2);
    access (1'b0, random_addr(1'b0), '0);
    access (1'b1, AddrWidth'(Depth - 1), random_data());
    access (1'b0, AddrWidth'(Depth - 1), '0);
    random_traffic(cycles / 4);

    $display("ram_sp %0dx%0d ecc %0d: %0d checks, %0d errors", Depth, DataWidth, Ecc, checks,
             errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
