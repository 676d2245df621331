module tb_sweep;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h5EC0_0002;
  localparam int unsigned RandomPasses = 600;
  localparam int unsigned SaturatePasses = 160;
  localparam int unsigned SlotBits = 4;
  localparam int unsigned Slots = 2 ** SlotBits;
  localparam int unsigned Watchdog = 400_000;

  typedef logic [NumChan-1:0] chan_set_t;

  logic                                            clk;
  logic                                            rst_n;
  logic                                            start;
  pass_e                                           pass;
  logic                                            bank;
  chan_set_t                                       read_set;
  chan_set_t                                       rd_en;
  logic                                            rd_bank;
  logic        [ImageAddrWidth-1:0]                rd_addr;
  logic        [       NumChan-1:0][WordWidth-1:0] rd_data;
  chan_set_t                                       rd_corr;
  chan_set_t                                       rd_uncorr;
  logic                                            word_valid;
  sweep_word_t                                     word;
  logic                                            done;
  logic        [              15:0]                ecc_corrected;
  logic        [              15:0]                ecc_uncorrectable;
  logic                                            ecc_trip;

  ery_sweep u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .start_i            (start),
      .pass_i             (pass),
      .bank_i             (bank),
      .read_set_i         (read_set),
      .rd_en_o            (rd_en),
      .rd_bank_o          (rd_bank),
      .rd_addr_o          (rd_addr),
      .rd_data_i          (rd_data),
      .rd_corr_i          (rd_corr),
      .rd_uncorr_i        (rd_uncorr),
      .word_valid_o       (word_valid),
      .word_o             (word),
      .done_o             (done),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ecc_trip_o         (ecc_trip)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed_var;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom % 100 < percent;
  endfunction

  // image banks of the four channels
  logic        [WordWidth-1:0] mem             [NumChan] [2][CyclePayloadWords];

  // passes in flight
  bit                          flight_valid    [  Slots];
  int unsigned                 flight_start    [  Slots];
  pass_e                       flight_pass     [  Slots];
  chan_set_t                   flight_set      [  Slots];
  bit                          flight_bank     [  Slots];
  int unsigned                 flight_first    [  Slots];
  int unsigned                 flight_count    [  Slots];
  int unsigned                 flight_next;

  // ecc flags given to each read, by clock modulo Slots
  chan_set_t                   corr_log        [  Slots];
  chan_set_t                   uncorr_log      [  Slots];

  int unsigned                 n;
  int unsigned                 errors;
  int unsigned                 checks;
  int unsigned                 passes;
  int unsigned                 words_seen;
  int unsigned                 trips_seen;
  int unsigned                 issue_free;
  int unsigned                 corr_percent;
  int unsigned                 uncorr_percent;
  bit                          force_start;
  bit                          saturate_mode;
  bit                          vote_drop_mode;
  int unsigned                 m_corrected;
  int unsigned                 m_uncorrectable;
  bit                          last_read_valid;
  chan_set_t                   last_read_en;
  bit                          last_read_bank;
  int                          last_read_addr;

  function automatic logic [SlotBits-1:0] slot_of(int unsigned clock);
    return SlotBits'(clock);
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("clock %0d: %s", n, what);
    end
  endtask

  function automatic int unsigned count_set(chan_set_t set);
    int unsigned count;
    count = 0;
    for (int c = 0; c < NumChan; c++) count += set[c];
    return count;
  endfunction

  task automatic clear_model();
    for (int s = 0; s < Slots; s++) begin
      flight_valid[s] = 0;
      corr_log[s]     = '0;
      uncorr_log[s]   = '0;
    end
    flight_next     = 0;
    m_corrected     = 0;
    m_uncorrectable = 0;
    issue_free      = 0;
    last_read_valid = 0;
  endtask

  task automatic fill_banks();
    for (int c = 0; c < NumChan; c++) begin
      for (int b = 0; b < 2; b++) begin
        for (int a = 0; a < CyclePayloadWords; a++) mem[c][b][a] = $urandom;
      end
    end
  endtask

  // pass address ranges of the image layout
  task automatic pass_range(input pass_e p, output int unsigned first, output int unsigned last);
    case (p)
      PASS_COMPARE: begin
        first = 0;
        last  = CyclePayloadWords - 1;
      end
      PASS_AGREED: begin
        first = DemandWords;
        last  = DemandWords + InputWords + AnalogWords - 1;
      end
      default: begin
        first = 0;
        last  = DemandWords - 1;
      end
    endcase
  endtask

  task automatic schedule_pass(pass_e p, bit b, chan_set_t set);
    int unsigned first;
    int unsigned last;
    pass_range(p, first, last);
    flight_valid[flight_next] = 1;
    flight_start[flight_next] = n;
    flight_pass[flight_next] = p;
    flight_set[flight_next] = set;
    flight_bank[flight_next] = b;
    flight_first[flight_next] = first;
    flight_count[flight_next] = last - first + 1;
    flight_next = (flight_next + 1) % Slots;
    issue_free = n + 1 + last - first + 1;
    passes++;
  endtask

  // one clock of checks, image store model and stimulus
  task automatic step(bit allow_start);
    logic        [SlotBits-1:0]                read_slot;
    bit                                        read_valid;
    bit                                        word_valid_expected;
    bit                                        done_expected;
    int                                        read_f;
    int                                        word_f;
    int unsigned                               index;
    int unsigned                               address;
    logic        [ NumChan-1:0][WordWidth-1:0] word_data;
    chan_set_t                                 corr_now;
    chan_set_t                                 uncorr_now;

    // expected activity of this clock
    read_valid          = 0;
    word_valid_expected = 0;
    done_expected       = 0;
    for (int f = 0; f < Slots; f++) begin
      if (flight_valid[f]) begin
        if (n >= flight_start[f] + 1 && n <= flight_start[f] + flight_count[f]) begin
          read_valid = 1;
          read_f     = f;
        end
        if (n >= flight_start[f] + 3 && n <= flight_start[f] + 2 + flight_count[f]) begin
          word_valid_expected = 1;
          word_f              = f;
        end
        if (n == flight_start[f] + 3 + flight_count[f]) begin
          done_expected   = 1;
          flight_valid[f] = 0;
        end
      end
    end

    // read port
    if (read_valid) begin
      check(rd_en === flight_set[read_f], "rd_en");
      check(rd_bank === flight_bank[read_f], "rd_bank");
      check(32'(rd_addr) == flight_first[read_f] + n - flight_start[read_f] - 1, "rd_addr");
    end else begin
      check(rd_en === '0, "rd_en outside a pass");
    end

    // counters show the words up to the previous clock
    check(ecc_corrected === 16'(m_corrected > 65535 ? 65535 : m_corrected), "corrected count");
    check(ecc_uncorrectable === 16'(m_uncorrectable > 65535 ? 65535 : m_uncorrectable),
          "uncorrectable count");

    // word output
    check(word_valid === word_valid_expected, "word_valid");
    if (word_valid_expected && word_valid === 1'b1) begin
      index      = n - flight_start[word_f] - 3;
      address    = flight_first[word_f] + index;
      read_slot  = slot_of(n - 2);
      corr_now   = corr_log[read_slot] & flight_set[word_f];
      uncorr_now = uncorr_log[read_slot] & flight_set[word_f];
      check(word.pass === flight_pass[word_f], "word pass");
      check(32'(word.addr) == address, "word addr");
      check(word.last === (index == flight_count[word_f] - 1), "word last");
      check(word.uncorr === uncorr_now, "word uncorr");
      word_data = word.data;
      for (int c = 0; c < NumChan; c++) begin
        if (flight_set[word_f][c]) begin
          check(word_data[c] === mem[c][flight_bank[word_f]][address], "word data");
        end else begin
          check(word_data[c] === '0, "word data outside the read set");
        end
      end
      check(ecc_trip === (uncorr_now != '0), "ecc_trip");
      m_corrected     = m_corrected + count_set(corr_now);
      m_uncorrectable = m_uncorrectable + count_set(uncorr_now);
      words_seen++;
      trips_seen += 32'(ecc_trip);
    end else begin
      check(ecc_trip === 1'b0, "ecc_trip without a word");
    end
    check(done === done_expected, "done");

    // image store answers the read of the previous clock, garbage where not enabled
    corr_now   = '0;
    uncorr_now = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (last_read_valid && last_read_en[c]) begin
        rd_data[c] = mem[c][last_read_bank][last_read_addr];
        if (chance(corr_percent)) corr_now[c] = 1'b1;
        else if (chance(uncorr_percent)) uncorr_now[c] = 1'b1;
      end else begin
        rd_data[c]    = $urandom;
        corr_now[c]   = chance(30);
        uncorr_now[c] = chance(30);
      end
    end
    rd_corr                  = corr_now;
    rd_uncorr                = uncorr_now;
    corr_log[slot_of(n-1)]   = corr_now;
    uncorr_log[slot_of(n-1)] = uncorr_now;
    last_read_valid          = rd_en != '0;
    last_read_en             = rd_en;
    last_read_bank           = rd_bank;
    last_read_addr           = int'(rd_addr);

    // stimulus
    start                    = 1'b0;
    pass                     = pass_e'(pick(0, 2));
    bank                     = 1'($urandom);
    read_set                 = chan_set_t'($urandom);
    if (allow_start && n >= issue_free && (force_start || chance(n == issue_free ? 50 : 20))) begin
      start       = 1'b1;
      force_start = 0;
      if (chance(10)) read_set = '0;
      else if (chance(20)) read_set = '1;
      if (saturate_mode) begin
        pass     = PASS_COMPARE;
        read_set = '1;
      end
      if (vote_drop_mode) begin
        pass     = PASS_VOTE;
        read_set = ~(chan_set_t'(1) << (passes % NumChan));
      end
      schedule_pass(pass, bank, read_set);
    end
  endtask

  task automatic run(int unsigned count, bit allow_start);
    int unsigned target;
    target = passes + count;
    while (passes < target || n < issue_free + 4) begin
      step(allow_start && passes < target);
      @(negedge clk);
      n++;
    end
  endtask

  initial begin
    seed_var = Seed;
    void'($value$plusargs("seed=%d", seed_var));
    void'($urandom(seed_var));
    errors         = 0;
    checks         = 0;
    passes         = 0;
    words_seen     = 0;
    trips_seen     = 0;
    corr_percent   = 5;
    uncorr_percent = 5;
    force_start    = 0;
    saturate_mode  = 0;
    vote_drop_mode = 0;
    n              = 0;
    start          = 1'b0;
    pass           = PASS_COMPARE;
    bank           = 1'b0;
    read_set       = '0;
    rd_data        = '0;
    rd_corr        = '0;
    rd_uncorr      = '0;
    fill_banks();
    clear_model();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random passes, back to back or with gaps
    run(RandomPasses / 2, 1);
    fill_banks();
    run(RandomPasses / 2, 1);

    // reset in the middle of a pass
    force_start = 1;
    while (force_start) begin
      step(1);
      @(negedge clk);
      n++;
    end
    repeat (100) begin
      step(0);
      @(negedge clk);
      n++;
    end
    #2 rst_n = 1'b0;
    #1
    check(
        word_valid === 1'b0 && rd_en === '0 && done === 1'b0 && ecc_corrected === '0 &&
             ecc_uncorrectable === '0 && ecc_trip === 1'b0,
        "outputs in reset");
    @(negedge clk);
    clear_model();
    rst_n       = 1'b1;
    force_start = 1;
    run(20, 1);

    // vote passes of a STANDBY that lost one channel's frame, which reads as zero
    vote_drop_mode = 1;
    run(2 * NumChan, 1);
    vote_drop_mode = 0;

    // every read flagged until both counters saturate
    corr_percent   = 50;
    uncorr_percent = 100;
    saturate_mode  = 1;
    run(SaturatePasses, 1);
    check(ecc_corrected == 16'hFFFF && ecc_uncorrectable == 16'hFFFF, "counters saturate");

    check(words_seen > 50_000 && trips_seen > 1000, "too little traffic");
    $display("sweep: %0d passes, %0d words, %0d trips, %0d checks", passes, words_seen, trips_seen,
             checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
