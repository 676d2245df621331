module tb_health;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h4845_4c54;
  localparam int unsigned RandomDecisions = 4000;
  localparam int unsigned MaxClocks = 400_000;
  localparam int unsigned DoneTimeout = 16;
  localparam int unsigned EventWindow = 12;
  localparam int unsigned StepClocks = 3;
  localparam int unsigned JobSteps = 6;
  localparam int unsigned LoadRounds = 24;

  // model rules, counted so that the test fails when one is never taken
  localparam int RuleRestart = 0;
  localparam int RuleRestartRefused = 1;
  localparam int RuleIsolateActive = 2;
  localparam int RuleIsolateSuspect = 3;
  localparam int RuleIsolateResync = 4;
  localparam int RuleIsolateProbation = 5;
  localparam int RuleIsolateOverResync = 6;
  localparam int RuleActiveHard = 7;
  localparam int RuleActiveSuspect = 8;
  localparam int RuleActiveLimitOne = 9;
  localparam int RuleActiveStay = 10;
  localparam int RuleSuspectHard = 11;
  localparam int RuleSuspectResync = 12;
  localparam int RuleSuspectCount = 13;
  localparam int RuleSuspectLimit = 14;
  localparam int RuleSuspectClear = 15;
  localparam int RuleIsolatedResync = 16;
  localparam int RuleIsolatedAuto = 17;
  localparam int RuleIsolatedStay = 18;
  localparam int RuleResyncCommit = 19;
  localparam int RuleResyncAbort = 20;
  localparam int RuleResyncStay = 21;
  localparam int RuleProbationFail = 22;
  localparam int RuleProbationCount = 23;
  localparam int RuleProbationActive = 24;
  localparam int RuleProbationMismatch = 25;
  localparam int RuleProbationHold = 26;
  localparam int RuleStartupCount = 27;
  localparam int RuleStartupZero = 28;
  localparam int RuleStartupWait = 29;
  localparam int RuleStartupPromote = 30;
  localparam int RuleInvalidState = 31;
  localparam int RuleMode2oo4 = 32;
  localparam int RuleMode2oo3 = 33;
  localparam int RuleMode1oo2 = 34;
  localparam int RuleMode1oo1 = 35;
  localparam int RuleModeNone = 36;
  localparam int RuleTimerLoad = 37;
  localparam int RuleTimerCount = 38;
  localparam int RuleTimerExpired = 39;
  localparam int RuleTimerZeroLoad = 40;
  localparam int RuleTimerClear = 41;
  localparam int RuleTwoFailures = 42;
  localparam int RuleHashSplit = 43;
  localparam int RuleTestDecision = 44;
  localparam int RuleEventFault = 45;
  localparam int RuleEventState = 46;
  localparam int RuleEventMode = 47;
  localparam int RuleResyncVeto = 48;
  localparam int RuleResyncVetoSkip = 49;
  localparam int RuleTestConfig = 50;
  localparam int RuleTestEvents = 51;
  localparam int NumRules = 52;

  typedef struct packed {
    health_out_t             health;
    logic [NumChan-1:0][4:0] probation;
    logic [NumChan-1:0][7:0] persist;
    logic [31:0]             remaining;
  } expect_t;

  logic clk;
  logic rst_n;
  health_in_t in;
  logic [7:0] persist_limit;
  logic [31:0] degraded_cycles;
  logic [NumChan-1:0] auto_resync;
  logic test_en;
  logic test_xchg;
  health_in_t test_in;
  health_cfg_t test_cfg;
  health_state_t test_state;
  health_next_t next_a;
  health_next_t next_b;

  health_out_t health_a;
  health_out_t health_b;
  logic [NumChan-1:0][4:0] probation_a;
  logic [NumChan-1:0][4:0] probation_b;
  logic [NumChan-1:0][7:0] persist_a;
  logic [NumChan-1:0][7:0] persist_b;
  logic [31:0] remaining_a;
  logic [31:0] remaining_b;
  logic done_a;
  logic done_b;
  logic taken_a;
  logic taken_b;
  logic event_valid_a;
  logic event_valid_b;
  event_req_t event_a;
  event_req_t event_b;
  logic mismatch;

  int seed;
  int plus_seed;
  int errors;
  int checks;
  int clocks;
  int decisions;
  int test_decisions;
  int live_start_tests;
  int events_seen;
  int rule_hits[NumRules];
  logic [2:0] test_history;
  logic test_en_last;
  logic in_window;
  int restores;
  int pairs;
  int stop_offsets;
  int live_loads;
  int test_loads;
  logic load_last;
  expect_t model;
  expect_t predicted;
  expect_t test_result;
  expect_t outputs_last;
  logic [$bits(event_req_t)-1:0] expected_events[$];
  logic [$bits(event_req_t)-1:0] seen_events[$];

  ery_health #(
      .Complement(1'b0)
  ) u_health_a (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .in_i                (in),
      .persist_limit_i     (persist_limit),
      .degraded_cycles_i   (degraded_cycles),
      .auto_resync_i       (auto_resync),
      .test_en_i           (test_en),
      .test_in_i           (test_in),
      .test_cfg_i          (test_cfg),
      .test_state_i        (test_state),
      .test_xchg_i         (test_xchg),
      .health_o            (health_a),
      .probation_count_o   (probation_a),
      .persist_count_o     (persist_a),
      .degraded_remaining_o(remaining_a),
      .decide_done_o       (done_a),
      .cmd_taken_o         (taken_a),
      .event_valid_o       (event_valid_a),
      .event_o             (event_a),
      .next_o              (next_a)
  );

  ery_health #(
      .Complement(1'b1)
  ) u_health_b (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .in_i                (in),
      .persist_limit_i     (persist_limit),
      .degraded_cycles_i   (degraded_cycles),
      .auto_resync_i       (auto_resync),
      .test_en_i           (test_en),
      .test_in_i           (test_in),
      .test_cfg_i          (test_cfg),
      .test_state_i        (test_state),
      .test_xchg_i         (test_xchg),
      .health_o            (health_b),
      .probation_count_o   (probation_b),
      .persist_count_o     (persist_b),
      .degraded_remaining_o(remaining_b),
      .decide_done_o       (done_b),
      .cmd_taken_o         (taken_b),
      .event_valid_o       (event_valid_b),
      .event_o             (event_b),
      .next_o              (next_b)
  );

  ery_dup_cmp u_dup_cmp (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .health_a_i            (health_a),
      .health_b_i            (health_b),
      .probation_count_a_i   (probation_a),
      .probation_count_b_i   (probation_b),
      .persist_count_a_i     (persist_a),
      .persist_count_b_i     (persist_b),
      .degraded_remaining_a_i(remaining_a),
      .degraded_remaining_b_i(remaining_b),
      .decide_done_a_i       (done_a),
      .decide_done_b_i       (done_b),
      .cmd_taken_a_i         (taken_a),
      .cmd_taken_b_i         (taken_b),
      .event_valid_a_i       (event_valid_a),
      .event_valid_b_i       (event_valid_b),
      .event_a_i             (event_a),
      .event_b_i             (event_b),
      .health_next_a_i       (next_a),
      .health_next_b_i       (next_b),
      .vote_a_valid_i        (1'b0),
      .vote_a_i              ('0),
      .vote_b_valid_i        (1'b1),
      .vote_b_i              ('1),
      .mismatch_o            (mismatch)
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

  function automatic expect_t outputs_a();
    expect_t value;
    value.health    = health_a;
    value.probation = probation_a;
    value.persist   = persist_a;
    value.remaining = remaining_a;
    return value;
  endfunction

  function automatic expect_t reset_expect();
    expect_t value;
    value                      = '0;
    value.health.state         = {NumChan{CH_PROBATION}};
    value.health.mode          = MODE_NONE;
    value.health.startup       = 1'b1;
    value.health.trip_no_voter = 1'b1;
    return value;
  endfunction

  function automatic health_state_t state_of(input expect_t value);
    health_state_t state;
    state.state              = value.health.state;
    state.persist            = value.persist;
    state.probation          = value.probation;
    state.degraded_remaining = value.remaining;
    state.pending            = '0;
    state.drops              = '0;
    return state;
  endfunction

  function automatic health_cfg_t live_cfg();
    health_cfg_t cfg;
    cfg.persist_limit   = persist_limit;
    cfg.degraded_cycles = degraded_cycles;
    cfg.auto_resync     = auto_resync;
    return cfg;
  endfunction

  function automatic sys_mode_e mode_of(input int voters);
    case (voters)
      4: return MODE_2OO4;
      3: return MODE_2OO3;
      2: return MODE_1OO2;
      1: return MODE_1OO1;
      default: return MODE_NONE;
    endcase
  endfunction

  function automatic bit votes(input logic [2:0] state);
    return (state == CH_ACTIVE) || (state == CH_SUSPECT);
  endfunction

  function automatic event_req_t make_event(input event_type_e etype, input int aux,
                                            input logic [31:0] data);
    event_req_t record;
    record.etype = etype;
    record.aux   = aux[5:0];
    record.data  = data;
    return record;
  endfunction

  // behavioural model of one decision, written from the channel health tables
  task automatic model_decide(input health_state_t start, input health_in_t x,
                              input health_cfg_t cfg, input bit live, output expect_t next);
    rx_status_t rx[NumChan];
    bit ok[NumChan];
    bit agrees[NumChan];
    bit mismatch_flag[NumChan];
    bit startup;
    bit restart;
    bit majority;
    int majority_size;
    int voters_before;
    int voters_after;
    int ready;
    int state_now;
    chan_state_e new_state[NumChan];
    int new_probation[NumChan];
    int new_persist[NumChan];
    int failures;
    logic [4:0] flags;
    chan_state_e [NumChan-1:0] states_out;
    logic [NumChan-1:0] voting_out;
    logic [NumChan-1:0][4:0] probation_out;
    logic [NumChan-1:0][7:0] persist_out;
    chan_state_e [NumChan-1:0] start_state;
    logic [NumChan-1:0][4:0] start_probation;
    logic [NumChan-1:0][7:0] start_persist;
    logic [NumChan-1:0][RxStatusWidth-1:0] rx_bits;
    logic [NumChan-1:0] hash_major;
    logic [NumChan-1:0] demand_major;
    logic [NumChan-1:0] hash_attr;
    logic [NumChan-1:0] demand_attr;
    logic [NumChan-1:0] input_attr;
    logic [NumChan-1:0] analog_attr;
    logic [NumChan-1:0] isolate;
    logic [NumChan-1:0] resync_cmd;
    rx_status_t rx_one;
    sys_mode_e start_mode;
    logic [NumChan-1:0] cfg_auto_resync;

    start_state = start.state;
    cfg_auto_resync = cfg.auto_resync;
    start_probation = start.probation;
    start_persist = start.persist;
    rx_bits = x.rx_status;
    hash_major = x.cmp.hash_major;
    demand_major = x.cmp.demand_major;
    hash_attr = x.cmp.hash_attr;
    demand_attr = x.cmp.demand_attr;
    input_attr = x.cmp.input_attr;
    analog_attr = x.cmp.analog_attr;
    isolate = x.cmd.isolate;
    resync_cmd = x.cmd.resync;

    voters_before = 0;
    for (int c = 0; c < NumChan; c++) begin
      rx[c] = rx_status_t'(rx_bits[c]);
      rx_one = rx[c];
      ok[c] = rx_one.frame_ok;
      agrees[c] = ok[c] && hash_major[c] && demand_major[c];
      if (votes(start_state[c])) voters_before++;
    end
    startup = voters_before == 0;
    start_mode = mode_of(voters_before);
    restart = x.cmd.restart && x.tripped;
    if (x.cmd.restart && !x.tripped) rule_hits[RuleRestartRefused]++;

    // reference set and its majority group
    majority_size = 0;
    for (int c = 0; c < NumChan; c++) begin
      if (startup && start_state[c] == CH_PROBATION && ok[c] && hash_major[c]) majority_size++;
      if (!startup && votes(start_state[c]) && ok[c] && hash_major[c]) majority_size++;
    end
    majority = majority_size >= 2;

    for (int c = 0; c < NumChan; c++) begin
      bit hard;
      bit disagree;
      bit here;
      hard = !ok[c] || hash_attr[c];
      disagree = demand_attr[c] || input_attr[c] || analog_attr[c];
      here = int'(x.resync.chan) == c;
      new_state[c] = chan_state_e'(start_state[c]);
      new_probation[c] = 0;
      new_persist[c] = 0;
      mismatch_flag[c] = (start_state[c] == CH_PROBATION) && ok[c] && majority && !agrees[c];

      if (restart) begin
        new_state[c] = CH_PROBATION;
        rule_hits[RuleRestart]++;
      end else if (isolate[c]) begin
        new_state[c] = CH_ISOLATED;
        case (start_state[c])
          CH_ACTIVE: rule_hits[RuleIsolateActive]++;
          CH_SUSPECT: rule_hits[RuleIsolateSuspect]++;
          CH_RESYNC: rule_hits[RuleIsolateResync]++;
          CH_PROBATION: rule_hits[RuleIsolateProbation]++;
          default: ;
        endcase
        if (resync_cmd[c] && (start_state[c] == CH_SUSPECT || start_state[c] == CH_ISOLATED))
          rule_hits[RuleIsolateOverResync]++;
      end else begin
        case (start_state[c])
          CH_ACTIVE: begin
            if (hard) begin
              new_state[c] = CH_ISOLATED;
              rule_hits[RuleActiveHard]++;
            end else if (disagree && cfg.persist_limit <= 1) begin
              new_state[c] = CH_ISOLATED;
              rule_hits[RuleActiveLimitOne]++;
            end else if (disagree) begin
              new_state[c]   = CH_SUSPECT;
              new_persist[c] = 1;
              rule_hits[RuleActiveSuspect]++;
            end else begin
              rule_hits[RuleActiveStay]++;
            end
          end
          CH_SUSPECT: begin
            if (hard) begin
              new_state[c] = CH_ISOLATED;
              rule_hits[RuleSuspectHard]++;
            end else if (resync_cmd[c]) begin
              new_state[c] = CH_RESYNC;
              rule_hits[RuleSuspectResync]++;
            end else if (disagree) begin
              new_persist[c] = (start_persist[c] == 8'd255) ? 255 : int'(start_persist[c]) + 1;
              if (new_persist[c] >= cfg.persist_limit) begin
                new_state[c]   = CH_ISOLATED;
                new_persist[c] = 0;
                rule_hits[RuleSuspectLimit]++;
              end else begin
                rule_hits[RuleSuspectCount]++;
              end
            end else begin
              rule_hits[RuleSuspectClear]++;
            end
          end
          CH_ISOLATED: begin
            if (resync_cmd[c]) begin
              new_state[c] = CH_RESYNC;
              rule_hits[RuleIsolatedResync]++;
            end else if (cfg_auto_resync[c]) begin
              new_state[c] = CH_RESYNC;
              rule_hits[RuleIsolatedAuto]++;
            end else begin
              rule_hits[RuleIsolatedStay]++;
            end
          end
          CH_RESYNC: begin
            if (here && x.resync.aborted) begin
              new_state[c] = CH_ISOLATED;
              rule_hits[RuleResyncAbort]++;
            end else if (here && x.resync.committed) begin
              new_state[c] = CH_PROBATION;
              rule_hits[RuleResyncCommit]++;
            end else begin
              rule_hits[RuleResyncStay]++;
            end
          end
          CH_PROBATION: begin
            if (startup) begin
              if (majority && agrees[c]) begin
                new_probation[c] = (start_probation[c] >= 5'd16) ? 16 : int'(start_probation[c]) + 1;
                if (start_probation[c] >= 16) rule_hits[RuleStartupWait]++;
                else rule_hits[RuleStartupCount]++;
              end else begin
                rule_hits[RuleStartupZero]++;
              end
            end else if (!ok[c]) begin
              new_state[c] = CH_ISOLATED;
              rule_hits[RuleProbationFail]++;
            end else if (majority && agrees[c]) begin
              new_probation[c] = int'(start_probation[c]) + 1;
              if (new_probation[c] >= 16) begin
                new_state[c] = CH_ACTIVE;
                new_probation[c] = 0;
                rule_hits[RuleProbationActive]++;
              end else begin
                rule_hits[RuleProbationCount]++;
              end
            end else if (majority) begin
              new_state[c] = CH_ISOLATED;
              rule_hits[RuleProbationMismatch]++;
            end else begin
              new_probation[c] = int'(start_probation[c]);
              rule_hits[RuleProbationHold]++;
            end
          end
          default: begin
            new_state[c] = CH_ISOLATED;
            rule_hits[RuleInvalidState]++;
          end
        endcase
      end
    end

    // start-up channels at 16 join together, at least two at a time
    if (startup && !restart) begin
      ready = 0;
      for (int c = 0; c < NumChan; c++) begin
        if (new_state[c] == CH_PROBATION && new_probation[c] == 16) ready++;
      end
      if (ready >= 2) begin
        rule_hits[RuleStartupPromote]++;
        for (int c = 0; c < NumChan; c++) begin
          if (new_state[c] == CH_PROBATION && new_probation[c] == 16) begin
            new_state[c] = CH_ACTIVE;
            new_probation[c] = 0;
          end
        end
      end
    end

    // a live resync whose donor or pair fails ends in ISOLATED, unless restart took the channel
    if (x.resync.running && !restart && start_state[x.resync.chan] == CH_RESYNC) begin
      int pair;
      pair = 0;
      for (int c = 0; c < NumChan; c++) if (votes(new_state[c])) pair++;
      if (!votes(new_state[x.resync.donor]) || pair < 2) begin
        new_state[x.resync.chan] = CH_ISOLATED;
        new_probation[x.resync.chan] = 0;
        rule_hits[RuleResyncVeto]++;
      end else begin
        rule_hits[RuleResyncVetoSkip]++;
      end
    end

    next = '0;
    voters_after = 0;
    failures = 0;
    for (int c = 0; c < NumChan; c++) begin
      states_out[c] = new_state[c];
      voting_out[c] = votes(new_state[c]);
      probation_out[c] = new_probation[c][4:0];
      persist_out[c] = new_persist[c][7:0];
      if (votes(new_state[c])) voters_after++;
      if (votes(start_state[c]) && !votes(new_state[c])) failures++;
    end
    next.health.state = states_out;
    next.health.voting = voting_out;
    next.probation = probation_out;
    next.persist = persist_out;
    case (voters_after)
      4: next.health.mode = MODE_2OO4;
      3: next.health.mode = MODE_2OO3;
      2: next.health.mode = MODE_1OO2;
      1: next.health.mode = MODE_1OO1;
      default: next.health.mode = MODE_NONE;
    endcase
    case (voters_after)
      4: rule_hits[RuleMode2oo4]++;
      3: rule_hits[RuleMode2oo3]++;
      2: rule_hits[RuleMode1oo2]++;
      1: rule_hits[RuleMode1oo1]++;
      default: rule_hits[RuleModeNone]++;
    endcase
    if (voters_before == 4 && voters_after == 2 && failures == 2) rule_hits[RuleTwoFailures]++;

    // degraded timer
    if (next.health.mode != MODE_1OO1) begin
      next.remaining = 0;
      if (start_mode == MODE_1OO1) rule_hits[RuleTimerClear]++;
    end else if (start_mode != MODE_1OO1) begin
      next.remaining = cfg.degraded_cycles;
      if (cfg.degraded_cycles == 0) rule_hits[RuleTimerZeroLoad]++;
      else rule_hits[RuleTimerLoad]++;
    end else if (start.degraded_remaining == 0) begin
      next.remaining = 0;
      rule_hits[RuleTimerExpired]++;
    end else begin
      next.remaining = start.degraded_remaining - 1;
      rule_hits[RuleTimerCount]++;
    end

    next.health.startup         = voters_after == 0;
    next.health.trip_no_voter   = voters_after == 0;
    next.health.trip_degraded   = (voters_after == 1) && (next.remaining == 0);
    next.health.trip_hash_split = x.cmp.hash_split;
    if (x.cmp.hash_split) rule_hits[RuleHashSplit]++;

    // records in slot order: faults, channel states, mode
    if (!live) rule_hits[RuleTestDecision]++;
    begin
      for (int c = 0; c < NumChan; c++) begin
        state_now = int'(start_state[c]);
        flags = {mismatch_flag[c], analog_attr[c], input_attr[c], demand_attr[c], hash_attr[c]};
        if ((votes(
                start_state[c]
            ) || state_now == int'(CH_PROBATION)) && (flags != 0 || !ok[c])) begin
          expected_events.push_back(make_event(EV_CHAN_FAULT, c, {15'd0, flags, rx[c]}));
          rule_hits[RuleEventFault]++;
        end
      end
      for (int c = 0; c < NumChan; c++) begin
        if (new_state[c] != start_state[c]) begin
          expected_events.push_back(make_event(
                                    EV_CHAN_STATE, c, {26'd0, start_state[c], new_state[c]}));
          rule_hits[RuleEventState]++;
        end
      end
      if (next.health.mode != start_mode) begin
        expected_events.push_back(make_event(EV_MODE, 0, {26'd0, start_mode, next.health.mode}));
        rule_hits[RuleEventMode]++;
      end
    end
  endtask

  // stimulus helpers
  function automatic rx_status_t rx_good();
    rx_status_t rx;
    rx = '0;
    rx.frame_ok = 1'b1;
    rx.done = 1'b1;
    return rx;
  endfunction

  function automatic rx_status_t rx_fault(input int kind);
    rx_status_t rx;
    rx = '0;
    case (kind % 10)
      0: rx.crc = 1'b1;
      1: rx.seq = 1'b1;
      2: rx.cycle = 1'b1;
      3: rx.length = 1'b1;
      4: rx.id = 1'b1;
      5: rx.ftype = 1'b1;
      6: rx.window = 1'b1;
      7: rx.late = 1'b1;
      8: rx.missing = 1'b1;
      default: rx.babble = 1'b1;
    endcase
    rx.done = (kind % 10) < 6;
    return rx;
  endfunction

  function automatic health_in_t clean_in();
    health_in_t x;
    logic [NumChan-1:0][RxStatusWidth-1:0] rx;
    for (int c = 0; c < NumChan; c++) rx[c] = rx_good();
    x                  = '0;
    x.rx_status        = rx;
    x.cmp.compared     = '1;
    x.cmp.hash_major   = '1;
    x.cmp.demand_major = '1;
    return x;
  endfunction

  function automatic health_in_t with_fault(input health_in_t x, input int c, input int kind);
    health_in_t y;
    logic [NumChan-1:0][RxStatusWidth-1:0] rx;
    logic [NumChan-1:0] keep;
    rx = x.rx_status;
    rx[c] = rx_fault(kind);
    keep = ~(NumChan'(1) << c);
    y = x;
    y.rx_status = rx;
    y.cmp.compared = x.cmp.compared & keep;
    y.cmp.hash_major = x.cmp.hash_major & keep;
    y.cmp.demand_major = x.cmp.demand_major & keep;
    return y;
  endfunction

  // one live decision, checked against the model
  task automatic decide(input health_in_t x, input bit now = 1'b0);
    expect_t next;
    int waited;

    model_decide(state_of(model), x, live_cfg(), 1'b1, next);
    if (!now) begin
      @(negedge clk);
      #1;
    end
    in = x;
    in.decide = 1'b1;
    #1;
    check(taken_a === 1'b1 && taken_b === 1'b0, "cmd_taken does not follow decide");
    @(negedge clk);
    #1;
    in.decide = 1'b0;
    in.load = 1'b0;
    waited = 1;
    while (done_a !== 1'b1 && waited <= DoneTimeout) begin
      @(negedge clk);
      waited++;
    end
    check(done_a === 1'b1, "decide_done missing within 16 clocks");
    check(outputs_a() === next, $sformatf(
          "decision %0d: outputs %h, expected %h", decisions, outputs_a(), next));
    model = next;
    decisions++;
    repeat (EventWindow) @(negedge clk);
    compare_events();
  endtask

  // live registers of copy A as stored, and its bank, for the checks of an exchange
  typedef struct packed {
    logic [$bits(u_health_a.live_q)-1:0]   live;
    logic [$bits(u_health_a.events_q)-1:0] events;
  } saved_t;

  function automatic saved_t saved_a();
    return {u_health_a.live_q, u_health_a.events_q};
  endfunction

  function automatic saved_t bank_a();
    return u_health_a.bank_q;
  endfunction

  function automatic saved_t saved_b();
    return {u_health_b.live_q, u_health_b.events_q};
  endfunction

  function automatic saved_t bank_b();
    return u_health_b.bank_q;
  endfunction

  // One clock of the test port with no pattern, from one negative edge to the next. On an
  // exchange clock the live registers and the bank of each copy must have swapped their stored
  // values, so copy B's bank stays complemented. On the held clock of a pair both sides of both
  // copies must keep what they hold.
  task automatic port_clock(input string what, input bit swap);
    saved_t live_before_a;
    saved_t bank_before_a;
    saved_t live_before_b;
    saved_t bank_before_b;
    live_before_a = saved_a();
    bank_before_a = bank_a();
    live_before_b = saved_b();
    bank_before_b = bank_b();
    in = '0;
    test_en = 1'b1;
    test_xchg = swap;
    test_state = '0;
    test_cfg = '0;
    test_in = '0;
    @(negedge clk);
    #1;
    test_xchg = 1'b0;
    if (swap) begin
      check(saved_a() === bank_before_a && bank_a() === live_before_a, $sformatf(
            "%s: copy A live %h bank %h, expected %h and %h", what, saved_a(), bank_a(),
            bank_before_a, live_before_a));
      check(saved_b() === bank_before_b && bank_b() === live_before_b, $sformatf(
            "%s: copy B did not exchange its stored values", what));
      check(bank_b() === ~bank_a(), $sformatf("%s: bank of copy B is not the complement", what));
    end else begin
      check(saved_a() === live_before_a && bank_a() === bank_before_a, $sformatf(
            "%s: copy A live %h bank %h changed on the held clock", what, saved_a(), bank_a()));
      check(saved_b() === live_before_b && bank_b() === bank_before_b, $sformatf(
            "%s: copy B changed on the held clock", what));
    end
  endtask

  task automatic exchange(input string what);
    port_clock(what, 1'b1);
  endtask

  task automatic hold_clock(input string what);
    port_clock(what, 1'b0);
  endtask

  // the decision state that the live registers of copy A hold
  function automatic health_state_t live_registers_a();
    health_state_t state;
    health_result_t live;
    health_events_t events;
    live = u_health_a.live_q;
    events = u_health_a.events_q;
    state.state = live.health.state;
    state.persist = live.persist;
    state.probation = live.probation;
    state.degraded_remaining = live.remaining;
    state.pending = events.pending;
    state.drops = events.drops;
    return state;
  endfunction

  // An exchange pair after a test decision: the saved state passes through the live registers,
  // where it stays over the held clock while the bank holds the decision, and the decision
  // comes back.
  task automatic exchange_pair(input saved_t saved, input string what);
    saved_t decided;
    decided = saved_a();
    exchange($sformatf("%s, first of the pair", what));
    check(saved_a() === saved, $sformatf("%s: live registers %h inside the pair, saved %h", what,
                                         saved_a(), saved));
    hold_clock($sformatf("%s, held clock", what));
    check(saved_a() === saved && bank_a() === decided, $sformatf(
          "%s: bank %h on the held clock, decision %h", what, bank_a(), decided));
    exchange($sformatf("%s, second of the pair", what));
    check(saved_a() === decided && bank_a() === saved, $sformatf(
          "%s: decision not back after the pair", what));
    pairs++;
  endtask

  // The closing exchange, after which the test port is released. The copies show the saved
  // registers on the next clock.
  task automatic check_restore(input saved_t saved, input string what);
    exchange($sformatf("%s, closing exchange", what));
    test_en = 1'b0;
    check(saved_a() === saved, $sformatf("%s: restored %h, expected %h", what, saved_a(), saved
          ));
    check(outputs_a() === model, $sformatf("%s: outputs %h after the restore, expected %h", what,
                                           outputs_a(), model));
    restores++;
  endtask

  // One decision through the test port. It commits into the live registers of both copies,
  // which restore the state saved when the test port came on once it is released.
  task automatic test_decide(input health_state_t start, input health_in_t x,
                             input health_cfg_t cfg, input bit load = 1'b0,
                             input expect_t loaded = '0);
    expect_t next;
    event_req_t record;
    logic [HealthEvents-1:0] mask;
    logic [HealthEvents-1:0] left;
    health_state_t from;
    health_cfg_t from_cfg;
    int queued;
    int dropped;
    saved_t saved;

    // The live inputs are idle while the test port is on, and the job opens with an exchange.
    // A pattern with every state code at zero then starts from the live registers, which hold
    // what the bank held, and from the live static inputs.
    @(negedge clk);
    #1;
    saved = saved_a();
    exchange("opening exchange");
    check(bank_a() === saved, "opening exchange: the bank does not hold the live registers");
    from = start;
    from_cfg = cfg;
    if (start.state == '0) begin
      from = live_registers_a();
      from_cfg = live_cfg();
      live_start_tests++;
      // a load on the decide clock is the start of the decision
      if (load) begin
        from.state = loaded.health.state;
        from.persist = loaded.persist;
        from.probation = loaded.probation;
        from.degraded_remaining = loaded.remaining;
      end
    end
    queued = expected_events.size();
    model_decide(from, x, from_cfg, 1'b0, next);
    test_result = next;
    mask = '0;
    while (expected_events.size() > queued) begin
      record = expected_events.pop_back();
      case (record.etype)
        EV_CHAN_FAULT: mask[int'(record.aux)] = 1'b1;
        EV_CHAN_STATE: mask[NumChan+int'(record.aux)] = 1'b1;
        default: mask[2*NumChan] = 1'b1;
      endcase
    end
    left = from.pending & (from.pending - 1'b1);
    dropped = int'(from.drops) + $countones(left);
    if (dropped > 255) dropped = 255;
    if (from_cfg != live_cfg()) rule_hits[RuleTestConfig]++;
    if (from.pending != '0) rule_hits[RuleTestEvents]++;

    test_state = start;
    test_cfg = cfg;
    test_in = x;
    test_in.decide = 1'b1;
    test_in.load = load;
    test_in.load_result = loaded;
    #1;
    check(taken_a === 1'b0 && taken_b === 1'b1, "cmd_taken raised by a test decision");
    if (load) begin
      check(next_a.result === loaded && next_a.commit === 1'b1, $sformatf(
            "test load: next state %h, expected %h", next_a.result, loaded));
    end
    check(next_a.events.pending === '0 && next_a.events.drops === 8'(dropped) &&
          next_a.events.valid === (from.pending != '0),
          $sformatf("test decide: next events %h, expected drops %0d", next_a.events, dropped));
    @(negedge clk);
    #1;
    test_in.decide = 1'b0;
    test_in.load = 1'b0;
    if (load) begin
      check(outputs_a() === loaded, $sformatf(
            "test load: outputs %h, expected %h", outputs_a(), loaded));
      check(u_health_b.live_q === ~loaded, "test load: copy B does not hold the complement");
      test_loads++;
    end
    @(negedge clk);
    #1;
    check(next_a.result === next, $sformatf(
          "test decision: next state %h, expected %h", next_a.result, next));
    check(next_a.events.pending === mask && next_a.events.drops === 8'(dropped),
          $sformatf("test decision: next records %h, expected %h", next_a.events.pending, mask));
    @(negedge clk);
    #1;
    check(done_a === 1'b1, "test decide_done missing");
    check(next_a.result === next, "test decision result not held after the decision");
    check(outputs_a() === next, $sformatf(
          "test decision not committed: outputs %h, expected %h", outputs_a(), next));
    test_state = '0;
    test_cfg = '0;
    test_in = '0;
    if ($urandom_range(0, 1) == 0) begin
      exchange_pair(saved, "test decision");
      check(outputs_a() === next, "test decision not back on the outputs after the pair");
    end
    repeat ($urandom_range(0, 5)) @(negedge clk);
    #1;
    check_restore(saved, "test decision");
    repeat (2) @(negedge clk);
    check(outputs_a() === model, "outputs moved after a test");
    test_decisions++;
    repeat (EventWindow) @(negedge clk);
    compare_events();
  endtask

  function automatic health_cfg_t random_cfg();
    health_cfg_t cfg;
    cfg.persist_limit   = 8'($urandom_range(0, 255));
    cfg.degraded_cycles = ($urandom_range(0, 1) == 0) ? 32'($urandom_range(0, 3)) : $urandom;
    cfg.auto_resync     = 4'($urandom_range(0, 15));
    if ($urandom_range(0, 3) == 0) cfg.persist_limit = 8'($urandom_range(0, 4));
    return cfg;
  endfunction

  task automatic compare_events();
    check(seen_events.size() == expected_events.size(), $sformatf(
          "decision %0d: %0d event records, expected %0d",
          decisions,
          seen_events.size(),
          expected_events.size()
          ));
    while (seen_events.size() > 0 && expected_events.size() > 0) begin
      event_req_t seen;
      event_req_t wanted;
      seen   = seen_events.pop_front();
      wanted = expected_events.pop_front();
      check(seen === wanted, $sformatf("event %h, expected %h", seen, wanted));
    end
    seen_events.delete();
    expected_events.delete();
  endtask

  // reset edges sit away from the monitor edge
  task automatic apply_reset(input int hold);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    in = '0;
    test_en = 1'b0;
    test_xchg = 1'b0;
    test_in = '0;
    test_cfg = '0;
    test_state = '0;
    repeat (hold) @(negedge clk);
    #2;
    rst_n = 1'b1;
    model = reset_expect();
    seen_events.delete();
    expected_events.delete();
    #1;
    check(outputs_a() === reset_expect(), "reset state wrong");
  endtask

  task automatic expect_state(input int c, input chan_state_e state, input int probation,
                              input int persist);
    chan_state_e [NumChan-1:0] states;
    states = health_a.state;
    check(states[c] === state, $sformatf("channel %0d state %0d, expected %0d", c, states[c], state
          ));
    check(probation_a[c] === probation[4:0], $sformatf(
          "channel %0d probation %0d, expected %0d", c, probation_a[c], probation));
    check(persist_a[c] === persist[7:0], $sformatf(
          "channel %0d persistence %0d, expected %0d", c, persist_a[c], persist));
  endtask

  task automatic expect_mode(input sys_mode_e mode);
    check(health_a.mode === mode, $sformatf("mode %0d, expected %0d", health_a.mode, mode));
  endtask

  // reset, then 16 clean start-up cycles
  task automatic bring_up();
    apply_reset(2);
    repeat (ProbationCycles) decide(clean_in());
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, 0, 0);
    expect_mode(MODE_2OO4);
  endtask

  // the test port as the last three edges saw it; live outputs and records of the copies
  // belong to the test until the third edge after its release, as the top reads them
  always @(posedge clk) test_history <= {test_history[1:0], test_en};
  always @(posedge clk) load_last <= in.load;
  assign test_en_last = test_history[0];
  assign in_window = test_en || (test_history != '0);

  // clock-level monitor
  always @(negedge clk) begin
    clocks++;
    if (clocks > MaxClocks) begin
      fail("watchdog: test did not finish");
      $finish;
    end
    if (rst_n === 1'b1) begin
      check(health_b === ~health_a, "copy B health is not the complement of copy A");
      check(probation_b === ~probation_a && persist_b === ~persist_a,
            "copy B counts are not the complement of copy A");
      check(remaining_b === ~remaining_a, "copy B timer is not the complement of copy A");
      check(done_b === ~done_a && taken_b === ~taken_a,
            "copy B done or taken is not the complement of copy A");
      check(event_valid_b === ~event_valid_a && event_b === ~event_a,
            "copy B event is not the complement of copy A");
      check(next_b === ~next_a, "copy B next state is not the complement of copy A");
      check(mismatch === 1'b0, "comparator flags matched copies");
      check(taken_a === (in.decide && !test_en), "cmd_taken does not follow decide");
      check(next_a.exchange === (test_en && test_xchg), "exchange control not decoded");
      check(!(next_a.exchange && next_a.commit), "commit on an exchange clock");
      if (!in_window && outputs_a() !== outputs_last && done_a !== 1'b1 && load_last !== 1'b1)
        fail($sformatf(
             "outputs changed outside a decision after %0d decisions: %h to %h",
             decisions,
             outputs_last,
             outputs_a()
             ));
      if (event_valid_a === 1'b1 && !in_window) begin
        seen_events.push_back(event_a);
        events_seen++;
      end
    end
    outputs_last = outputs_a();
  end

  // directed cases
  task automatic directed();
    health_in_t x;
    health_state_t st;
    health_cfg_t static_cfg;
    logic [2:0] unused_code;

    // start-up, every channel clean
    apply_reset(3);
    for (int k = 1; k < ProbationCycles; k++) begin
      decide(clean_in());
      for (int c = 0; c < NumChan; c++) expect_state(c, CH_PROBATION, k, 0);
      expect_mode(MODE_NONE);
      check(health_a.startup && health_a.trip_no_voter, "start-up flags lost early");
    end
    decide(clean_in());
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, 0, 0);
    expect_mode(MODE_2OO4);
    check(!health_a.startup && !health_a.trip_no_voter, "start-up flags stay after joining");

    // start-up, a channel at 16 waits for a second one
    apply_reset(2);
    for (int k = 0; k < ProbationCycles; k++) begin
      x = with_fault(with_fault(clean_in(), 2, 8), 3, 0);
      if (k == 10) x.cmp.demand_major[1] = 1'b0;
      decide(x);
    end
    expect_state(0, CH_PROBATION, 16, 0);
    expect_state(1, CH_PROBATION, 5, 0);
    for (int k = 0; k < 10; k++) decide(with_fault(with_fault(clean_in(), 2, 8), 3, 8));
    expect_state(0, CH_PROBATION, 16, 0);
    expect_state(1, CH_PROBATION, 15, 0);
    expect_mode(MODE_NONE);
    decide(with_fault(with_fault(clean_in(), 2, 8), 3, 8));
    expect_state(0, CH_ACTIVE, 0, 0);
    expect_state(1, CH_ACTIVE, 0, 0);
    expect_state(2, CH_PROBATION, 0, 0);
    expect_mode(MODE_1OO2);
    decide(with_fault(clean_in(), 2, 8));
    expect_state(2, CH_ISOLATED, 0, 0);

    // start-up with one frame only, no majority
    apply_reset(2);
    for (int k = 0; k < 20; k++) begin
      x = with_fault(with_fault(with_fault(clean_in(), 1, 8), 2, 8), 3, 8);
      decide(x);
    end
    expect_state(0, CH_PROBATION, 0, 0);
    expect_mode(MODE_NONE);

    // hard faults one at a time, then two in one cycle
    bring_up();
    decide(with_fault(clean_in(), 0, 0));
    expect_state(0, CH_ISOLATED, 0, 0);
    expect_mode(MODE_2OO3);
    x = clean_in();
    x.cmp.hash_attr[1] = 1'b1;
    x.cmp.hash_major[1] = 1'b0;
    decide(x);
    expect_state(1, CH_ISOLATED, 0, 0);
    expect_mode(MODE_1OO2);
    bring_up();
    decide(with_fault(with_fault(clean_in(), 1, 7), 3, 2));
    expect_state(1, CH_ISOLATED, 0, 0);
    expect_state(3, CH_ISOLATED, 0, 0);
    expect_mode(MODE_1OO2);

    // disagreement and persistence
    bring_up();
    persist_limit = 8'd3;
    x = clean_in();
    x.cmp.demand_attr[2] = 1'b1;
    decide(x);
    expect_state(2, CH_SUSPECT, 0, 1);
    x = clean_in();
    x.cmp.input_attr[2] = 1'b1;
    decide(x);
    expect_state(2, CH_SUSPECT, 0, 2);
    decide(clean_in());
    expect_state(2, CH_SUSPECT, 0, 0);
    expect_mode(MODE_2OO4);
    for (int k = 1; k <= 3; k++) begin
      x = clean_in();
      x.cmp.analog_attr[2] = 1'b1;
      decide(x);
      if (k < 3) expect_state(2, CH_SUSPECT, 0, k);
    end
    expect_state(2, CH_ISOLATED, 0, 0);
    persist_limit = 8'd1;
    x = clean_in();
    x.cmp.demand_attr[0] = 1'b1;
    decide(x);
    expect_state(0, CH_ISOLATED, 0, 0);
    expect_mode(MODE_1OO2);
    persist_limit = 8'd3;

    // suspect leaves by resync or isolation only
    bring_up();
    x = clean_in();
    x.cmp.demand_attr[0] = 1'b1;
    x.cmp.demand_attr[1] = 1'b1;
    x.cmp.demand_attr[2] = 1'b1;
    decide(x);
    x = clean_in();
    x.cmd.resync[0] = 1'b1;
    x.cmd.resync[1] = 1'b1;
    x.cmd.isolate[1] = 1'b1;
    x.cmd.resync[2] = 1'b1;
    x.cmp.hash_attr[2] = 1'b1;
    x.cmd.resync[3] = 1'b1;
    decide(x);
    expect_state(0, CH_RESYNC, 0, 0);
    expect_state(1, CH_ISOLATED, 0, 0);
    expect_state(2, CH_ISOLATED, 0, 0);
    expect_state(3, CH_ACTIVE, 0, 0);
    expect_mode(MODE_1OO1);

    // degraded timer counts down and trips
    degraded_cycles = 32'd3;
    bring_up();
    decide(with_fault(with_fault(clean_in(), 0, 1), 1, 3));
    expect_mode(MODE_1OO2);
    decide(with_fault(clean_in(), 2, 4));
    expect_mode(MODE_1OO1);
    check(remaining_a === 32'd3 && !health_a.trip_degraded, "degraded timer not loaded");
    for (int k = 2; k >= 0; k--) begin
      decide(clean_in());
      check(remaining_a === k, $sformatf("degraded timer %0d, expected %0d", remaining_a, k));
      check(health_a.trip_degraded === (k == 0), "trip_degraded wrong");
    end
    decide(clean_in());
    check(remaining_a === 0 && health_a.trip_degraded, "expired timer does not hold");
    x = clean_in();
    x.cmd.isolate[3] = 1'b1;
    decide(x);
    expect_mode(MODE_NONE);
    check(remaining_a === 0 && !health_a.trip_degraded && health_a.trip_no_voter,
          "leaving 1oo1 does not clear the timer");

    // a zero timer trips at once
    degraded_cycles = 32'd0;
    bring_up();
    decide(with_fault(with_fault(with_fault(clean_in(), 0, 5), 1, 6), 2, 9));
    expect_mode(MODE_1OO1);
    check(health_a.trip_degraded === 1'b1, "zero timer does not trip at once");
    degraded_cycles = 32'd1000;

    // isolated, resync and probation back to active
    bring_up();
    auto_resync = 4'b0000;
    x = clean_in();
    x.cmd.isolate[3] = 1'b1;
    decide(x);
    expect_state(3, CH_ISOLATED, 0, 0);
    decide(with_fault(clean_in(), 3, 0));
    expect_state(3, CH_ISOLATED, 0, 0);
    x = clean_in();
    x.cmd.isolate[3] = 1'b1;
    x.cmd.resync[3] = 1'b1;
    decide(x);
    expect_state(3, CH_ISOLATED, 0, 0);
    x = clean_in();
    x.cmd.resync[3] = 1'b1;
    decide(x);
    expect_state(3, CH_RESYNC, 0, 0);
    x = clean_in();
    x.resync.committed = 1'b1;
    x.resync.chan = 2'd1;
    decide(x);
    expect_state(3, CH_RESYNC, 0, 0);
    x = clean_in();
    x.resync.committed = 1'b1;
    x.resync.chan = 2'd3;
    decide(x);
    expect_state(3, CH_PROBATION, 0, 0);
    expect_mode(MODE_2OO3);
    for (int k = 1; k < ProbationCycles; k++) begin
      decide(clean_in());
      expect_state(3, CH_PROBATION, k, 0);
      if (k == 7) begin
        x = clean_in();
        x.cmp.hash_major = 4'b0000;
        decide(x);
        expect_state(3, CH_PROBATION, k, 0);
      end
    end
    decide(clean_in());
    expect_state(3, CH_ACTIVE, 0, 0);
    expect_mode(MODE_2OO4);

    // probation failures, resync abort, auto resync
    x = clean_in();
    x.cmd.isolate = 4'b0110;
    decide(x);
    auto_resync = 4'b0100;
    x = clean_in();
    x.cmd.resync[1] = 1'b1;
    decide(x);
    expect_state(1, CH_RESYNC, 0, 0);
    expect_state(2, CH_RESYNC, 0, 0);
    auto_resync = 4'b0000;
    x = clean_in();
    x.resync.aborted = 1'b1;
    x.resync.chan = 2'd2;
    decide(x);
    expect_state(2, CH_ISOLATED, 0, 0);
    x = clean_in();
    x.resync.committed = 1'b1;
    x.resync.chan = 2'd1;
    decide(x);
    expect_state(1, CH_PROBATION, 0, 0);
    decide(clean_in());
    x = clean_in();
    x.cmp.demand_major[1] = 1'b0;
    decide(x);
    expect_state(1, CH_ISOLATED, 0, 0);
    x = clean_in();
    x.cmd.resync[1] = 1'b1;
    decide(x);
    x = clean_in();
    x.resync.committed = 1'b1;
    x.resync.chan = 2'd1;
    decide(x);
    decide(with_fault(clean_in(), 1, 7));
    expect_state(1, CH_ISOLATED, 0, 0);

    // software isolate from every voting and rejoining state
    x = clean_in();
    x.cmd.resync[1] = 1'b1;
    x.cmd.resync[2] = 1'b1;
    decide(x);
    x = clean_in();
    x.resync.committed = 1'b1;
    x.resync.chan = 2'd2;
    x.cmp.demand_attr[0] = 1'b1;
    decide(x);
    expect_state(0, CH_SUSPECT, 0, 1);
    expect_state(1, CH_RESYNC, 0, 0);
    expect_state(2, CH_PROBATION, 0, 0);
    x = clean_in();
    x.cmd.isolate = 4'b1111;
    decide(x);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ISOLATED, 0, 0);
    expect_mode(MODE_NONE);

    // a donor or pair fault turns a live commit into an abort
    bring_up();
    x = clean_in();
    x.cmd.isolate[3] = 1'b1;
    decide(x);
    x = clean_in();
    x.cmd.resync[3] = 1'b1;
    decide(x);
    expect_state(3, CH_RESYNC, 0, 0);
    x = clean_in();
    x.resync.running = 1'b1;
    x.resync.chan = 2'd3;
    x.resync.donor = 2'd0;
    decide(x);
    expect_state(3, CH_RESYNC, 0, 0);
    x.resync.committed = 1'b1;
    x.cmd.isolate[0]   = 1'b1;
    decide(x);
    expect_state(3, CH_ISOLATED, 0, 0);
    expect_state(0, CH_ISOLATED, 0, 0);
    x = clean_in();
    x.cmd.resync[3] = 1'b1;
    decide(x);
    x = clean_in();
    x.resync.running = 1'b1;
    x.resync.chan = 2'd3;
    x.resync.donor = 2'd1;
    x = with_fault(x, 2, 0);
    decide(x);
    expect_state(3, CH_ISOLATED, 0, 0);
    expect_mode(MODE_1OO1);
    x = clean_in();
    x.cmd.restart = 1'b1;
    x.tripped = 1'b1;
    decide(x);
    x = clean_in();
    x.cmd.isolate = 4'b1000;
    decide(x);

    // restart is refused unless tripped
    bring_up();
    x = clean_in();
    x.cmd.restart = 1'b1;
    x.cmd.isolate[0] = 1'b1;
    x.tripped = 1'b0;
    decide(x);
    expect_state(0, CH_ISOLATED, 0, 0);
    expect_mode(MODE_2OO3);
    x = clean_in();
    x.cmd.restart = 1'b1;
    x.cmd.isolate[1] = 1'b1;
    x.tripped = 1'b1;
    decide(x);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_PROBATION, 0, 0);
    expect_mode(MODE_NONE);
    repeat (ProbationCycles) decide(clean_in());
    expect_mode(MODE_2OO4);

    // restart while tripped with no voter
    x = clean_in();
    x.cmd.isolate = 4'b1111;
    decide(x);
    x = clean_in();
    x.cmd.restart = 1'b1;
    x.tripped = 1'b1;
    decide(x);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_PROBATION, 0, 0);

    // hash split lasts one decision
    bring_up();
    x = clean_in();
    x.cmp.hash_split = 1'b1;
    x.cmp.hash_major = 4'b0000;
    decide(x);
    check(health_a.trip_hash_split === 1'b1, "hash split not flagged");
    expect_mode(MODE_2OO4);
    decide(clean_in());
    check(health_a.trip_hash_split === 1'b0, "hash split not cleared at the next decision");

    // test port, including encodings that never occur in service
    st = state_of(model);
    st.state[0] = CH_INVALID;
    unused_code = 3'd7;
    st.state[1] = chan_state_e'(unused_code);
    test_decide(st, clean_in(), live_cfg());
    st = state_of(model);
    st.state[2] = CH_SUSPECT;
    st.persist[2] = 8'd255;
    x = clean_in();
    x.cmp.demand_attr[2] = 1'b1;
    test_decide(st, x, live_cfg());
    decide(clean_in());

    // static inputs from the test port, unlike the live ones
    st = state_of(model);
    st.state[1] = CH_SUSPECT;
    st.persist[1] = 8'd6;
    st.state[3] = CH_ISOLATED;
    x = clean_in();
    x.cmp.demand_attr[1] = 1'b1;
    test_cfg = '0;
    static_cfg.persist_limit = 8'd7;
    static_cfg.degraded_cycles = 32'd77;
    static_cfg.auto_resync = 4'b1000;
    test_decide(st, x, static_cfg);
    check(test_result.health.state[1] == CH_ISOLATED && test_result.health.state[3] == CH_RESYNC,
          "model ignores the test port's static inputs");

    // a test right after a decision with records keeps the live state
    decide(with_fault(with_fault(clean_in(), 1, 0), 2, 0));
    test_decide(random_state(), random_in(300), random_cfg());
    decide(clean_in());

    // patterns that start from the live state, whatever the other loaded fields hold
    for (int n = 0; n < 8; n++) begin
      st = random_state();
      st.state = '0;
      test_decide(st, random_in(300), random_cfg());
    end
    decide(clean_in());

    // probation at 16 beside a voter holds without a majority
    probation_hold_cases();

    // reset in the middle of a decision, then a decision on the first clock out of reset
    @(negedge clk);
    #1;
    in = with_fault(clean_in(), 0, 0);
    in.decide = 1'b1;
    @(negedge clk);
    #1;
    in.decide = 1'b0;
    #2;
    rst_n = 1'b0;
    #1;
    check(outputs_a() === reset_expect(), "reset in mid-decision leaves state behind");
    @(negedge clk);
    model = reset_expect();
    seen_events.delete();
    #2;
    rst_n = 1'b1;
    decide(clean_in(), 1'b1);
    expect_state(0, CH_PROBATION, 1, 0);
  endtask

  // test decisions from a state with a voter and probation channels at 16
  task automatic probation_hold_cases();
    health_in_t x;
    health_state_t st;
    chan_state_e [NumChan-1:0] states;
    logic [NumChan-1:0][4:0] probation;
    logic [NumChan-1:0] hash_major;
    chan_state_e [NumChan-1:0] states_out;
    logic [NumChan-1:0][4:0] probation_out;
    sys_mode_e mode_after;
    logic [31:0] remaining_after;

    auto_resync = '0;
    for (int variant = 0; variant < 6; variant++) begin
      for (int c = 0; c < NumChan; c++) begin
        states[c] = CH_PROBATION;
        probation[c] = 5'(ProbationCycles);
      end
      hash_major = '1;
      st = '0;
      st.degraded_remaining = 32'd5;
      mode_after = MODE_1OO1;
      remaining_after = 32'd4;
      case (variant)
        0: states[0] = CH_ACTIVE;
        1: begin
          states[1]  = CH_ACTIVE;
          hash_major = '0;
        end
        2: begin
          states[2] = CH_SUSPECT;
          states[0] = CH_ISOLATED;
          probation[0] = '0;
          st.degraded_remaining = 32'd9;
          remaining_after = 32'd8;
        end
        3: begin
          states[3] = CH_ACTIVE;
          states[1] = CH_ISOLATED;
          probation[1] = '0;
          hash_major = 4'b0011;
        end
        // two voters, only one of them in the majority group
        4: begin
          states[0] = CH_ACTIVE;
          states[1] = CH_ACTIVE;
          hash_major = 4'b1101;
          st.degraded_remaining = '0;
          mode_after = MODE_1OO2;
          remaining_after = '0;
        end
        default: begin
          states[2] = CH_ACTIVE;
          states[3] = CH_SUSPECT;
          hash_major = 4'b0100;
          st.degraded_remaining = '0;
          mode_after = MODE_1OO2;
          remaining_after = '0;
        end
      endcase
      st.state = states;
      st.probation = probation;
      x = clean_in();
      x.cmp.hash_major = hash_major;
      test_decide(st, x, live_cfg());

      states_out = test_result.health.state;
      probation_out = test_result.probation;
      for (int c = 0; c < NumChan; c++) begin
        if (states[c] == CH_PROBATION) begin
          check(states_out[c] == CH_PROBATION && probation_out[c] == 5'(ProbationCycles),
                $sformatf("variant %0d: model moves probation channel %0d", variant, c));
        end
      end
      check(
          test_result.health.mode == mode_after && test_result.remaining == remaining_after &&
                !test_result.health.startup,
          $sformatf(
          "variant %0d: model mode %0d, timer %0d",
          variant,
          test_result.health.mode,
          test_result.remaining
          ));
    end
  endtask

  // random decisions against the model
  function automatic health_in_t random_in(input int fault_rate);
    health_in_t x;
    logic [NumChan-1:0] hash_major;
    logic [NumChan-1:0] demand_major;
    logic [NumChan-1:0] hash_attr;
    logic [NumChan-1:0] demand_attr;
    logic [NumChan-1:0] input_attr;
    logic [NumChan-1:0] analog_attr;
    logic [NumChan-1:0] isolate;
    logic [NumChan-1:0] resync;
    x = clean_in();
    for (int c = 0; c < NumChan; c++) begin
      if ($urandom_range(0, 999) < fault_rate) x = with_fault(x, c, $urandom_range(0, 9));
      hash_major[c] = $urandom_range(0, 99) >= 4;
      demand_major[c] = $urandom_range(0, 99) >= 3;
      hash_attr[c] = $urandom_range(0, 999) < fault_rate / 3;
      demand_attr[c] = $urandom_range(0, 999) < fault_rate / 2;
      input_attr[c] = $urandom_range(0, 999) < fault_rate / 3;
      analog_attr[c] = $urandom_range(0, 999) < fault_rate / 3;
      isolate[c] = $urandom_range(0, 99) < 2;
      resync[c] = $urandom_range(0, 99) < 10;
    end
    // the majority bits of a failed frame must be ignored, so they are sometimes left set
    if ($urandom_range(0, 3) == 0) x.cmp.hash_major = hash_major;
    else x.cmp.hash_major = x.cmp.hash_major & hash_major;
    x.cmp.demand_major = x.cmp.demand_major & demand_major;
    x.cmp.hash_attr = hash_attr;
    x.cmp.demand_attr = demand_attr;
    x.cmp.input_attr = input_attr;
    x.cmp.analog_attr = analog_attr;
    x.cmd.isolate = isolate;
    x.cmd.resync = resync;
    if ($urandom_range(0, 99) < 2) x.cmp.hash_split = 1'b1;
    if ($urandom_range(0, 99) < 3) x.cmd.restart = 1'b1;
    x.tripped = $urandom_range(0, 99) < 30;
    if ($urandom_range(0, 99) < 40) begin
      x.resync.chan = 2'($urandom_range(0, NumChan - 1));
      x.resync.committed = $urandom_range(0, 99) < 75;
      x.resync.aborted = $urandom_range(0, 99) < 25;
      x.resync.running = $urandom_range(0, 99) < 70;
      x.resync.donor = 2'($urandom_range(0, NumChan - 1));
    end
    return x;
  endfunction

  // Jobs of back-to-back test decisions as the self-test unit applies them, stopped after every
  // number of steps, with an exchange pair after no step, after every step and after random
  // steps. Each job starts from a different live state and must end with it restored.
  task automatic stop_everywhere();
    health_state_t rows[JobSteps];
    health_state_t row;
    chan_state_e [NumChan-1:0] all_invalid;
    health_in_t inputs[JobSteps];
    health_cfg_t cfgs[JobSteps];
    saved_t saved;
    bit pair_after;

    for (int chan = 0; chan < NumChan; chan++) all_invalid[chan] = CH_INVALID;
    bring_up();
    for (int stop = 1; stop <= JobSteps; stop++) begin
      for (int pattern = 0; pattern < 3; pattern++) begin
        for (int n = 0; n < JobSteps; n++) begin
          row = random_state();
          if (n % 2 == 1) row.state = all_invalid;
          rows[n] = row;
          inputs[n] = random_in(300);
          cfgs[n] = random_cfg();
        end
        decide(random_in(40));
        @(negedge clk);
        #1;
        saved = saved_a();
        exchange($sformatf("job of %0d steps, opening", stop));
        for (int step = 0; step < stop; step++) begin
          for (int clock = 0; clock < StepClocks; clock++) begin
            test_state = rows[step];
            test_cfg = cfgs[step];
            test_in = inputs[step];
            test_in.decide = clock == 0;
            @(negedge clk);
            #1;
          end
          test_state = '0;
          test_cfg = '0;
          test_in = '0;
          pair_after = (pattern == 1) || (pattern == 2 && $urandom_range(0, 1) == 1);
          if (pair_after) begin
            exchange_pair(saved, $sformatf("job of %0d steps, pair after step %0d", stop, step));
          end
        end
        check_restore(saved, $sformatf("job of %0d steps, pairs %0d", stop, pattern));
        stop_offsets++;
        repeat (4) @(negedge clk);
        check(outputs_a() === model, $sformatf("outputs moved after the job of %0d steps", stop));
        seen_events.delete();
        expected_events.delete();
      end
    end
  endtask

  function automatic health_state_t random_state();
    health_state_t st;
    chan_state_e [NumChan-1:0] states;
    logic [NumChan-1:0][7:0] persist;
    logic [NumChan-1:0][4:0] probation;
    for (int c = 0; c < NumChan; c++) begin
      states[c] = chan_state_e'($urandom_range(0, 7));
      persist[c] = 8'($urandom_range(0, 255));
      probation[c] = 5'($urandom_range(0, 31));
    end
    st = '0;
    st.state = states;
    st.persist = persist;
    st.probation = probation;
    st.degraded_remaining = ($urandom_range(0, 3) == 0) ? 32'd0 : $urandom;
    st.pending = HealthEvents'($urandom_range(0, (1 << HealthEvents) - 1));
    st.drops = ($urandom_range(0, 3) == 0) ? 8'($urandom_range(248, 255)) : 8'($urandom_range(0, 255));
    return st;
  endfunction

  task automatic random_phase();
    health_state_t st;
    int fault_rate;
    int persist_choices [6];
    int degraded_choices[5];

    persist_choices = '{0, 1, 2, 3, 5, 255};
    degraded_choices = '{0, 1, 2, 5, 40};
    fault_rate = 20;
    for (int n = 0; n < RandomDecisions; n++) begin
      if (n % 200 == 0) fault_rate = $urandom_range(5, 120);
      if (n % 50 == 0) begin
        persist_limit = 8'(persist_choices[$urandom_range(0, 5)]);
        degraded_cycles = degraded_choices[$urandom_range(0, 4)];
        auto_resync = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'b0000;
      end
      if (n % 700 == 699) apply_reset($urandom_range(1, 4));
      if ($urandom_range(0, 99) < 4) begin
        st = random_state();
        if ($urandom_range(0, 3) == 0) st.state = '0;
        test_decide(st, random_in(300), random_cfg());
      end
      decide(random_in(fault_rate));
      repeat ($urandom_range(0, 5)) @(negedge clk);
    end
  endtask

  // a result as a primary would send it, with every live invariant kept
  function automatic expect_t random_result();
    expect_t value;
    chan_state_e [NumChan-1:0] states;
    logic [NumChan-1:0] voting;
    logic [NumChan-1:0][4:0] probation;
    logic [NumChan-1:0][7:0] persist;
    int voters;
    value = '0;
    voters = 0;
    voting = '0;
    probation = '0;
    persist = '0;
    // Icarus Verilog takes no variable index into a struct member, so the fields go whole
    for (int c = 0; c < NumChan; c++) begin
      states[c] = chan_state_e'($urandom_range(1, 5));
      voting[c] = votes(states[c]);
      if (votes(states[c])) voters++;
      if (states[c] == CH_PROBATION) probation[c] = 5'($urandom_range(0, ProbationCycles));
      if (states[c] == CH_SUSPECT) persist[c] = 8'($urandom_range(1, 255));
    end
    value.health.state = states;
    value.health.voting = voting;
    value.probation = probation;
    value.persist = persist;
    value.health.mode = mode_of(voters);
    value.health.startup = voters == 0;
    value.health.trip_no_voter = voters == 0;
    if (voters == 1) value.remaining = ($urandom_range(0, 3) == 0) ? 32'd0 : $urandom;
    value.health.trip_degraded = (voters == 1) && (value.remaining == '0);
    value.health.trip_hash_split = $urandom_range(0, 3) == 0;
    return value;
  endfunction

  // Drive a live load on the next clock, with a decide strobe if x has one. The load must show
  // on next_o in both copies on its own clock and in the live registers on the next, copy B
  // complemented.
  task automatic live_load(input expect_t loaded, input health_in_t x, input string what);
    @(negedge clk);
    #1;
    in = x;
    in.load = 1'b1;
    in.load_result = loaded;
    #1;
    check(next_a.result === loaded && next_a.commit === 1'b1 && next_a.exchange === 1'b0,
          $sformatf("%s: next state %h, expected %h", what, next_a.result, loaded));
    @(negedge clk);
    #1;
    in = '0;
    check(outputs_a() === loaded, $sformatf("%s: outputs %h, expected %h", what, outputs_a(),
                                            loaded));
    check(u_health_a.live_q === loaded && u_health_b.live_q === ~loaded, $sformatf(
          "%s: stored live registers %h and %h", what, u_health_a.live_q, u_health_b.live_q));
    live_loads++;
  endtask

  // Loads alone, with a decide strobe, on the commit clock of a decision and between its
  // strobe and its commit, each followed by a decision from the live state.
  task automatic load_cases();
    expect_t loaded;
    expect_t next;
    health_in_t x;

    bring_up();

    // alone, then a decision from the loaded state; the load writes no record
    for (int n = 0; n < LoadRounds; n++) begin
      loaded = random_result();
      live_load(loaded, '0, $sformatf("load %0d alone", n));
      model = loaded;
      repeat (EventWindow) @(negedge clk);
      compare_events();
      decide(random_in(40));
    end

    // with a decide strobe, the decision starts from the loaded state
    for (int n = 0; n < LoadRounds; n++) begin
      loaded = random_result();
      x = random_in(60);
      x.decide = 1'b1;
      model_decide(state_of(loaded), x, live_cfg(), 1'b1, next);
      live_load(loaded, x, $sformatf("load %0d with a decide strobe", n));
      @(negedge clk);
      #1;
      check(u_health_a.commit === 1'b1 && outputs_a() === loaded, $sformatf(
            "load %0d with a decide strobe: not held until the commit", n));
      @(negedge clk);
      #1;
      check(done_a === 1'b1 && outputs_a() === next, $sformatf(
            "load %0d with a decide strobe: outputs %h, expected %h", n, outputs_a(), next));
      model = next;
      decisions++;
      repeat (EventWindow) @(negedge clk);
      compare_events();
    end

    // on the commit clock the load wins, and the records of the decision still go out
    for (int n = 0; n < LoadRounds; n++) begin
      loaded = random_result();
      x = random_in(60);
      model_decide(state_of(model), x, live_cfg(), 1'b1, next);
      @(negedge clk);
      #1;
      in = x;
      in.decide = 1'b1;
      @(negedge clk);
      #1;
      in = '0;
      check(u_health_a.commit === 1'b0, "commit a clock early");
      live_load(loaded, '0, $sformatf("load %0d on a commit", n));
      check(done_a === 1'b1, $sformatf("load %0d on a commit: not on the commit clock", n));
      model = loaded;
      decisions++;
      repeat (EventWindow) @(negedge clk);
      compare_events();
      decide(random_in(40));
    end

    // between the strobe and the commit, the decision commits over the load
    for (int n = 0; n < LoadRounds / 4; n++) begin
      loaded = random_result();
      x = random_in(60);
      model_decide(state_of(model), x, live_cfg(), 1'b1, next);
      @(negedge clk);
      #1;
      in = x;
      in.decide = 1'b1;
      live_load(loaded, '0, $sformatf("load %0d before a commit", n));
      @(negedge clk);
      #1;
      check(done_a === 1'b1 && outputs_a() === next, $sformatf(
            "load %0d before a commit: outputs %h, expected %h", n, outputs_a(), next));
      model = next;
      decisions++;
      repeat (EventWindow) @(negedge clk);
      compare_events();
    end

    // through the test port while a self-test runs, restored at its end
    for (int n = 0; n < LoadRounds; n++) begin
      health_state_t st;
      st = random_state();
      if (n % 2 == 0) st.state = '0;
      test_decide(st, random_in(300), random_cfg(), 1'b1, random_result());
      decide(random_in(40));
    end
  endtask

  initial begin
    seed = Seed;
    if ($value$plusargs("seed=%d", plus_seed)) seed = seed + plus_seed;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    clocks = 0;
    decisions = 0;
    test_decisions = 0;
    live_start_tests = 0;
    restores = 0;
    pairs = 0;
    stop_offsets = 0;
    live_loads = 0;
    test_loads = 0;
    test_history = '0;
    events_seen = 0;
    for (int r = 0; r < NumRules; r++) rule_hits[r] = 0;
    rst_n = 1'b0;
    in = '0;
    test_en = 1'b0;
    test_xchg = 1'b0;
    test_in = '0;
    test_cfg = '0;
    test_state = '0;
    persist_limit = 8'd3;
    degraded_cycles = 32'd1000;
    auto_resync = '0;
    model = reset_expect();
    outputs_last = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(outputs_a() === reset_expect(), "reset state wrong");

    directed();
    stop_everywhere();
    random_phase();
    load_cases();

    for (int r = 0; r < NumRules; r++) begin
      if (rule_hits[r] == 0) fail($sformatf("rule %0d never exercised", r));
    end
    check(live_start_tests >= 8, "no test decision started from the live state");
    check(stop_offsets == 3 * JobSteps, "a job length was not tried");
    check(pairs > 0, "no exchange pair was run");
    check(live_loads == 3 * LoadRounds + LoadRounds / 4, "a live load case was skipped");
    check(test_loads == LoadRounds, "a test load was skipped");
    $display("decisions %0d, test decisions %0d, restores %0d, pairs %0d, events %0d, checks %0d, errors %0d",
             decisions, test_decisions, restores, pairs, events_seen, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
