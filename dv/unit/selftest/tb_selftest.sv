module tb_selftest;
  import ery_pkg::*;

  localparam int unsigned StepClocks = 3;
  localparam int unsigned PairClocks = 3;
  localparam int unsigned VoterDrainClocks = 4;
  localparam int unsigned HealthDrainClocks = 2;
  localparam int unsigned VoterStepBudget = 8;
  localparam int unsigned HealthStepBudget = 10;
  localparam int unsigned HealthTail = 1;
  localparam int unsigned WatchdogClocks = 200_000;

  // health test port on one clock of a job
  typedef enum int {
    PORT_STEP,
    PORT_DECIDE,
    PORT_EXCHANGE,
    PORT_HOLD
  } port_clock_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // stimulus
  logic start = 1'b0;
  job_entry_t entry = '0;
  logic [11:0] budget_left = '0;
  health_in_t live_health_in = '0;
  vote_in_t live_vote_in = '0;

  // results
  logic done;
  job_result_e result;
  logic [1:0] chan;
  logic voter_test_en;
  vote_in_t voter_test_in;
  logic voter_busy;
  logic health_test_en;
  health_in_t health_test_in;
  health_cfg_t health_test_cfg;
  health_state_t health_test_state;
  logic health_test_xchg;
  logic health_busy;
  logic test_port_fault;
  logic mismatch;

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
  health_next_t next_a;
  health_next_t next_b;
  logic vote_a_valid;
  logic vote_b_valid;
  vote_out_t vote_a;
  vote_out_t vote_b;

  ery_selftest dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .start_i            (start),
      .entry_i            (entry),
      .budget_left_i      (budget_left),
      .mismatch_i         (mismatch),
      .done_o             (done),
      .result_o           (result),
      .chan_o             (chan),
      .voter_test_en_o    (voter_test_en),
      .voter_test_in_o    (voter_test_in),
      .voter_busy_o       (voter_busy),
      .health_test_en_o   (health_test_en),
      .health_test_in_o   (health_test_in),
      .health_test_cfg_o  (health_test_cfg),
      .health_test_state_o(health_test_state),
      .health_test_xchg_o (health_test_xchg),
      .health_busy_o      (health_busy),
      .test_port_fault_o  (test_port_fault)
  );

  // both copies as the top level wires them
  ery_health #(
      .Complement(1'b0)
  ) u_health_a (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .in_i                (live_health_in),
      .persist_limit_i     (8'd3),
      .degraded_cycles_i   (32'd1000),
      .auto_resync_i       ('0),
      .test_en_i           (health_test_en),
      .test_in_i           (health_test_in),
      .test_cfg_i          (health_test_cfg),
      .test_state_i        (health_test_state),
      .test_xchg_i         (health_test_xchg),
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
      .in_i                (live_health_in),
      .persist_limit_i     (8'd3),
      .degraded_cycles_i   (32'd1000),
      .auto_resync_i       ('0),
      .test_en_i           (health_test_en),
      .test_in_i           (health_test_in),
      .test_cfg_i          (health_test_cfg),
      .test_state_i        (health_test_state),
      .test_xchg_i         (health_test_xchg),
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

  ery_voter #(
      .Complement(1'b0)
  ) u_voter_a (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .in_i     (live_vote_in),
      .test_en_i(voter_test_en),
      .test_in_i(voter_test_in),
      .valid_o  (vote_a_valid),
      .out_o    (vote_a)
  );

  ery_voter #(
      .Complement(1'b1)
  ) u_voter_b (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .in_i     (live_vote_in),
      .test_en_i(voter_test_en),
      .test_in_i(voter_test_in),
      .valid_o  (vote_b_valid),
      .out_o    (vote_b)
  );

  ery_dup_cmp u_cmp (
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
      .vote_a_valid_i        (vote_a_valid),
      .vote_a_i              (vote_a),
      .vote_b_valid_i        (vote_b_valid),
      .vote_b_i              (vote_b),
      .mismatch_o            (mismatch)
  );

  // pattern rows by index, read from the table as data
  logic [7:0] ref_index;
  logic [7:0] ref_last;
  vote_in_t ref_vote;
  health_in_t ref_health_in;
  health_cfg_t ref_health_cfg;
  health_state_t ref_health_state;
  logic ref_health_xchg;
  bit row_pair[256];
  bit row_load[256];

  ery_selftest_table u_ref_table (
      .index_i       (ref_index),
      .last_o        (ref_last),
      .vote_o        (ref_vote),
      .health_in_o   (ref_health_in),
      .health_cfg_o  (ref_health_cfg),
      .health_state_o(ref_health_state),
      .health_xchg_o (ref_health_xchg)
  );

  int errors = 0;
  longint unsigned cycles = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycles, msg);
  endtask

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  always @(posedge clk) cycles <= cycles + 1;

  // ------------------------------------------------------------------------------------------
  // monitor: what the job drove and saw

  logic in_job = 1'b0;
  logic probing = 1'b0;
  int job_clocks;
  int voter_clocks;
  int health_clocks;
  int step_clocks;
  int decides;
  int dones;
  int mismatch_clocks;
  int loads;
  bit load_check = 1'b0;
  bit job_faulty = 1'b0;
  health_result_t load_value;
  health_in_t seen_in;
  health_in_t want_in;
  int busy_after;
  logic [7:0] expect_first;
  int expect_size;
  // Health test port clocks of the job, as port_clock_e values, and those that the job
  // should show. Both queues are static, because Icarus Verilog fails on the size of a queue
  // that is local to a task.
  int port_trace[$];
  int expected_trace[$];
  logic pattern_idle;

  assign pattern_idle = (health_test_in === '0) && (health_test_cfg === '0) &&
      (health_test_state === '0);

  // A clock without an exchange or a pattern after the first exchange of a pair is its held
  // clock. Any other clock without an exchange is a step clock and is checked as one.
  function automatic bit after_pair_exchange();
    int size;
    size = port_trace.size();
    if (size < 2) return 1'b0;
    return (port_trace[size-1] == int'(PORT_EXCHANGE)) && (port_trace[size-2] == int'(PORT_STEP));
  endfunction

  // the row of step k is (first + k) modulo the table size
  always @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        in_job <= 1'b1;
        job_clocks <= 0;
        voter_clocks <= 0;
        health_clocks <= 0;
        step_clocks <= 0;
        port_trace.delete();
        decides <= 0;
        dones <= 0;
        mismatch_clocks <= 0;
        loads <= 0;
      end else if (in_job) begin
        job_clocks <= job_clocks + 1;
        if (voter_test_en) begin
          voter_clocks <= voter_clocks + 1;
          ref_index = 8'((int'(expect_first) + voter_clocks / StepClocks) % expect_size);
          #0;
          if (voter_test_in !== ref_vote) begin
            fail($sformatf(
                 "voter pattern of step %0d is not row %0d", voter_clocks / StepClocks, ref_index));
          end
        end
        if (health_test_en) begin
          health_clocks <= health_clocks + 1;
          if (health_test_xchg) begin
            port_trace.push_back(int'(PORT_EXCHANGE));
            if ((health_test_in !== '0) || (health_test_cfg !== '0) || (health_test_state !== '0))
            begin
              fail("health pattern on an exchange clock");
            end
          end else if (after_pair_exchange() && pattern_idle) begin
            port_trace.push_back(int'(PORT_HOLD));
          end else begin
            step_clocks <= step_clocks + 1;
            port_trace.push_back(int'(health_test_in.decide ? PORT_DECIDE : PORT_STEP));
            ref_index = 8'((int'(expect_first) + step_clocks / StepClocks) % expect_size);
            #0;
            // the strobes are checked apart, since they come on the first clock of a step only
            seen_in = health_test_in;
            want_in = ref_health_in;
            seen_in.decide = 1'b0;
            seen_in.load = 1'b0;
            want_in.decide = 1'b0;
            want_in.load = 1'b0;
            if ((health_test_state !== ref_health_state) || (health_test_cfg !== ref_health_cfg) ||
                (seen_in !== want_in)) begin
              fail($sformatf(
                   "health pattern of step %0d is not row %0d", step_clocks / StepClocks, ref_index
                   ));
            end
            if (health_test_in.load !== (health_test_in.decide && ref_health_in.load)) begin
              fail($sformatf("load of step %0d is not that of row %0d on its decide clock",
                             step_clocks / StepClocks, ref_index));
            end
          end
        end
        if (health_test_in.decide) decides <= decides + 1;
        if (health_test_in.load) loads <= loads + 1;
        if (mismatch) mismatch_clocks <= mismatch_clocks + 1;
        if (done) begin
          dones  <= dones + 1;
          in_job <= 1'b0;
        end
      end else begin
        if ((voter_test_en || health_test_en) && !probing) fail("test port enabled outside a job");
        if (health_test_xchg && !probing) fail("exchange outside a job");
        if (done) fail("done outside a job");
      end
      // the copies OR the patterns into their live inputs
      if (!probing) begin
        if (!voter_test_en && (voter_test_in !== '0)) fail("voter pattern outside a test");
        if (!health_test_en && ((health_test_in !== '0) || (health_test_cfg !== '0) ||
                                (health_test_state !== '0) || (health_test_xchg !== 1'b0))) begin
          fail("health pattern outside a test");
        end
        if (test_port_fault !== 1'b0) fail("test port check tripped");
      end
    end
  end

  // A load of a row must be in the live registers of both copies on the next clock, copy B
  // complemented. This edge still sees the registers that the load edge wrote.
  always @(posedge clk) begin
    if (rst_n && !probing) begin
      if (load_check && u_health_a.live_q !== load_value) begin
        fail($sformatf("copy A live registers %h after a load of %h", u_health_a.live_q,
                       load_value));
      end
      if (load_check && !job_faulty && u_health_b.live_q !== ~load_value) begin
        fail("copy B live registers are not the complement of the load");
      end
    end
    load_check <= health_test_in.load;
    load_value <= health_test_in.load_result;
  end

  // ------------------------------------------------------------------------------------------
  // stimulus

  task automatic clock(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      if (budget_left != '0) budget_left = budget_left - 1'b1;
    end
  endtask

  // one live decision, every channel with a good frame that matches the majority
  task automatic live_decide();
    logic [NumChan-1:0][RxStatusWidth-1:0] rx_status;
    live_health_in = '0;
    live_health_in.decide = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      rx_status[c] = RxStatusWidth'(1) << (RxStatusWidth - 1);
    end
    live_health_in.rx_status = rx_status;
    live_health_in.cmp.hash_major = '1;
    live_health_in.cmp.demand_major = '1;
    clock();
    live_health_in = '0;
    clock(20);
  endtask

  typedef struct packed {
    health_out_t             health;
    logic [NumChan-1:0][4:0] probation;
    logic [NumChan-1:0][7:0] persist;
    logic [31:0]             remaining;
  } live_view_t;

  function automatic live_view_t live_view();
    return '{health_a, probation_a, persist_a, remaining_a};
  endfunction

  // live result and record registers of both copies as stored
  typedef struct packed {
    logic [$bits(u_health_a.live_q)-1:0]   live_a;
    logic [$bits(u_health_a.events_q)-1:0] events_a;
    logic [$bits(u_health_b.live_q)-1:0]   live_b;
    logic [$bits(u_health_b.events_q)-1:0] events_b;
  } saved_t;

  function automatic saved_t saved_view();
    return {u_health_a.live_q, u_health_a.events_q, u_health_b.live_q, u_health_b.events_q};
  endfunction

  job_result_e last_result;

  // string tolower() is missing in Icarus
  function automatic string lower_case(string text);
    string lowered;
    lowered = text;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] >= "A" && text[i] <= "Z") lowered[i] = text[i] + 8'd32;
    end
    return lowered;
  endfunction

  function automatic string port_clock_name(int value);
    port_clock_e port_clock;
    port_clock = port_clock_e'(value);
    return port_clock.name();
  endfunction

  // clocks of one step of a health job, with the exchange pair that its row may ask for
  function automatic int step_length(int first, int step);
    return StepClocks + (row_pair[(first + step) % expect_size] ? PairClocks : 0);
  endfunction

  // Steps of a job within its budget. A step starts only while the clock before it has a step
  // budget left, and in a health job the first of these clocks is the opening exchange.
  function automatic int fitting_steps(logic [1:0] target, int first, int requested, int budget);
    int used;
    int steps;
    if (target == '0) return 0;
    if (!target[1]) begin
      steps = (budget >= VoterStepBudget) ? (budget - VoterStepBudget) / StepClocks + 1 : 0;
      return (steps < requested) ? steps : requested;
    end
    if (budget < HealthStepBudget + 1) return 0;
    used = 1;
    steps = 0;
    while (steps < requested && budget - used >= HealthStepBudget) begin
      used += step_length(first, steps);
      steps++;
    end
    return steps;
  endfunction

  // the smallest budget of a health job that runs its first count rows
  function automatic int health_budget(int first, int count);
    int used;
    used = 1;
    for (int step = 0; step + 1 < count; step++) used += step_length(first, step);
    return used + HealthStepBudget;
  endfunction

  // Runs one job and checks it against the rules of the job: the steps that fit the budget,
  // the health test port clock by clock (an opening exchange, three clocks a step, an exchange
  // pair with its held clock after each step whose row asks for one, a closing exchange), the
  // drain and done. Both health copies must end with their live registers as they were, and
  // copy A must show its live state whenever the health consumers read it directly. Every
  // message names the job.
  task automatic run_job(string name, logic [1:0] target, logic [7:0] first, logic [7:0] count,
                         int budget, bit faulty);
    int requested;
    int steps;
    int pair_steps;
    int load_steps;
    int used;
    job_result_e expected;
    int latency;
    int busy_clocks;
    live_view_t held;
    saved_t saved;
    saved_t restored;

    requested = (count == 0) ? expect_size : int'(count);
    steps = fitting_steps(target, int'(first), requested, budget);
    if (target == '0 || faulty) expected = JR_FAIL;
    else if (steps < requested) expected = JR_OVERRUN;
    else expected = JR_PASS;

    expected_trace.delete();
    job_faulty = faulty;
    pair_steps = 0;
    load_steps = 0;
    used = 0;
    if (target[1] && steps > 0) begin
      expected_trace.push_back(int'(PORT_EXCHANGE));
      for (int step = 0; step < steps; step++) begin
        expected_trace.push_back(int'(PORT_DECIDE));
        if (row_load[(int'(first) + step) % expect_size]) load_steps++;
        expected_trace.push_back(int'(PORT_STEP));
        expected_trace.push_back(int'(PORT_STEP));
        if (row_pair[(int'(first) + step) % expect_size]) begin
          expected_trace.push_back(int'(PORT_EXCHANGE));
          expected_trace.push_back(int'(PORT_HOLD));
          expected_trace.push_back(int'(PORT_EXCHANGE));
          pair_steps++;
        end
      end
      expected_trace.push_back(int'(PORT_EXCHANGE));
    end
    if (steps == 0) latency = 1;
    else if (target[1]) latency = expected_trace.size() + HealthDrainClocks;
    else latency = StepClocks * steps + VoterDrainClocks;

    held = live_view();
    saved = saved_view();
    busy_clocks = 0;
    expect_first = first;
    entry = '0;
    entry.jtype = JOB_SELFTEST;
    entry.target = {6'd0, target};
    entry.param = {count, first};
    entry.budget = 12'(budget);
    budget_left = 12'(budget);
    start = 1'b1;
    clock();
    start = 1'b0;
    while ((in_job || health_busy) && job_clocks < 4096) begin
      if (health_busy) busy_clocks++;
      else if (live_view() != held) fail($sformatf("%s: test state on the live outputs", name));
      clock();
    end
    clock(4);

    if (dones != 1) fail($sformatf("%s: %0d done pulses", name, dones));
    if (job_clocks != latency) begin
      fail($sformatf("%s: done after %0d clocks, expected %0d", name, job_clocks, latency));
    end
    if (job_clocks + 1 > budget) fail($sformatf("%s: budget of %0d exceeded", name, budget));
    if (voter_clocks != (target[0] ? StepClocks * steps : 0)) begin
      fail($sformatf("%s: voter tested for %0d clocks", name, voter_clocks));
    end
    if (health_clocks != expected_trace.size()) begin
      fail($sformatf("%s: health managers tested for %0d clocks, expected %0d", name,
                     health_clocks, expected_trace.size()));
    end
    for (int k = 0; k < expected_trace.size() && k < port_trace.size(); k++) begin
      if (port_trace[k] != expected_trace[k]) begin
        fail($sformatf("%s: health test port clock %0d is %s, expected %s", name, k,
                       port_clock_name(port_trace[k]), port_clock_name(expected_trace[k])));
        break;
      end
    end
    if (decides != (target[1] ? steps : 0)) fail($sformatf("%s: %0d decisions", name, decides));
    if (loads != load_steps) begin
      fail($sformatf("%s: %0d loads, expected %0d", name, loads, load_steps));
    end
    if (!faulty && mismatch_clocks != 0) begin
      fail($sformatf("%s: copies differed on %0d clocks", name, mismatch_clocks));
    end
    if (faulty && mismatch_clocks == 0) fail($sformatf("%s: fault not seen", name));
    if (last_result != expected) begin
      fail($sformatf("%s: result %s, expected %s", name, last_result.name(), expected.name()));
    end
    if (chan != '0) fail($sformatf("%s: channel %0d", name, chan));
    if (live_view() != held) fail($sformatf("%s: live health state changed", name));
    restored = saved_view();
    if (!faulty && restored.live_a != saved.live_a) begin
      fail($sformatf("%s: live result of copy A not restored, %h, was %h", name, restored.live_a,
                     saved.live_a));
    end
    if (!faulty && restored.events_a != saved.events_a) begin
      fail($sformatf("%s: records of copy A not restored", name));
    end
    if (!faulty && restored.live_b != saved.live_b) begin
      fail($sformatf("%s: live result of copy B not restored, %h, was %h", name, restored.live_b,
                     saved.live_b));
    end
    if (!faulty && restored.events_b != saved.events_b) begin
      fail($sformatf("%s: records of copy B not restored", name));
    end
    if (busy_clocks != (target[1] && steps > 0 ? expected_trace.size() + HealthTail : 0)) begin
      fail($sformatf("%s: health consumers held for %0d clocks", name, busy_clocks));
    end
    if (vote_a_valid || voter_busy || health_busy) begin
      fail($sformatf("%s: not back to live outputs", name));
    end
    $display("%s: %0d steps, %0d exchange pairs, %0d loads, %s after %0d clocks", name, steps,
             pair_steps, load_steps, lower_case(last_result.name()), job_clocks);
  endtask

  // A stuck test port net is forced for two clocks around these tasks, with the design's own
  // test port assertions off meanwhile.
  task automatic probe_begin(string name);
    if (test_port_fault !== 1'b0) fail($sformatf("%s: trip request before the fault", name));
`ifndef __ICARUS__
    $assertoff(0);
`endif
    probing = 1'b1;
  endtask

  // the trip request comes on the clock after the fault and stays while it lasts
  task automatic probe_check(string name);
    clock();
    if (test_port_fault !== 1'b1) fail($sformatf("%s: no trip request", name));
    clock();
    if (test_port_fault !== 1'b1) fail($sformatf("%s: trip request not held", name));
  endtask

  task automatic probe_end(string name);
    clock();
    if (test_port_fault !== 1'b0) fail($sformatf("%s: trip request after release", name));
    // a forced enable may leave a pattern's result in the copies for a few clocks
    clock(4);
    probing = 1'b0;
`ifndef __ICARUS__
    $asserton(0);
`endif
    $display("%s: trip request seen", name);
  endtask

  always @(posedge clk) if (done) last_result <= result;

  task automatic reset_copies();
    rst_n = 1'b0;
    clock(2);
    rst_n = 1'b1;
    clock(2);
  endtask

  initial begin
    // exchange pairs of the rows, read from the table as data
    for (int row = 0; row < 256; row++) begin
      ref_index = 8'(row);
      #1;
      row_pair[row] = ref_health_xchg;
      row_load[row] = ref_health_in.load;
    end
    clock(3);
    rst_n = 1'b1;
    ref_index = '0;
    #0;
    expect_size = int'(ref_last) + 1;
    clock(3);

    live_decide();
    live_decide();
    if (health_a.state[0] != CH_PROBATION || probation_a[0] != 5'd2) begin
      fail("live decisions did not count probation");
    end

    // fault-free copies
    run_job("both, whole table", 2'b11, 8'd0, 8'd0, 4000, 1'b0);
    run_job("voters, whole table", 2'b01, 8'd0, 8'd0, 4000, 1'b0);
    run_job("health, whole table", 2'b10, 8'd0, 8'd0, 4000, 1'b0);
    run_job("both, wrapping", 2'b11, 8'(expect_size - 2), 8'd5, 100, 1'b0);
    run_job("both, first past the end", 2'b11, 8'd200, 8'd3, 100, 1'b0);
    run_job("budget for one step", 2'b11, 8'd0, 8'd4, health_budget(0, 1), 1'b0);
    run_job("budget one short of two steps", 2'b11, 8'd0, 8'd4, health_budget(0, 2) - 1, 1'b0);
    run_job("budget for two steps", 2'b11, 8'd0, 8'd4, health_budget(0, 2), 1'b0);
    run_job("voter budget for one step", 2'b01, 8'd0, 8'd4, VoterStepBudget, 1'b0);
    run_job("voter budget one short of two steps", 2'b01, 8'd0, 8'd4, VoterStepBudget + 2, 1'b0);
    run_job("budget exact", 2'b01, 8'd3, 8'd20, VoterStepBudget + 3 * 19, 1'b0);
    run_job("health budget exact", 2'b10, 8'd3, 8'd20, health_budget(3, 20), 1'b0);
    run_job("health budget one short", 2'b10, 8'd3, 8'd20, health_budget(3, 20) - 1, 1'b0);
    run_job("budget short of the whole table", 2'b10, 8'd0, 8'd0, 100, 1'b0);
    run_job("no step fits", 2'b11, 8'd0, 8'd4, health_budget(0, 1) - 1, 1'b0);
    run_job("no voter step fits", 2'b01, 8'd0, 8'd4, VoterStepBudget - 1, 1'b0);

    // budgets ending at every offset inside the steps and pairs, each job from the live state
    // that the one before left, which a live decision moves on
    for (int budget = HealthStepBudget;
         budget < HealthStepBudget + 6 * (StepClocks + PairClocks); budget++) begin
      run_job($sformatf("health stopped by a budget of %0d", budget), 2'b10, 8'(budget), 8'd0,
              budget, 1'b0);
      if (budget % 4 == 0) live_decide();
    end
    run_job("no target", 2'b00, 8'd0, 8'd4, 100, 1'b0);

    live_decide();
    run_job("after a live decision", 2'b11, 8'd0, 8'd0, 4000, 1'b0);

    // Jobs from a live state in which bank bit probation[0][0] of copy A is 0 and from one in
    // which it is 1. The bank holds that state through each job, and every job must restore
    // both copies exactly.
    reset_copies();
    live_decide();
    live_decide();
    if (probation_a[0][0] !== 1'b0) fail("live state for bank bit 0 not reached");
    run_job("live bank bit 0, whole table", 2'b11, 8'd0, 8'd0, 4000, 1'b0);
    run_job("live bank bit 0, stopped", 2'b10, 8'd17, 8'd0, 60, 1'b0);
    live_decide();
    if (probation_a[0][0] !== 1'b1) fail("live state for bank bit 1 not reached");
    run_job("live bank bit 1, whole table", 2'b11, 8'd0, 8'd0, 4000, 1'b0);
    run_job("live bank bit 1, stopped", 2'b10, 8'd17, 8'd0, 60, 1'b0);

    // a stuck voting bit in copy B, stored complemented there
    force u_voter_b.word_q[5] = 1'b0;
    run_job("voter B fault", 2'b01, 8'd0, 8'd0, 4000, 1'b1);
    release u_voter_b.word_q[5];
    clock(4);

    // a stuck majority in copy B
    force u_health_b.majority = 1'b1;
    run_job("health B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.majority;
    clock(4);

    // faults that only the next state of the held registers shows
    force u_health_b.result.remaining[0] = 1'b0;
    run_job("degraded timer B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.result.remaining[0];
    clock(4);
    force u_health_b.events_d.drops[0] = 1'b0;
    run_job("drop count B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.events_d.drops[0];
    clock(4);

    // a static input of copy B that the live configuration never reaches
    force u_health_b.sample.cfg.auto_resync[2] = 1'b1;
    run_job("auto resync B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.sample.cfg.auto_resync[2];
    // the released sample keeps the forced bit until a decision reloads it
    live_decide();

    // the load path of copy B: a lost strobe, a stuck bit of the loaded state, and a load
    // that does not reach the start of a decision from the live state
    force u_health_b.load = 1'b0;
    run_job("load strobe B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.load;
    clock(4);
    force u_health_b.sel_in.load_result.persist[1][3] = 1'b0;
    run_job("loaded persistence B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.sel_in.load_result.persist[1][3];
    clock(4);
    force u_health_b.held = u_health_b.live;
    run_job("loaded start B fault", 2'b10, 8'd0, 8'd0, 4000, 1'b1);
    release u_health_b.held;
    clock(4);
    live_decide();

    run_job("after the faults", 2'b11, 8'd0, 8'd0, 4000, 1'b0);

    // A stuck bank bit of copy B at the value that differs from its stored saved value shows
    // at the closing exchange at the latest, whatever the table's exchange pairs. The wrong
    // value it restores stays in copy B until a reset. The design's own assertions are off
    // meanwhile, because the forced bank changes outside an exchange.
    for (int value = 0; value < 2; value++) begin
      reset_copies();
      live_decide();
      live_decide();
      if (value == 1) live_decide();
`ifndef __ICARUS__
      $assertoff(0);
`endif
      force u_health_b.bank_q.result.probation[0][0] = 1'(value);
      run_job($sformatf("bank B stuck at %0d", value), 2'b10, 8'd0, 8'd4, 100, 1'b1);
      release u_health_b.bank_q.result.probation[0][0];
      reset_copies();
`ifndef __ICARUS__
      $asserton(0);
`endif
      live_decide();
      live_decide();
    end
    run_job("after the bank faults", 2'b11, 8'd0, 8'd0, 4000, 1'b0);

    // Stuck test port nets ahead of the fan-out to both copies. Each net is forced back to its
    // idle value before the release, because a released variable keeps the forced value until
    // its combinational block runs again.
    probe_begin("voter demand pattern bit");
    force dut.voter_test_in_o.word.demand[0][7] = 1'b1;
    probe_check("voter demand pattern bit");
    force dut.voter_test_in_o.word.demand[0][7] = 1'b0;
    release dut.voter_test_in_o.word.demand[0][7];
    probe_end("voter demand pattern bit");

    probe_begin("health state pattern bit");
    force dut.health_test_state_o.drops[0] = 1'b1;
    probe_check("health state pattern bit");
    force dut.health_test_state_o.drops[0] = 1'b0;
    release dut.health_test_state_o.drops[0];
    probe_end("health state pattern bit");

    probe_begin("health exchange control");
    force dut.health_test_xchg_o = 1'b1;
    probe_check("health exchange control");
    force dut.health_test_xchg_o = 1'b0;
    release dut.health_test_xchg_o;
    probe_end("health exchange control");

    probe_begin("voter test enable");
    force dut.voter_test_en_o = 1'b1;
    probe_check("voter test enable");
    force dut.voter_test_en_o = 1'b0;
    release dut.voter_test_en_o;
    probe_end("voter test enable");

    probe_begin("health test enable");
    force dut.health_test_en_o = 1'b1;
    probe_check("health test enable");
    force dut.health_test_en_o = 1'b0;
    release dut.health_test_en_o;
    probe_end("health test enable");
    live_decide();
    run_job("after the port faults", 2'b11, 8'd0, 8'd0, 4000, 1'b0);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
