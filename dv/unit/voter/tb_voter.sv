module tb_voter;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h564f_5445;
  localparam int unsigned RandomClocks = 40_000;
  localparam int unsigned MaxClocks = 200_000;

  typedef struct packed {
    logic      valid;
    vote_out_t vote;
  } result_t;

  logic clk;
  logic rst_n;
  vote_in_t in;
  logic test_en;
  vote_in_t test_in;

  logic valid_a;
  logic valid_b;
  vote_out_t out_a;
  vote_out_t out_b;
  logic mismatch;

  // comparator fed with deliberate differences
  health_out_t inject_health;
  health_out_t inject_health_flip;
  logic [NumChan-1:0][4:0] inject_probation;
  logic [NumChan-1:0][4:0] inject_probation_flip;
  logic [NumChan-1:0][7:0] inject_persist;
  logic [NumChan-1:0][7:0] inject_persist_flip;
  logic [31:0] inject_remaining;
  logic [31:0] inject_remaining_flip;
  logic inject_done;
  logic inject_done_flip;
  logic inject_valid_flip;
  vote_out_t inject_vote_flip;
  logic inject_taken;
  logic inject_taken_flip;
  logic inject_event_valid;
  logic inject_event_valid_flip;
  event_req_t inject_event;
  event_req_t inject_event_flip;
  health_next_t inject_next;
  health_next_t inject_next_flip;
  logic fault_mismatch;

  int seed;
  int plus_seed;
  int errors;
  int checks;
  int clocks;
  int words;
  int mismatches_seen;
  int peer_cleared;
  vote_in_t applied;
  vote_in_t older;
  vote_in_t oldest;
  logic fault_expected;

  ery_voter #(
      .Complement(1'b0)
  ) u_voter_a (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .in_i     (in),
      .test_en_i(test_en),
      .test_in_i(test_in),
      .valid_o  (valid_a),
      .out_o    (out_a)
  );

  ery_voter #(
      .Complement(1'b1)
  ) u_voter_b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .in_i     (in),
      .test_en_i(test_en),
      .test_in_i(test_in),
      .valid_o  (valid_b),
      .out_o    (out_b)
  );

  ery_dup_cmp u_dup_cmp (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .health_a_i            ('0),
      .health_b_i            ('1),
      .probation_count_a_i   ('0),
      .probation_count_b_i   ('1),
      .persist_count_a_i     ('0),
      .persist_count_b_i     ('1),
      .degraded_remaining_a_i('0),
      .degraded_remaining_b_i('1),
      .decide_done_a_i       (1'b0),
      .decide_done_b_i       (1'b1),
      .cmd_taken_a_i         (1'b0),
      .cmd_taken_b_i         (1'b1),
      .event_valid_a_i       (1'b0),
      .event_valid_b_i       (1'b1),
      .event_a_i             ('0),
      .event_b_i             ('1),
      .health_next_a_i       ('0),
      .health_next_b_i       ('1),
      .vote_a_valid_i        (valid_a),
      .vote_a_i              (out_a),
      .vote_b_valid_i        (valid_b),
      .vote_b_i              (out_b),
      .mismatch_o            (mismatch)
  );

  ery_dup_cmp u_dup_cmp_fault (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .health_a_i            (inject_health),
      .health_b_i            (~inject_health ^ inject_health_flip),
      .probation_count_a_i   (inject_probation),
      .probation_count_b_i   (~inject_probation ^ inject_probation_flip),
      .persist_count_a_i     (inject_persist),
      .persist_count_b_i     (~inject_persist ^ inject_persist_flip),
      .degraded_remaining_a_i(inject_remaining),
      .degraded_remaining_b_i(~inject_remaining ^ inject_remaining_flip),
      .decide_done_a_i       (inject_done),
      .decide_done_b_i       (~inject_done ^ inject_done_flip),
      .cmd_taken_a_i         (inject_taken),
      .cmd_taken_b_i         (~inject_taken ^ inject_taken_flip),
      .event_valid_a_i       (inject_event_valid),
      .event_valid_b_i       (~inject_event_valid ^ inject_event_valid_flip),
      .event_a_i             (inject_event),
      .event_b_i             (~inject_event ^ inject_event_flip),
      .health_next_a_i       (inject_next),
      .health_next_b_i       (~inject_next ^ inject_next_flip),
      .vote_a_valid_i        (valid_a),
      .vote_a_i              (out_a),
      .vote_b_valid_i        (valid_b ^ inject_valid_flip),
      .vote_b_i              (out_b ^ inject_vote_flip),
      .mismatch_o            (fault_mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // behavioural model of one vote word, written from the voting rules
  function automatic result_t vote_model(input vote_in_t x);
    result_t expected;
    logic [NumChan-1:0][WordWidth-1:0] demand_bits;
    logic [WordWidth-1:0] demand[NumChan];
    logic [NumChan-1:0] voting;
    logic [GroupSize-1:0] energize;
    int quorum;
    int demands;
    int voters;

    demand_bits = x.word.demand;
    for (int c = 0; c < NumChan; c++) demand[c] = demand_bits[c];
    voting = x.voting;
    voters = 0;
    for (int c = 0; c < NumChan; c++) if (voting[c]) voters++;
    case (x.mode)
      MODE_2OO4: quorum = 2;
      MODE_2OO3: quorum = 2;
      MODE_1OO2: quorum = 1;
      MODE_1OO1: quorum = 1;
      default:   quorum = 0;
    endcase

    for (int b = 0; b < GroupSize; b++) begin
      demands = 0;
      for (int c = 0; c < NumChan; c++) begin
        if (voting[c] && demand[c][b] == 1'b0) demands++;
      end
      if (quorum == 0 || voters == 0) energize[b] = 1'b0;
      else if (x.group_trip) energize[b] = 1'b0;
      else if (x.group_1oo2 && demands > 0) energize[b] = 1'b0;
      else energize[b] = demands < quorum;
    end

    expected = '0;
    expected.valid = x.valid;
    expected.vote.local_energize = energize;
    expected.vote.group = x.word.group;
    expected.vote.energize = energize & ~x.peer_trip;
    expected.vote.last = x.word.last;
    return expected;
  endfunction

  function automatic vote_in_t random_word();
    vote_in_t x;
    logic [NumChan-1:0][WordWidth-1:0] demand;
    logic [WordWidth-1:0] common;
    int style;

    style  = $urandom_range(0, 3);
    common = $urandom;
    for (int c = 0; c < NumChan; c++) begin
      case (style)
        0: demand[c] = $urandom;
        1: demand[c] = common;
        2: demand[c] = common ^ (WordWidth'(1) << $urandom_range(0, WordWidth - 1));
        default: demand[c] = $urandom | $urandom;
      endcase
    end
    x = '0;
    x.valid = $urandom_range(0, 9) < 8;
    x.word.group = GroupWidth'($urandom_range(0, NumGroups - 1));
    x.word.demand = demand;
    x.word.last = $urandom_range(0, 31) == 0;
    x.voting = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'b1111;
    x.mode = sys_mode_e'($urandom_range(0, 7));
    x.group_1oo2 = $urandom_range(0, 4) == 0;
    x.group_trip = $urandom_range(0, 9) == 0;
    case ($urandom_range(0, 5))
      0: x.peer_trip = $urandom;
      1: x.peer_trip = WordWidth'(1) << $urandom_range(0, WordWidth - 1);
      2: x.peer_trip = '1;
      default: x.peer_trip = '0;
    endcase
    return x;
  endfunction

  // all channels energize, so the peer trip word alone shapes the group
  function automatic vote_in_t peer_word(input logic [WordWidth-1:0] peer_trip);
    vote_in_t x;
    x = '0;
    x.valid = 1'b1;
    x.word.group = GroupWidth'($urandom_range(0, NumGroups - 1));
    x.word.demand = '1;
    x.voting = 4'b1111;
    x.mode = MODE_2OO4;
    x.peer_trip = peer_trip;
    return x;
  endfunction

  // every trip pattern of four channels, one per bit of the low half
  function automatic vote_in_t corner_word(input int voting, input int mode, input bit group_1oo2,
                                           input bit group_trip);
    vote_in_t x;
    logic [NumChan-1:0][WordWidth-1:0] demand;
    logic [WordWidth-1:0] word;
    for (int c = 0; c < NumChan; c++) begin
      word = '1;
      for (int b = 0; b < 16; b++) begin
        if (((b >> c) & 1) == 1) word[b] = 1'b0;
      end
      demand[c] = word;
    end
    x = '0;
    x.valid = 1'b1;
    x.word.group = GroupWidth'(mode * 4 + voting);
    x.word.demand = demand;
    x.voting = voting[NumChan-1:0];
    x.mode = sys_mode_e'(mode[2:0]);
    x.group_1oo2 = group_1oo2;
    x.group_trip = group_trip;
    return x;
  endfunction

  // one clock: check the word of two clocks ago, then apply the next one
  task automatic step(input vote_in_t live, input bit use_test, input vote_in_t test_word);
    result_t expected;
    result_t seen;

    @(negedge clk);
    clocks++;
    if (clocks > MaxClocks) begin
      fail("watchdog: test did not finish");
      $finish;
    end
    expected   = vote_model(oldest);
    seen.valid = valid_a;
    seen.vote  = out_a;
    check(seen === expected, $sformatf("vote %h, expected %h", seen, expected));
    if (expected.valid && (expected.vote.local_energize & oldest.peer_trip) != '0) peer_cleared++;
    check(valid_b === ~valid_a && out_b === ~out_a, "copy B is not the complement of copy A");
    check(mismatch === 1'b0, "comparator flags matched copies");
    check(fault_mismatch === fault_expected, $sformatf(
          "comparator with injected difference gave %b, expected %b", fault_mismatch, fault_expected
          ));
    if (fault_mismatch === 1'b1) mismatches_seen++;

    // the live word is idle during a test and the pattern outside one
    #1;
    in = use_test ? '0 : live;
    test_en = use_test;
    test_in = use_test ? test_word : '0;
    oldest = older;
    older = use_test ? test_word : live;
    words++;
    inject();
  endtask

  // differences for the second comparator, one field at a time or none
  task automatic inject();
    int field;
    logic [127:0] one_hot;
    inject_health = health_out_t'({$urandom, $urandom});
    inject_probation = 20'($urandom);
    inject_persist = $urandom;
    inject_remaining = $urandom;
    inject_done = 1'($urandom_range(0, 1));
    inject_taken = 1'($urandom_range(0, 1));
    inject_event_valid = 1'($urandom_range(0, 1));
    inject_event = event_req_t'({$urandom, $urandom});
    inject_next = health_next_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    inject_health_flip = '0;
    inject_probation_flip = '0;
    inject_persist_flip = '0;
    inject_remaining_flip = '0;
    inject_done_flip = 1'b0;
    inject_valid_flip = 1'b0;
    inject_vote_flip = '0;
    inject_taken_flip = 1'b0;
    inject_event_valid_flip = 1'b0;
    inject_event_flip = '0;
    inject_next_flip = '0;
    field = $urandom_range(0, 18);
    one_hot = '0;
    one_hot[$urandom_range(0, (field==6)?$bits(vote_out_t)-1 : $bits(health_out_t)-1)] = 1'b1;
    case (field)
      0: inject_health_flip = one_hot[$bits(health_out_t)-1:0];
      1: inject_probation_flip = 20'(1) << $urandom_range(0, 19);
      2: inject_persist_flip = 32'(1) << $urandom_range(0, 31);
      3: inject_remaining_flip = 32'(1) << $urandom_range(0, 31);
      4: inject_done_flip = 1'b1;
      5: inject_valid_flip = 1'b1;
      6: inject_vote_flip = one_hot[$bits(vote_out_t)-1:0];
      7: inject_taken_flip = 1'b1;
      8: inject_event_valid_flip = 1'b1;
      9: inject_event_flip = event_req_t'(1) << $urandom_range(0, $bits(event_req_t) - 1);
      10: inject_next_flip = health_next_t'(1) << $urandom_range(0, $bits(health_next_t) - 1);
      11: inject_vote_flip.local_energize = WordWidth'(1) << $urandom_range(0, WordWidth - 1);
      default: ;
    endcase
    // every field counts on every clock, a vote word without valid included
    fault_expected = rst_n && (field <= 11);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    #2;
    rst_n = 1'b1;
    in = '0;
    test_en = 1'b0;
    test_in = '0;
    older = '0;
    oldest = '0;
    fault_expected = 1'b0;
    inject_health_flip = '0;
    inject_probation_flip = '0;
    inject_persist_flip = '0;
    inject_remaining_flip = '0;
    inject_done_flip = 1'b0;
    inject_valid_flip = 1'b0;
    inject_vote_flip = '0;
    inject_taken_flip = 1'b0;
    inject_event_valid_flip = 1'b0;
    inject_event_flip = '0;
    inject_next_flip = '0;
  endtask

  initial begin
    vote_in_t word;
    seed = Seed;
    if ($value$plusargs("seed=%d", plus_seed)) seed = seed + plus_seed;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    clocks = 0;
    words = 0;
    mismatches_seen = 0;
    peer_cleared = 0;
    rst_n = 1'b0;
    in = '0;
    test_en = 1'b0;
    test_in = '0;
    older = '0;
    oldest = '0;
    fault_expected = 1'b0;
    inject_health = '0;
    inject_health_flip = '0;
    inject_probation = '0;
    inject_probation_flip = '0;
    inject_persist = '0;
    inject_persist_flip = '0;
    inject_remaining = '0;
    inject_remaining_flip = '0;
    inject_done = 1'b0;
    inject_done_flip = 1'b0;
    inject_valid_flip = 1'b0;
    inject_vote_flip = '0;
    inject_taken = 1'b0;
    inject_taken_flip = 1'b0;
    inject_event_valid = 1'b0;
    inject_event_valid_flip = 1'b0;
    inject_event = '0;
    inject_event_flip = '0;
    inject_next = '0;
    inject_next_flip = '0;
    repeat (3) @(negedge clk);
    #2;
    rst_n = 1'b1;

    // every mode, voting set and group option against every trip pattern
    for (int mode = 0; mode < 8; mode++) begin
      for (int voting = 0; voting < 16; voting++) begin
        for (int options = 0; options < 4; options++) begin
          step(corner_word(voting, mode, options[0], options[1]), 1'b0, '0);
        end
      end
    end

    // peer trip words over a fully energized group, then over each corner
    step(peer_word('0), 1'b0, '0);
    step(peer_word('1), 1'b0, '0);
    for (int b = 0; b < WordWidth; b++) begin
      step(peer_word(WordWidth'(1) << b), 1'b0, '0);
      step(peer_word(~(WordWidth'(1) << b)), 1'b0, '0);
    end
    for (int mode = 0; mode < 8; mode++) begin
      for (int voting = 0; voting < 16; voting++) begin
        word = corner_word(voting, mode, 1'b0, 1'b0);
        word.peer_trip = $urandom;
        step(word, 1'b0, '0);
      end
    end

    // the test port takes over the inputs
    for (int n = 0; n < 2000; n++) begin
      step(random_word(), 1'b1, random_word());
    end

    // random words with test episodes and resets under traffic
    for (int n = 0; n < RandomClocks; n++) begin
      if (n % 9000 == 4500) begin
        apply_reset();
      end else if ($urandom_range(0, 99) < 5) begin
        word = random_word();
        repeat ($urandom_range(1, 8)) step(random_word(), 1'b1, word);
      end else begin
        step(random_word(), 1'b0, random_word());
      end
    end
    repeat (3) step('0, 1'b0, '0);

    check(mismatches_seen > 1000, "injected differences were not seen");
    check(peer_cleared > 1000, "peer trip words cleared too few energized outputs");
    $display("words %0d, injected mismatches %0d, peer-cleared words %0d, checks %0d, errors %0d",
             words, mismatches_seen, peer_cleared, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
