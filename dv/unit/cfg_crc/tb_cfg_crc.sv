module tb_cfg_crc;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'hCC0C_0001;
  localparam longint unsigned WatchdogClocks = 2_000_000;
  localparam int unsigned CoreWords = 25;
  localparam int unsigned AnalogWords = 512;
  localparam int unsigned JobsWords = 256;
  localparam logic [71:0] CheckText = "123456789";

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic start = 1'b0;
  job_entry_t entry = '0;
  logic [11:0] budget_left = '0;
  logic cfg_rvalid = 1'b0;
  logic [31:0] cfg_rdata = '0;
  logic cfg_uncorr = 1'b0;
  logic [2:0][31:0] cfg_crc_ref = '0;

  logic done;
  job_result_e result;
  logic [1:0] chan;
  logic cfg_re;
  logic [1:0] cfg_bank;
  logic [8:0] cfg_addr;
  logic cfg_crc_trip;

  ery_cfg_crc dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .entry_i       (entry),
      .budget_left_i (budget_left),
      .done_o        (done),
      .result_o      (result),
      .chan_o        (chan),
      .cfg_re_o      (cfg_re),
      .cfg_bank_o    (cfg_bank),
      .cfg_addr_o    (cfg_addr),
      .cfg_rvalid_i  (cfg_rvalid),
      .cfg_rdata_i   (cfg_rdata),
      .cfg_uncorr_i  (cfg_uncorr),
      .cfg_crc_ref_i (cfg_crc_ref),
      .cfg_crc_trip_o(cfg_crc_trip)
  );

  int errors = 0;
  int unsigned seed_value = Seed;
  int unsigned now = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", now, msg);
  endtask

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  // CRC-32C a byte at a time, bits 7:0 of a word first
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return crc;
  endfunction

  logic [31:0] banks[3][AnalogWords];
  int bank_words[3];
  int uncorr_at = -1;

  function automatic logic [31:0] bank_crc(int bank);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < bank_words[bank]; w++) begin
      for (int b = 0; b < 4; b++) crc = crc_byte(crc, banks[bank][w][8*b+:8]);
    end
    return ~crc;
  endfunction

  // read port model with one to four clocks of latency
  bit read_open = 1'b0;
  int unsigned answer_at;
  int read_word;
  int read_bank;
  int words_read;
  int next_expected;
  int unsigned decision_budget;
  int job_bank;

  // job in progress
  bit running = 1'b0;
  int unsigned start_time;
  int budget;
  bit done_seen;
  job_result_e done_result;
  bit trip_seen;

  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      if (cfg_rvalid) begin
        read_open = 1'b0;
        decision_budget = 32'(budget_left);
      end
      if (start) begin
        decision_budget = 32'(budget_left);
      end
      if (cfg_re) begin
        if (read_open) fail("second read outstanding");
        if (!running) fail("read with no job");
        if (int'(cfg_bank) != job_bank || int'(cfg_addr) != next_expected) begin
          fail($sformatf(
               "read bank %0d word %0d, expected bank %0d word %0d",
               cfg_bank,
               cfg_addr,
               job_bank,
               next_expected
               ));
        end
        if (budget_left < 12'd4) begin
          fail($sformatf("word step started with %0d clocks left", budget_left));
        end
        read_open = 1'b1;
        read_bank = int'(cfg_bank);
        read_word = int'(cfg_addr);
        answer_at = now + $urandom_range(1, 4);
        next_expected++;
        words_read++;
      end
      if (done) begin
        if (!running || done_seen) fail("done with no job");
        if (now > start_time + budget + 1) begin
          fail($sformatf("done %0d clocks after start with budget %0d", now - start_time, budget));
        end
        if (read_open) fail("done with a read outstanding");
        if (chan != 2'd0) fail("channel not zero");
        done_seen = 1'b1;
        done_result = result;
        trip_seen = cfg_crc_trip;
        running = 1'b0;
      end else if (cfg_crc_trip) begin
        fail("trip without done");
      end

      cfg_rvalid <= 1'b0;
      cfg_rdata  <= $urandom;
      cfg_uncorr <= 1'b0;
      if (read_open && answer_at == now + 1) begin
        cfg_rvalid <= 1'b1;
        cfg_rdata  <= banks[read_bank][read_word];
        cfg_uncorr <= (read_word == uncorr_at);
      end
      budget_left <= (budget_left == 0) ? 12'd0 : budget_left - 1'b1;
    end
  end

  task automatic clock(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // one job; returns the answer and checks the words read
  task automatic run_job(int target, int job_budget, output job_result_e answer, output bit trip,
                         output int reads);
    clock();
    entry          = '0;
    entry.jtype    = JOB_CFG_CRC;
    entry.target   = 8'(target);
    entry.param    = 16'($urandom);
    entry.budget   = 12'(job_budget);
    entry.interval = 16'd1;
    budget_left    = 12'(job_budget);
    start          = 1'b1;
    running        = 1'b1;
    start_time     = now + 1;
    budget         = job_budget;
    done_seen      = 1'b0;
    words_read     = 0;
    next_expected  = 0;
    job_bank       = target;
    clock();
    start = 1'b0;
    entry = job_entry_t'({$urandom, $urandom});
    while (!done_seen) clock();
    answer = done_result;
    trip   = trip_seen;
    reads  = words_read;
    clock($urandom_range(0, 5));
  endtask

  int passes = 0;
  int fails = 0;
  int overruns = 0;

  task automatic expect_job(int target, int job_budget, job_result_e expected, bit expected_trip);
    job_result_e answer;
    bit trip;
    int reads;
    run_job(target, job_budget, answer, trip, reads);
    if (answer == JR_OVERRUN) begin
      overruns++;
      if (reads >= bank_words[target] || decision_budget >= 4) begin
        fail($sformatf(
             "overrun after %0d of %0d words with %0d clocks left",
             reads,
             bank_words[target],
             decision_budget
             ));
      end
    end
    if (expected != JR_OVERRUN || answer != JR_OVERRUN) begin
      if (answer != expected || trip != expected_trip) begin
        fail($sformatf(
             "bank %0d: answer %s trip %0b, expected %s trip %0b",
             target,
             answer.name(),
             trip,
             expected.name(),
             expected_trip
             ));
      end
    end
    if ((answer == JR_PASS || answer == JR_FAIL) && target < 3 && reads != bank_words[target]) begin
      fail($sformatf("bank %0d checked with %0d words", target, reads));
    end
    if (answer == JR_PASS) passes++;
    if (answer == JR_FAIL) fails++;
  endtask

  initial begin
    logic [31:0] check;
    if ($value$plusargs("seed=%d", seed_value)) begin
      seed_value = seed_value ^ Seed;
    end
    void'($urandom(seed_value));

    check = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) check = crc_byte(check, CheckText[8*(8-i)+:8]);
    if (~check != 32'hE306_9283) fail("testbench CRC-32C check value");

    bank_words[0] = CoreWords;
    bank_words[1] = AnalogWords;
    bank_words[2] = JobsWords;
    clock(4);
    rst_n = 1'b1;
    clock(2);

    for (int round = 0; round < 8; round++) begin
      for (int b = 0; b < 3; b++) begin
        for (int w = 0; w < AnalogWords; w++) banks[b][w] = (round == 0) ? 32'h0 : $urandom;
        cfg_crc_ref[b] = bank_crc(b);
      end

      // matching banks pass with a full budget
      for (int b = 0; b < 3; b++) expect_job(b, 4095, JR_PASS, 1'b0);

      // a wrong reference and a changed word fail and trip
      for (int b = 0; b < 3; b++) begin
        int w;
        cfg_crc_ref[b] ^= 32'(1) << $urandom_range(31);
        expect_job(b, 4095, JR_FAIL, 1'b1);
        cfg_crc_ref[b] = bank_crc(b);
        w = int'($urandom_range(bank_words[b] - 1));
        banks[b][w] ^= 32'(1) << $urandom_range(31);
        expect_job(b, 4095, JR_FAIL, 1'b1);
        banks[b][w] ^= 32'(1) << $urandom_range(31);
        cfg_crc_ref[b] = bank_crc(b);
        expect_job(b, 4095, JR_PASS, 1'b0);
      end

      // an uncorrectable word fails even when the data happens to match
      uncorr_at = int'($urandom_range(CoreWords - 1));
      expect_job(0, 4095, JR_FAIL, 1'b1);
      uncorr_at = -1;

      // no such bank
      expect_job(3, 4095, JR_FAIL, 1'b0);
      expect_job(int'($urandom_range(4, 255)), 100, JR_FAIL, 1'b0);

      // budgets too short for the bank stop at a word boundary
      expect_job(1, int'($urandom_range(0, 500)), JR_OVERRUN, 1'b0);
      expect_job(0, int'($urandom_range(0, 3)), JR_OVERRUN, 1'b0);
      expect_job(2, int'($urandom_range(4, 100)), JR_OVERRUN, 1'b0);
    end

    $display("%0d passes, %0d fails, %0d overruns", passes, fails, overruns);
    if (passes < 30 || fails < 50 || overruns < 20) fail("coverage short");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
