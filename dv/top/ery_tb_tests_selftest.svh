  // health self-test timing
  localparam int unsigned SelftestStepClocks = 3;
  localparam int unsigned SelftestPairClocks = 3;
  localparam int unsigned SelftestStepBudget = 10;
  localparam int unsigned SelftestRows = 256;
  localparam int unsigned SelftestHealth = 2;

  // the rows that end with an exchange pair, read from the pattern table as data
  logic [7:0] pair_row;
  logic pair_flag;
  bit selftest_pair[SelftestRows];

  ery_selftest_table u_pair_table (
      .index_i       (pair_row),
      .last_o        (),
      .vote_o        (),
      .health_in_o   (),
      .health_cfg_o  (),
      .health_state_o(),
      .health_xchg_o (pair_flag)
  );

  initial begin
    for (int r = 0; r < SelftestRows; r++) begin
      pair_row = 8'(r);
      #1ps;
      selftest_pair[r] = pair_flag;
    end
  end

  // status registers of the latest evaluation, read over APB
  typedef struct packed {
    logic [31:0] eval_cycle;
    logic [31:0] chan_state;
    logic [31:0] voting;
    logic [31:0] status;
    logic [31:0] trip_cause;
    logic [31:0] trip_present;
    logic [31:0] cmp_status;
    logic [31:0] probation;
    logic [31:0] persist;
    logic [31:0] degraded;
  } live_health_t;

  localparam int unsigned LiveRegs = $bits(live_health_t) / 32;

  // the STATUS bits of the decision; trip frame and ack status belong to the safe state
  localparam logic [31:0] LiveStatusMask = 32'h0000_003F;

  typedef struct packed {
    logic [31:0] runs;
    logic [31:0] overrun;
    logic [31:0] fail;
    logic [31:0] not_run;
    logic [31:0] pass;
  } diag_totals_t;

  function automatic logic [15:0] live_address(int unsigned index);
    case (index)
      0: return RegEvalCycle;
      1: return RegChanState;
      2: return RegVoting;
      3: return RegStatus;
      4: return RegTripCause;
      5: return RegTripPresent;
      6: return RegCmpStatus;
      7: return RegProbation;
      8: return RegPersist;
      default: return RegDegraded;
    endcase
  endfunction

  function automatic string live_name(int unsigned index);
    case (index)
      0: return "EVAL_CYCLE";
      1: return "CHAN_STATE";
      2: return "VOTING";
      3: return "STATUS";
      4: return "TRIP_CAUSE";
      5: return "TRIP_PRESENT";
      6: return "CMP_STATUS";
      7: return "PROBATION";
      8: return "PERSIST";
      default: return "DEGRADED";
    endcase
  endfunction

  // register 0 is the first field, so the top word of the struct
  function automatic logic [31:0] live_word(live_health_t live, int unsigned index);
    logic [$bits(live_health_t)-1:0] bits;
    bits = live;
    return bits[32*(LiveRegs-1-index)+:32];
  endfunction

  function automatic logic [31:0] live_mask(int unsigned index);
    return (index == 3) ? LiveStatusMask : 32'hFFFF_FFFF;
  endfunction

  task automatic read_live(output live_health_t live);
    logic [31:0] data;
    logic [$bits(live_health_t)-1:0] bits;
    for (int i = 0; i < LiveRegs; i++) begin
      reg_read(live_address(i), data);
      bits[32*(LiveRegs-1-i)+:32] = data & live_mask(i);
    end
    live = bits;
  endtask

  task automatic expect_live(string when, live_health_t reference);
    live_health_t live;
    read_live(live);
    for (int i = 0; i < LiveRegs; i++) begin
      if (live_word(live, i) !== live_word(reference, i)) begin
        tb_fail($sformatf("%s: %s is %08h, was %08h before the self-test", when, live_name(i),
                          live_word(live, i), live_word(reference, i)));
      end
    end
  endtask

  task automatic read_totals(output diag_totals_t totals);
    reg_read(RegDiagRuns, totals.runs);
    reg_read(RegDiagOverruns, totals.overrun);
    reg_read(RegDiagFail, totals.fail);
    reg_read(RegDiagNotRun, totals.not_run);
    reg_read(RegDiagPass, totals.pass);
    totals.overrun &= 32'hFFFF;
    totals.fail &= 32'hFFFF;
    totals.not_run &= 32'hFFFF;
  endtask

  // Steps of a health job within its budget. A step starts only while the clock before it has
  // at least SelftestStepBudget clocks of budget left, and the first of these clocks is the
  // opening exchange, one after the start.
  function automatic int unsigned selftest_steps(int unsigned first, int unsigned count,
                                                 int unsigned budget);
    int unsigned rows;
    int unsigned steps;
    int unsigned used;
    rows = (count == 0) ? SelftestRows : count;
    if (budget < SelftestStepBudget + 1) return 0;
    used = 1;
    steps = 0;
    while (steps < rows && budget - used >= SelftestStepBudget) begin
      used += SelftestStepClocks;
      if (selftest_pair[(first + steps) % SelftestRows]) used += SelftestPairClocks;
      steps++;
    end
    return steps;
  endfunction

  function automatic bit selftest_passes(int unsigned first, int unsigned count,
                                         int unsigned budget);
    return selftest_steps(first, count, budget) == ((count == 0) ? SelftestRows : count);
  endfunction

  // the smallest budget that runs every row of a health job
  function automatic int unsigned selftest_budget(int unsigned first, int unsigned count);
    int unsigned rows;
    int unsigned used;
    rows = (count == 0) ? SelftestRows : count;
    used = 1;
    for (int unsigned r = 0; r + 1 < rows; r++) begin
      used += SelftestStepClocks;
      if (selftest_pair[(first + r) % SelftestRows]) used += SelftestPairClocks;
    end
    return used + SelftestStepBudget;
  endfunction

  // unread records of the ring, oldest first
  localparam int unsigned RingBatchMax = 1024;
  logic [63:0] ring_batch[RingBatchMax];
  int unsigned ring_batch_count;

  task automatic ring_read_batch();
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    bit error_low;
    bit error_high;
    int unsigned unread;
    reg_read(RegSoeStatus, status);
    unread = status[28:16];
    if (unread > RingBatchMax) begin
      tb_fail($sformatf("%0d unread records, more than the %0d read at once", unread,
                        RingBatchMax));
      unread = RingBatchMax;
    end
    ring_batch_count = unread;
    for (int i = 0; i < unread; i++) begin
      u_apb.read(RegSoeDataLo, low, error_low);
      u_apb.read(RegSoeDataHi, high, error_high);
      if (error_low || error_high) tb_fail($sformatf("SOE read %0d: pslverr", i));
      ring_batch[i] = {high, low};
    end
  endtask

  function automatic bit health_record(logic [63:0] record);
    return record[63:58] == EV_MODE || record[63:58] == EV_CHAN_STATE ||
        record[63:58] == EV_CHAN_FAULT;
  endfunction

  // The CRC job goes first so that the state can be read before the health jobs start.
  localparam int unsigned StopJobsMax = 64;
  localparam int unsigned StopFillerBudget = 4000;
  localparam int unsigned StopSweepRows = 3;

  int unsigned stop_jobs;
  int unsigned stop_count[StopJobsMax];
  int unsigned stop_budget[StopJobsMax];
  int unsigned stop_first[StopJobsMax];

  function automatic int unsigned pair_rows(int unsigned first, int unsigned count);
    int unsigned pairs;
    pairs = 0;
    for (int unsigned r = 0; r < ((count == 0) ? SelftestRows : count); r++) begin
      if (selftest_pair[(first + r) % SelftestRows]) pairs++;
    end
    return pairs;
  endfunction

  // A window of two pair rows and a plain one is preferred, so that stops fall after a pair and
  // after a plain step in the same job.
  function automatic int unsigned pair_window(int unsigned start);
    int unsigned best;
    int unsigned best_score;
    int unsigned score;
    int unsigned row;
    best = start % (SelftestRows - StopSweepRows);
    best_score = 0;
    for (int unsigned i = 0; i < SelftestRows - StopSweepRows; i++) begin
      row = (start + i) % (SelftestRows - StopSweepRows);
      case (pair_rows(row, StopSweepRows))
        1: score = 1;
        2: score = 3;
        3: score = 2;
        default: score = 0;
      endcase
      if (score > best_score) begin
        best = row;
        best_score = score;
      end
    end
    return best;
  endfunction

  // health jobs stopped at every clock of a window with exchange pairs, and one-row jobs on a
  // pair row around the smallest budget
  function automatic void plan_pair_jobs(int unsigned first);
    int unsigned window;
    int unsigned row;
    if (pair_rows(0, 0) == 0) begin
      $display("the pattern table has no exchange row, so no job stops after a pair");
      return;
    end
    window = pair_window(first + 29);
    for (int b = 1; b <= selftest_budget(window, StopSweepRows) + 2; b++) begin
      stop_count[stop_jobs] = StopSweepRows;
      stop_budget[stop_jobs] = b;
      stop_first[stop_jobs] = window;
      stop_jobs++;
    end
    row = (first + 131) % SelftestRows;
    while (!selftest_pair[row]) row = (row + 1) % SelftestRows;
    for (int b = SelftestStepBudget - 1; b <= SelftestStepBudget + 2; b++) begin
      stop_count[stop_jobs] = 1;
      stop_budget[stop_jobs] = b;
      stop_first[stop_jobs] = row;
      stop_jobs++;
    end
    $display("the pattern table has %0d exchange rows; pair window from row %0d with %0d, pair row %0d",
             pair_rows(0, 0), window, pair_rows(window, StopSweepRows), row);
  endfunction

  function automatic void plan_stop_jobs(int unsigned first);
    stop_count[0] = 0;
    stop_budget[0] = StopFillerBudget;
    stop_first[0] = 0;
    stop_jobs = 1;
    for (int b = 1; b <= selftest_budget(first % (SelftestRows - StopSweepRows), StopSweepRows) + 2;
         b++) begin
      stop_count[stop_jobs] = StopSweepRows;
      stop_budget[stop_jobs] = b;
      stop_first[stop_jobs] = first % (SelftestRows - StopSweepRows);
      stop_jobs++;
    end
    for (int b = SelftestStepBudget - 1; b <= SelftestStepBudget + 2; b++) begin
      stop_count[stop_jobs] = 1;
      stop_budget[stop_jobs] = b;
      stop_first[stop_jobs] = (first + 97 + b) % SelftestRows;
      stop_jobs++;
    end
    plan_pair_jobs(first);
    for (int b = 0; b < 2; b++) begin
      stop_count[stop_jobs] = 0;
      stop_budget[stop_jobs] = selftest_budget(0, 0) - 1 + b;
      stop_first[stop_jobs] = 0;
      stop_jobs++;
    end
  endfunction

  task automatic write_stop_jobs();
    write_job(0, job_word0(JOB_CFG_CRC, 1, 0), job_word1(1, StopFillerBudget, 1));
    for (int j = 1; j < stop_jobs; j++) begin
      write_job(j, job_word0(JOB_SELFTEST, SelftestHealth, {8'(stop_count[j]), 8'(stop_first[j])}),
                job_word1(1, stop_budget[j], 1));
    end
  endtask

  // model state before a decision
  logic [2:0] prior_state[NumChan];
  logic [2:0] prior_mode;
  logic [NumChan-1:0] prior_expected;

  task automatic save_prior();
    for (int c = 0; c < NumChan; c++) begin
      prior_state[c] = u_model.state[c];
      prior_expected[c] = u_model.state[c] == CH_ACTIVE || u_model.state[c] == CH_SUSPECT ||
          u_model.state[c] == CH_PROBATION;
    end
    prior_mode = u_model.mode;
  endtask

  // records of one decision and its jobs
  task automatic check_round_records(int unsigned cycle, int unsigned overruns_expected);
    logic [NumChan-1:0] fault_allowed;
    logic [NumChan-1:0] fault_seen;
    logic [NumChan-1:0] state_seen;
    logic [NumChan-1:0] dissent;
    logic [StopJobsMax-1:0] overrun_seen;
    logic [63:0] record;
    int unsigned modes;
    int unsigned chan;
    int unsigned job;
    int unsigned overruns;
    longint unsigned earliest;
    longint unsigned latest;

    dissent = u_model.exp_cmp[19:16];
    fault_allowed = dissent | u_model.exp_cmp[7:4] | u_model.exp_cmp[27:24] |
        u_model.exp_cmp[31:28];
    for (int c = 0; c < NumChan; c++) begin
      if (prior_expected[c] && !u_model.exp_rx[c][11]) fault_allowed[c] = 1'b1;
      if (prior_state[c] == CH_PROBATION && u_model.state[c] == CH_ISOLATED) begin
        fault_allowed[c] = 1'b1;
      end
    end
    fault_seen = '0;
    state_seen = '0;
    overrun_seen = '0;
    modes = 0;
    overruns = 0;
    earliest = u_model.eval_start;
    latest = u_model.eval_start + 1500;

    ring_read_batch();
    for (int i = 0; i < ring_batch_count; i++) begin
      record = ring_batch[i];
      chan = record[57:52];
      if (health_record(record) && !u_rec.time_in(record, earliest, latest)) begin
        tb_fail($sformatf("cycle %0d: health record %s outside the decision", cycle,
                          u_rec.record_text(record)));
      end
      case (record[63:58])
        EV_CHAN_STATE: begin
          if (chan >= NumChan || state_seen[chan] || prior_state[chan] == u_model.state[chan] ||
              record[31:0] != {26'b0, prior_state[chan], 3'(u_model.state[chan])}) begin
            tb_fail($sformatf("cycle %0d: unexpected %s", cycle, u_rec.record_text(record)));
          end else state_seen[chan] = 1'b1;
        end
        EV_MODE: begin
          modes++;
          if (prior_mode == u_model.mode ||
              record[31:0] != {26'b0, prior_mode, 3'(u_model.mode)}) begin
            tb_fail($sformatf("cycle %0d: unexpected %s", cycle, u_rec.record_text(record)));
          end
        end
        EV_CHAN_FAULT: begin
          if (chan >= NumChan || !fault_allowed[chan] || fault_seen[chan] ||
              (dissent[chan] && !record[13])) begin
            tb_fail($sformatf("cycle %0d: unexpected %s", cycle, u_rec.record_text(record)));
          end else fault_seen[chan] = 1'b1;
        end
        EV_DIAG_FAIL: begin
          job = record[6:0];
          if (record[57:52] != 2 || record[11:8] != JOB_SELFTEST || job == 0 || job >= stop_jobs ||
              selftest_passes(stop_first[job], stop_count[job], stop_budget[job]) ||
              overrun_seen[job]) begin
            tb_fail($sformatf("cycle %0d: unexpected %s", cycle, u_rec.record_text(record)));
          end else begin
            overrun_seen[job] = 1'b1;
            overruns++;
          end
        end
        EV_TRIP: tb_fail($sformatf("cycle %0d: unexpected %s", cycle, u_rec.record_text(record)));
        default: ;
      endcase
    end

    for (int c = 0; c < NumChan; c++) begin
      if (prior_state[c] != u_model.state[c] && !state_seen[c]) begin
        tb_fail($sformatf("cycle %0d: no EV_CHAN_STATE for channel %0d from %0d to %0d", cycle, c,
                          prior_state[c], u_model.state[c]));
      end
      if (dissent[c] && !fault_seen[c]) begin
        tb_fail($sformatf("cycle %0d: no EV_CHAN_FAULT for demand dissenter %0d", cycle, c));
      end
    end
    if (modes != ((prior_mode != u_model.mode) ? 1 : 0)) begin
      tb_fail($sformatf("cycle %0d: %0d EV_MODE records, mode %0d to %0d", cycle, modes,
                        prior_mode, u_model.mode));
    end
    if (overruns != overruns_expected) begin
      tb_fail($sformatf("cycle %0d: %0d overrun records, expected %0d", cycle, overruns,
                        overruns_expected));
    end
  endtask

  // one cycle of health jobs
  task automatic stop_round(int unsigned round);
    diag_totals_t earlier;
    diag_totals_t later;
    live_health_t snapshot;
    logic [31:0] data;
    logic [31:0] irq;
    int unsigned cycle;
    int unsigned watched;
    int unsigned passes;
    int unsigned overruns;
    int unsigned last_overrun;
    int unsigned focus;
    int unsigned differences;
    longint unsigned deadline;
    bit filler_seen;
    bit done;

    cycle = u_model.eval_cycle + 1;
    passes = 1;
    overruns = 0;
    last_overrun = 0;
    for (int j = 1; j < stop_jobs; j++) begin
      if (selftest_passes(stop_first[j], stop_count[j], stop_budget[j])) passes++;
      else begin
        overruns++;
        last_overrun = j;
      end
    end
    save_prior();
    read_totals(earlier);

    // filler job, after the decision of this cycle
    wait_until(tick_clock(cycle) + cfg_win_open);
    deadline = tick_clock(cycle + 1);
    filler_seen = 1'b0;
    while (!filler_seen && clk_count < deadline) begin
      reg_read(RegDiagStatus, data);
      filler_seen = data[0] && data[7:1] == 0;
    end
    if (!filler_seen) begin
      tb_fail($sformatf("cycle %0d: filler job never seen running", cycle));
      return;
    end
    read_live(snapshot);
    reg_write(RegIrqStatus, '1);
    reg_read(RegDiagStatus, data);
    if (!(data[0] && data[7:1] == 0)) begin
      tb_fail($sformatf("cycle %0d: filler job ended before the snapshot", cycle));
    end

    // one register each round, read three times between reads of the job status
    focus = round % LiveRegs;
    watched = 0;
    differences = 0;
    done = 1'b0;
    while (!done && clk_count < deadline) begin
      for (int i = 0; i < 3; i++) begin
        reg_read(live_address(focus), data);
        watched++;
        if ((data & live_mask(focus)) !== live_word(snapshot, focus)) begin
          differences++;
          if (differences <= 4) begin
            tb_fail($sformatf("cycle %0d: %s read %08h during the health jobs, was %08h", cycle,
                              live_name(focus), data, live_word(snapshot, focus)));
          end
        end
      end
      reg_read(RegDiagStatus, data);
      done = !data[0] && data[7:1] == 7'(stop_jobs - 1);
    end
    if (!done) tb_fail($sformatf("cycle %0d: health jobs still running at the next tick", cycle));
    $display("cycle %0d: %s read %0d times during the jobs, %0d differences", cycle,
             live_name(focus), watched, differences);
    expect_live($sformatf("cycle %0d after the jobs", cycle), snapshot);

    // job results by the step rule
    read_totals(later);
    expect_count("DIAG_RUNS", earlier.runs, later.runs, stop_jobs, stop_jobs);
    expect_count("DIAG_PASS", earlier.pass, later.pass, passes, passes);
    expect_count("DIAG_OVERRUN", earlier.overrun, later.overrun, overruns, overruns);
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 0, 0);
    expect_count("DIAG_NOT_RUN", earlier.not_run, later.not_run, 0, 0);
    reg_read(RegDiagOverruns, data);
    expect_equal("DIAG_OVERRUN latest job", data, 32'(last_overrun) << 16, 32'h007F_0000);
    reg_read(RegIrqStatus, irq);
    expect_equal("IRQ_STATUS after the health jobs", irq, 32'h0000_0200, 32'h0000_060D);

    // the decision of the cycle in the model, its records and the state left by the jobs
    next_cycle(cycle);
    check_round_records(cycle, overruns);
    expect_live($sformatf("cycle %0d at the model's decision", cycle), snapshot);
  endtask

  // health jobs stopped at every clock of a job
  task automatic test_selftest_stop();
    int unsigned round;
    int unsigned suspect;
    int unsigned spare;
    int unsigned survivor;
    int unsigned cycle;
    logic [31:0] data;

    suspect = rotate(0);
    spare = rotate(1);
    survivor = rotate(3);
    plan_stop_jobs((seed * 53) % SelftestRows);
    if (stop_jobs > StopJobsMax) begin
      tb_fail($sformatf("%0d health jobs planned, room for %0d", stop_jobs, StopJobsMax));
      return;
    end
    write_stop_jobs();
    load_jobs();
    ring_read_batch();
    while (u_model.eval_cycle < u_model.job_commit_cycle) next_cycle(cycle);

    // start-up probation, tripped from reset
    round = 0;
    while (voting_count() == 0 && round < ProbationCycles + 4) begin
      stop_round(round);
      round++;
    end
    if (voting_count() == 0) begin
      tb_fail("no channel left start-up probation");
      return;
    end
    acknowledge(0);

    // 2oo3, one channel SUSPECT with its persistence count rising
    set_core(CorePersistLimit, 200);
    demand_flip_word[suspect] = 3;
    demand_flip_mask[suspect] = 32'h0000_0100;
    chan_cmd(4'(1 << spare), CMD_ISOLATE);
    repeat (3) begin
      stop_round(round);
      round++;
    end
    expect_state(suspect, CH_SUSPECT, "demand dissent");
    expect_state(spare, CH_ISOLATED, "isolate command");

    // 1oo1 with the degraded timer counting down
    demand_flip_mask[suspect] = '0;
    chan_cmd(~(4'(1 << survivor) | 4'(1 << spare)), CMD_ISOLATE);
    repeat (3) begin
      stop_round(round);
      round++;
    end
    if (u_model.mode != MODE_1OO1) tb_fail("the model did not reach 1oo1");
    if (u_model.degraded_remaining == 0) tb_fail("the degraded timer ran out");
    reg_read(RegTripCause, data);
    if (data[TC_DUP]) tb_fail("TC_DUP latched during the health jobs");
    expect_no_trip("health jobs in 1oo1");
  endtask

  // The acknowledge may release the trip inside the job, so the trip fields are left out.
  function automatic bit tick_watched(int unsigned index);
    return index != 4 && index != 5;
  endfunction

  function automatic logic [31:0] tick_mask(int unsigned index);
    return (index == 3) ? 32'h0000_003C : 32'hFFFF_FFFF;
  endfunction

  // Returns the clocks at which the job was first seen running and then stopped, 0 when not
  // seen. An arm or confirm time of 0 leaves the acknowledge out.
  task automatic watch_tick_job(longint unsigned first, longint unsigned last, int unsigned job,
                                longint unsigned arm_at, longint unsigned confirm_at,
                                output longint unsigned started, output longint unsigned stopped,
                                output int refusal);
    live_health_t snapshot;
    logic [31:0] status;
    logic [31:0] data;
    bit have_snapshot;
    bit armed;
    bit confirmed;
    bit running;
    int unsigned focus;
    int unsigned differences;
    started = 0;
    stopped = 0;
    refusal = -1;
    have_snapshot = 1'b0;
    armed = 1'b0;
    confirmed = 1'b0;
    focus = 0;
    differences = 0;
    wait_until(first);
    while (clk_count < last) begin
      if (arm_at != 0 && !armed && clk_count >= arm_at) begin
        reg_write(RegAckArm, AckArmKey);
        u_model.do_ack_arm(u_apb.last_done);
        armed = 1'b1;
      end
      if (confirm_at != 0 && armed && !confirmed && clk_count >= confirm_at) begin
        reg_write(RegAckConfirm, AckConfirmKey);
        refusal = u_model.do_ack_confirm(u_apb.last_done);
        confirmed = 1'b1;
        $display("acknowledge confirmed at %0d, refusal %0d", u_apb.last_done, refusal);
      end
      reg_read(RegDiagStatus, status);
      running = status[0] && status[7:1] == 7'(job);
      if (!have_snapshot && status[0] && status[7:1] == 7'(job - 1)) begin
        read_live(snapshot);
        have_snapshot = 1'b1;
      end
      if (running && started == 0) started = u_apb.last_done;
      if (!running && started != 0 && stopped == 0) stopped = u_apb.last_done;
      if (have_snapshot && started != 0 && stopped == 0) begin
        while (!tick_watched(focus)) focus = (focus + 1) % LiveRegs;
        reg_read(live_address(focus), data);
        if ((data & tick_mask(focus)) !== (live_word(snapshot, focus) & tick_mask(focus))) begin
          differences++;
          if (differences <= 4) begin
            tb_fail($sformatf("%s read %08h at %0d inside the health job, was %08h",
                              live_name(focus), data, u_apb.last_done, live_word(snapshot, focus)));
          end
        end
        focus = (focus + 1) % LiveRegs;
      end
    end
    if (started != 0 && !have_snapshot) tb_fail("the job before the health job was not seen");
  endtask

  // health job across the tick (DR-17)
  task automatic test_selftest_dr17();
    // enough for an exchange pair after every row
    localparam int unsigned Budget = SelftestStepBudget + 1 +
        (SelftestRows - 1) * (SelftestStepClocks + SelftestPairClocks);
    localparam int unsigned FillerBudget = 3000;
    localparam int unsigned WinClose = 62_000;
    localparam int unsigned EndSlack = 12;
    int unsigned chan;
    int unsigned cycle;
    int unsigned frame_end;
    int unsigned tries;
    int refusal;
    int code;
    longint unsigned tick;
    longint unsigned started;
    longint unsigned stopped;
    longint unsigned arm_at;
    longint unsigned confirm_at;
    longint signed shift;
    bit at_end;
    bit placed;
    logic [31:0] data;

    chan = rotate(2);
    // odd seeds end the job on the tick and confirm before it
    at_end = seed % 2;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    bring_up();
    set_core(CoreWinClose, WinClose);
    run_cycles(2);
    write_job(0, job_word0(JOB_MARCH, 5, 4095), job_word1(1, FillerBudget, 1));
    write_job(1, job_word0(JOB_SELFTEST, SelftestHealth, 0), job_word1(1, Budget, 1));
    load_jobs();
    isolate_channel(chan);

    // Trim the frame end until the job sits at its place. A new send time applies from the next
    // SYNC frame, so the cycle measured is the first one not yet started.
    frame_end = WinClose - FillerBudget - 2500;
    placed = 1'b0;
    tries = 0;
    while (!placed && tries < 8) begin
      for (int c = 0; c < NumChan; c++) begin
        send_offset[c] = frame_end - cfg_win_open - CycleFrameWords - 40 * c;
      end
      cycle = u_model.eval_cycle + 1;
      if (clk_count + 100 > tick_clock(cycle)) cycle++;
      tick = tick_clock(cycle + 1);
      watch_tick_job(tick_clock(cycle) + frame_end - 400, tick + cfg_win_open, 1, 0, 0, started,
                     stopped, refusal);
      check_status();
      $display("frame end %0d: health job from %0d to %0d, tick %0d", frame_end, started, stopped,
               tick);
      tries++;
      if (started == 0 || stopped == 0) begin
        frame_end -= 1000;
        continue;
      end
      if (at_end) begin
        placed = started < tick && stopped >= tick && stopped <= tick + EndSlack;
        shift = longint'(tick) + EndSlack / 2 - longint'(stopped);
      end else begin
        placed = started + 100 < tick && stopped > tick + 100;
        shift = longint'(tick) - longint'((started + stopped) / 2);
      end
      if (!placed) frame_end = int'(longint'(frame_end) + shift);
      if (frame_end > WinClose - 300) frame_end = WinClose - 300;
      if (frame_end < cfg_win_open + 2000) frame_end = cfg_win_open + 2000;
    end
    if (!placed) begin
      tb_fail("the health job was never seen at its place around the tick");
      return;
    end

    // trip, queue the resync for the next tick, then the acknowledge inside the job
    software_trip();
    wait_clocks(200);
    chan_cmd(4'(1 << chan), CMD_RESYNC);
    cycle = u_model.eval_cycle + 1;
    tick = tick_clock(cycle + 1);
    if (clk_count + 2000 > tick_clock(cycle) + frame_end) begin
      tb_fail("resync command after the decision");
    end
    if (at_end) begin
      confirm_at = tick - 150;
      arm_at = confirm_at - 60;
    end else begin
      arm_at = tick - 40;
      confirm_at = tick + 1;
    end
    watch_tick_job(tick_clock(cycle) + frame_end - 400, tick + cfg_win_open, 1, arm_at, confirm_at,
                   started, stopped, refusal);
    check_status();
    expect_state(chan, CH_RESYNC, "resync command");
    $display("health job from %0d to %0d, tick %0d", started, stopped, tick);
    if (!(started < confirm_at && stopped > confirm_at)) begin
      tb_fail("the confirm was not inside the job");
    end
    if (!(started < tick && stopped > tick)) tb_fail("the health job did not run across the tick");
    if (refusal != 0) tb_fail($sformatf("acknowledge refused (%0d) by the model", refusal));
    reg_read(RegStatus, data);
    expect_equal("STATUS after the confirm", data, {20'b0, u_model.ack_status, 7'b0,
                 u_model.tripped()}, 32'h0000_0E01);
    reg_read(RegTripCause, data);
    if (data[TC_DUP]) tb_fail("TC_DUP latched by the health job");
    if (hub_cmd_count(chan, FT_START, tick) != 1) begin
      tb_fail("no FT_START at the tick of the health job");
    end
    if (u_model.resync_cycle != cycle + 1) begin
      tb_fail($sformatf("resync of cycle %0d, expected %0d", u_model.resync_cycle, cycle + 1));
    end
    wait_resync_result(chan, 4, code);
    if (code != 0) tb_fail($sformatf("resync across the health job ended with code %0d", code));
    run_cycles(2);
    expect_no_trip("after the acknowledge");
  endtask

  // health jobs with exchange rows between live decisions
  localparam int unsigned RestoreJobs = 5;
  localparam int unsigned RestoreWholeBudget = 2000;
  localparam int unsigned RestoreShortBudget = 200;

  int unsigned restore_first[RestoreJobs];
  int unsigned restore_count[RestoreJobs];
  int unsigned restore_target[RestoreJobs];

  // Budgets cover every row even if every row carried an exchange pair, so every job passes.
  task automatic write_restore_jobs();
    restore_first[0] = 0;
    restore_count[0] = 0;
    restore_target[0] = SelftestHealth;
    for (int j = 1; j < RestoreJobs; j++) begin
      restore_count[j] = 4 + 5 * j;
      restore_first[j] = (seed * 37 + 61 * j) % (SelftestRows - restore_count[j]);
      restore_target[j] = (j == RestoreJobs - 1) ? 3 : SelftestHealth;
    end
    for (int j = 0; j < RestoreJobs; j++) begin
      write_job(j, job_word0(JOB_SELFTEST, restore_target[j],
                             {8'(restore_count[j]), 8'(restore_first[j])}),
                job_word1(1, (j == 0) ? RestoreWholeBudget : RestoreShortBudget, 1));
    end
  endtask

  // the live registers against the model while the jobs of this boundary run, and after them
  task automatic wait_restore_jobs(int unsigned cycle, diag_totals_t earlier);
    diag_totals_t later;
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] expected;
    longint unsigned deadline;
    int unsigned differences;
    bit done;

    expected = '0;
    for (int c = 0; c < NumChan; c++) expected[4*c+:3] = u_model.state[c];
    deadline = tick_clock(cycle + 1) + cfg_win_open;
    differences = 0;
    done = 1'b0;
    while (!done && clk_count < deadline) begin
      reg_read(RegChanState, data);
      if (data !== expected) begin
        differences++;
        if (differences <= 4) begin
          tb_fail($sformatf("cycle %0d: CHAN_STATE read %08h during the jobs, model %08h", cycle,
                            data, expected));
        end
      end
      reg_read(RegDegraded, data);
      if (data !== u_model.degraded_remaining) begin
        differences++;
        if (differences <= 4) begin
          tb_fail($sformatf("cycle %0d: DEGRADED read %0d during the jobs, model %0d", cycle, data,
                            u_model.degraded_remaining));
        end
      end
      reg_read(RegDiagStatus, status);
      reg_read(RegDiagRuns, data);
      done = !status[0] && data - earlier.runs >= RestoreJobs;
    end
    if (!done) begin
      tb_fail($sformatf("cycle %0d: health jobs not finished before the next window", cycle));
      return;
    end

    read_totals(later);
    expect_count("DIAG_RUNS", earlier.runs, later.runs, RestoreJobs, RestoreJobs);
    expect_count("DIAG_PASS", earlier.pass, later.pass, RestoreJobs, RestoreJobs);
    expect_count("DIAG_OVERRUN", earlier.overrun, later.overrun, 0, 0);
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 0, 0);
    expect_count("DIAG_NOT_RUN", earlier.not_run, later.not_run, 0, 0);

    // restored state before the next decision
    check_status();
  endtask

  // one decision and the jobs after it
  task automatic restore_round();
    diag_totals_t earlier;
    int unsigned cycle;
    save_prior();
    read_totals(earlier);
    next_cycle(cycle);
    $display("cycle %0d: mode %0d, states %0d %0d %0d %0d, degraded %0d", cycle, u_model.mode,
             u_model.state[0], u_model.state[1], u_model.state[2], u_model.state[3],
             u_model.degraded_remaining);
    wait_restore_jobs(cycle, earlier);
    check_round_records(cycle, 0);
  endtask

  task automatic test_selftest_restore();
    int unsigned cycle;
    int unsigned rounds;
    int unsigned rejoining;
    int unsigned suspect;
    int unsigned survivor;
    int unsigned pairs;
    logic [31:0] data;

    rejoining = rotate(0);
    suspect = rotate(1);
    survivor = rotate(3);
    write_restore_jobs();
    pairs = 0;
    for (int j = 0; j < RestoreJobs; j++) pairs += pair_rows(restore_first[j], restore_count[j]);
    $display("the pattern table has %0d exchange rows, the jobs of a boundary step through %0d",
             pair_rows(0, 0), pairs);
    if (pair_rows(0, 0) != 0 && pairs == 0) tb_fail("no exchange row in the health jobs");
    load_jobs();
    ring_read_batch();
    while (u_model.eval_cycle < u_model.job_commit_cycle) next_cycle(cycle);

    // start-up probation, tripped from reset
    rounds = 0;
    while (voting_count() == 0 && rounds < ProbationCycles + 4) begin
      restore_round();
      rounds++;
    end
    if (voting_count() == 0) begin
      tb_fail("no channel left start-up probation");
      return;
    end
    acknowledge(0);

    // 2oo4
    repeat (2) restore_round();
    if (u_model.mode != MODE_2OO4) tb_fail("the model is not in 2oo4");

    // 2oo3 with one channel isolated
    chan_cmd(4'(1 << rejoining), CMD_ISOLATE);
    scramble_state[rejoining] = 1'b1;
    repeat (2) restore_round();
    expect_state(rejoining, CH_ISOLATED, "isolate command");
    if (u_model.mode != MODE_2OO3) tb_fail("the model is not in 2oo3");

    // a rejoining channel through resync into probation, and a SUSPECT channel
    set_core(CorePersistLimit, 200);
    demand_flip_word[suspect] = 5;
    demand_flip_mask[suspect] = 32'h0010_0000;
    chan_cmd(4'(1 << rejoining), CMD_RESYNC);
    rounds = 0;
    while (u_model.state[rejoining] != CH_PROBATION && rounds < 8) begin
      restore_round();
      rounds++;
    end
    expect_state(rejoining, CH_PROBATION, "resync");
    repeat (3) restore_round();
    expect_state(rejoining, CH_PROBATION, "probation");
    expect_state(suspect, CH_SUSPECT, "demand dissent");
    if (u_model.probation[rejoining] == 0) tb_fail("the probation count did not rise");

    // 1oo1 with the degraded timer near its end
    demand_flip_mask[suspect] = '0;
    set_core(CoreDegradedCycles, 4);
    restore_round();
    chan_cmd(~4'(1 << survivor), CMD_ISOLATE);
    rounds = 0;
    do begin
      restore_round();
      rounds++;
    end while (u_model.degraded_remaining > 1 && rounds < 6);
    if (u_model.mode != MODE_1OO1) tb_fail("the model did not reach 1oo1");
    if (u_model.degraded_remaining != 1) begin
      tb_fail($sformatf("degraded timer at %0d, expected 1", u_model.degraded_remaining));
    end
    reg_read(RegTripCause, data);
    if (data[TC_DUP]) tb_fail("TC_DUP latched during the health jobs");
    expect_no_trip("health jobs in 1oo1");
  endtask

  `ERY_TB_TEST("selftest_stop", begin cycle_limit = 70; test_selftest_stop(); end)
  `ERY_TB_TEST("selftest_dr17", test_selftest_dr17())
  `ERY_TB_TEST("selftest_restore", begin cycle_limit = 80; test_selftest_restore(); end)
