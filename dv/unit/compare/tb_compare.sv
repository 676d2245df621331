module tb_compare;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h5EC0_0003;
  // Icarus runs several hundred times slower, so it takes a shorter random phase.
`ifdef __ICARUS__
  localparam int unsigned RandomPasses = 300;
`else
  localparam int unsigned RandomPasses = 3000;
`endif
  localparam int unsigned DoneLatencyMax = 6;
  localparam int unsigned Watchdog = 2_500_000;

  typedef logic [NumChan-1:0] chan_set_t;

  typedef struct packed {
    logic [NumChan-1:0] compared;
    logic [NumChan-1:0] hash_attr;
    logic [NumChan-1:0] hash_major;
    logic               hash_split;
    logic [NumChan-1:0] demand_attr;
    logic [NumChan-1:0] demand_major;
  } result_t;

  logic        clk;
  logic        rst_n;
  logic        word_valid;
  sweep_word_t word;
  chan_set_t   compare_set;
  chan_set_t   voting;
  chan_set_t   compared;
  chan_set_t   hash_attr;
  chan_set_t   hash_major;
  logic        hash_split;
  chan_set_t   demand_attr;
  chan_set_t   demand_major;
  logic        done;

  ery_compare u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .word_valid_i  (word_valid),
      .word_i        (word),
      .compare_set_i (compare_set),
      .voting_i      (voting),
      .compared_o    (compared),
      .hash_attr_o   (hash_attr),
      .hash_major_o  (hash_major),
      .hash_split_o  (hash_split),
      .demand_attr_o (demand_attr),
      .demand_major_o(demand_major),
      .done_o        (done)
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

  function automatic int unsigned members(chan_set_t set);
    int unsigned count;
    count = 0;
    for (int c = 0; c < NumChan; c++) count += set[c];
    return count;
  endfunction

  // one cycle frame of each channel
  logic [WordWidth-1:0] image [CyclePayloadWords] [NumChan];
  logic [         63:0] hashes[          NumChan];

  // reference model of the comparison rules
  function automatic result_t model(chan_set_t cset, chan_set_t vote);
    result_t                     r;
    chan_set_t                   ref_set;
    bit                          voted;
    int unsigned                 best;
    int unsigned                 best_groups;
    logic        [         63:0] best_hash;
    bit                          majority;
    logic        [WordWidth-1:0] lane;
    chan_set_t                   model_hash_attr;
    chan_set_t                   model_hash_major;
    chan_set_t                   model_demand_attr;
    chan_set_t                   model_demand_major;

    voted       = vote != '0;
    ref_set     = voted ? vote : cset;

    // hash groups of the reference set
    best        = 0;
    best_groups = 0;
    best_hash   = '0;
    for (int c = 0; c < NumChan; c++) begin
      int unsigned size;
      bit          seen_before;
      if (!ref_set[c]) continue;
      seen_before = 0;
      for (int d = 0; d < c; d++) begin
        if (ref_set[d] && hashes[d] == hashes[c]) seen_before = 1;
      end
      if (seen_before) continue;
      size = 0;
      for (int d = 0; d < NumChan; d++) begin
        if (ref_set[d] && hashes[d] == hashes[c]) size++;
      end
      if (size > best) begin
        best        = size;
        best_groups = 1;
        best_hash   = hashes[c];
      end else if (size == best) begin
        best_groups++;
      end
    end
    majority = best >= 2 && best_groups == 1;
    for (int c = 0; c < NumChan; c++) begin
      model_hash_major[c] = cset[c] && majority && hashes[c] == best_hash;
      model_hash_attr[c]  = voted && majority && ref_set[c] && hashes[c] != best_hash;
    end

    // demand bits against the reference set
    model_demand_major = cset;
    model_demand_attr  = '0;
    for (int w = 0; w < DemandWords; w++) begin
      for (int b = 0; b < WordWidth; b++) begin
        int unsigned ones;
        int unsigned zeros;
        bit          reference;
        bit          has_reference;
        ones  = 0;
        zeros = 0;
        for (int c = 0; c < NumChan; c++) begin
          lane = image[DemandBase+w][c];
          if (ref_set[c]) begin
            if (lane[b]) ones++;
            else zeros++;
          end
        end
        has_reference = (ones >= 2 && ones > zeros) || (zeros >= 2 && zeros > ones);
        reference     = ones > zeros;
        for (int c = 0; c < NumChan; c++) begin
          bit value;
          lane  = image[DemandBase+w][c];
          value = lane[b];
          if (cset[c] && has_reference && value != reference) model_demand_major[c] = 1'b0;
          if (voted && ref_set[c] && ones + zeros >= 3 && (value ? ones : zeros) == 1) begin
            model_demand_attr[c] = 1'b1;
          end
        end
      end
    end
    r.compared     = cset;
    r.hash_attr    = model_hash_attr;
    r.hash_major   = model_hash_major;
    r.hash_split   = voted && members(ref_set) >= 3 && !majority;
    r.demand_attr  = model_demand_attr;
    r.demand_major = model_demand_major;
    return r;
  endfunction

  // channel data: hash groups and demand dissent
  task automatic make_image(chan_set_t cset, int unsigned hash_pattern, int unsigned demand_mode,
                            bit garbage_outside);
    logic        [         63:0] group_hash[NumChan];
    int unsigned                 group     [NumChan];
    logic        [WordWidth-1:0] base;
    bit                          keep_hash;

    // hash values per group, sometimes differing in a single bit only
    group_hash[0] = {$urandom, $urandom};
    for (int g = 1; g < NumChan; g++) begin
      group_hash[g] = chance(50) ? group_hash[0] ^ (64'd1 << pick(0, 63)) : {$urandom, $urandom};
    end
    for (int c = 0; c < NumChan; c++) begin
      case (hash_pattern)
        0: group[c] = 0;
        1: group[c] = (c == 0) ? 1 : 0;
        2: group[c] = c / 2;
        3: group[c] = c;
        4: group[c] = (c < 2) ? 0 : c;
        5: group[c] = (c == 3) ? 1 : 0;
        default: group[c] = pick(0, 3);
      endcase
    end
    for (int c = 0; c < NumChan; c++) hashes[c] = group_hash[group[c]];

    // demand words and the rest of the frame
    for (int a = 0; a < CyclePayloadWords; a++) begin
      base = $urandom;
      for (int c = 0; c < NumChan; c++) begin
        image[a][c] = (a < DemandWords) ? base : $urandom;
      end
    end
    for (int w = 0; w < DemandWords; w++) begin
      for (int c = 0; c < NumChan; c++) begin
        case (demand_mode)
          1: if (pick(0, 200) == 0) image[w][c] ^= WordWidth'(1) << pick(0, 31);
          2: if (c == 1 && w == 7) image[w][c] ^= 32'h0001_0000;
          3: if (c >= 2 && w == 3) image[w][c] ^= 32'h8000_0000;
          4: image[w][c] ^= $urandom & $urandom & $urandom;
          default: ;
        endcase
      end
    end
    for (int c = 0; c < NumChan; c++) begin
      image[HashBase][c]   = hashes[c][31:0];
      image[HashBase+1][c] = hashes[c][63:32];
    end

    // the sweep gives zeros outside the read set, garbage tests the masking
    // and a channel left out may even carry the majority hash
    for (int c = 0; c < NumChan; c++) begin
      if (!cset[c]) begin
        keep_hash = garbage_outside && chance(50);
        for (int a = 0; a < CyclePayloadWords; a++) begin
          if (!(keep_hash && a >= HashBase)) image[a][c] = garbage_outside ? $urandom : '0;
        end
        hashes[c] = {image[HashBase+1][c], image[HashBase][c]};
      end
    end
  endtask

  // scoreboard
  logic        [$bits(result_t)-1:0] expected_q      [$];
  result_t                           held;
  bit                                held_valid;
  int unsigned                       n;
  int unsigned                       last_word_clock;
  bit                                awaiting;
  int unsigned                       errors;
  int unsigned                       checks;
  int unsigned                       dones;
  int unsigned                       splits;
  int unsigned                       hash_attrs;
  int unsigned                       demand_attrs;
  int unsigned                       startups;
  int unsigned                       random_passes;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("clock %0d: %s", n, what);
    end
  endtask

  task automatic tick_clock();
    result_t outputs;
    outputs = {compared, hash_attr, hash_major, hash_split, demand_attr, demand_major};
    if (done === 1'b1) begin
      dones++;
      check(expected_q.size() != 0, "done without a compare pass");
      if (expected_q.size() != 0) begin
        held       = expected_q.pop_front();
        held_valid = 1;
        check(outputs === held, $sformatf("results %h expected %h", outputs, held));
        splits += int'(held.hash_split);
        hash_attrs += int'(held.hash_attr != '0);
        demand_attrs += int'(held.demand_attr != '0);
      end
      awaiting = 0;
    end else begin
      check(done === 1'b0, "done unknown");
      if (held_valid) check(outputs === held, "results changed between passes");
    end
    if (awaiting) check(n - last_word_clock <= DoneLatencyMax, "done late");
    @(negedge clk);
    n++;
  endtask

  // stream one pass, one word per clock with optional gaps
  task automatic send_pass(pass_e pass, chan_set_t cset, chan_set_t vote, bit gaps);
    int unsigned first;
    int unsigned last;
    logic [NumChan-1:0][WordWidth-1:0] lanes;
    case (pass)
      PASS_COMPARE: begin
        first = 0;
        last  = CyclePayloadWords - 1;
      end
      PASS_AGREED: begin
        first = DemandWords;
        last  = HashBase - 1;
      end
      default: begin
        first = 0;
        last  = DemandWords - 1;
      end
    endcase
    for (int a = first; a <= last; a++) begin
      while (gaps && chance(
          15
      )) begin
        word_valid  = 1'b0;
        word        = sweep_word_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        compare_set = chan_set_t'($urandom);
        voting      = compare_set & chan_set_t'($urandom);
        tick_clock();
      end
      word_valid  = 1'b1;
      word.pass   = pass;
      word.addr   = ImageAddrWidth'(a);
      word.uncorr = chan_set_t'($urandom);
      word.last   = a == last;
      for (int c = 0; c < NumChan; c++) lanes[c] = image[a][c];
      word.data = lanes;
      if (a == first) begin
        compare_set = cset;
        voting      = vote;
      end else begin
        compare_set = chan_set_t'($urandom);
        voting      = compare_set & chan_set_t'($urandom);
      end
      if (a == last && pass == PASS_COMPARE) begin
        last_word_clock = n;
        awaiting        = 1;
      end
      tick_clock();
    end
    word_valid = 1'b0;
  endtask

  task automatic compare_pass(chan_set_t cset, chan_set_t vote, int unsigned hash_pattern,
                              int unsigned demand_mode, bit gaps);
    make_image(cset, hash_pattern, demand_mode, chance(50));
    expected_q.push_back(model(cset, vote));
    startups += int'(vote == '0 && cset != '0);
    send_pass(PASS_COMPARE, cset, vote, gaps);
  endtask

  task automatic idle(int unsigned clocks);
    repeat (clocks) tick_clock();
  endtask

  initial begin
    chan_set_t cset;
    chan_set_t vote;
    seed_var = Seed;
    void'($value$plusargs("seed=%d", seed_var));
    void'($urandom(seed_var));
    random_passes = RandomPasses;
    void'($value$plusargs("passes=%d", random_passes));
    errors       = 0;
    checks       = 0;
    dones        = 0;
    splits       = 0;
    hash_attrs   = 0;
    demand_attrs = 0;
    startups     = 0;
    n            = 0;
    held_valid   = 0;
    awaiting     = 0;
    word_valid   = 1'b0;
    word         = '0;
    compare_set  = '0;
    voting       = '0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    check(done === 1'b0 && compared === '0 && hash_split === 1'b0, "outputs in reset");
    rst_n = 1'b1;

    // directed cases: hash splits, two wrong hashes, 1oo2, start-up, lone demand dissent
    compare_pass(4'b1111, 4'b1111, 2, 0, 0);
    compare_pass(4'b1111, 4'b1111, 4, 0, 0);
    compare_pass(4'b0111, 4'b0111, 3, 0, 0);
    compare_pass(4'b1111, 4'b1111, 5, 2, 0);
    compare_pass(4'b0011, 4'b0011, 1, 2, 0);
    compare_pass(4'b1111, 4'b0000, 1, 2, 0);
    compare_pass(4'b1111, 4'b0111, 5, 2, 0);
    compare_pass(4'b1111, 4'b1111, 0, 3, 0);
    compare_pass(4'b1110, 4'b1110, 0, 2, 0);
    compare_pass(4'b0000, 4'b0000, 0, 0, 0);
    idle(10);

    // random passes, with agreed and vote passes between them
    for (int i = 0; i < random_passes; i++) begin
      cset = chan_set_t'($urandom);
      vote = chance(20) ? '0 : cset & chan_set_t'($urandom | (chance(50) ? $urandom : '1));
      compare_pass(cset, vote, pick(0, 6), pick(0, 4), chance(30));
      if (chance(30)) begin
        make_image(4'b1111, 6, 4, 1);
        send_pass(pass_e'(pick(1, 2)), chan_set_t'($urandom), chan_set_t'($urandom), chance(30));
      end
      if (chance(50)) idle(pick(0, 8));

      // reset between passes
      if (i == random_passes / 2) begin
        idle(DoneLatencyMax + 2);
        rst_n = 1'b0;
        @(negedge clk);
        check(done === 1'b0 && compared === '0 && hash_attr === '0 && demand_major === '0,
              "outputs in reset");
        held       = '0;
        held_valid = 1;
        rst_n      = 1'b1;
      end
    end
    idle(DoneLatencyMax + 2);

    check(expected_q.size() == 0, "missing done");
    check(
        splits * 50 > random_passes && hash_attrs * 25 > random_passes &&
          demand_attrs * 25 > random_passes && startups * 12 > random_passes,
        $sformatf(
        "coverage: %0d splits, %0d hash attributions, %0d demand, %0d start-up",
        splits,
        hash_attrs,
        demand_attrs,
        startups
        ));
    $display(
        "compare: %0d passes, %0d splits, %0d hash attributions, %0d demand dissent, %0d checks",
        dones, splits, hash_attrs, demand_attrs, checks);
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
