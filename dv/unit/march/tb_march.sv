module tb_march;
  import ery_pkg::*;
  import ery_ecc_pkg::*;

  localparam int NumRams = 12;
  localparam int Batches = 60;
  localparam int WatchdogClocks = 2_000_000;

  // RAM table as the specification and the owners give it
  function automatic int ram_depth(int ram);
    case (ram)
      0, 1, 2, 3: return int'(CyclePayloadWords);
      4: return int'(AgreedWords) * 4;
      5: return int'(InputWords) * 4;
      6: return int'(AnalogWords);
      7: return 512;
      8: return 256;
      9: return int'(ProofEntries);
      10: return int'(SoeDepth);
      default: return 512;
    endcase
  endfunction

  // worst step period: request, a grant after at most four clocks, six accesses, check, gap
  localparam int WorstStep = 14;
  localparam int StepBudget = 8;
  localparam int GrantedStep = WorstStep - 4;

  // stuck bits: a data bit of a kept RAM, a check bit of an image bank
  localparam int StuckKept = 17;
  localparam int StuckErased = 36;

  logic clk;
  logic rst_n;
  logic idle;
  logic traffic;
  logic start;
  job_entry_t entry;
  logic [11:0] budget_left;
  logic eval_bank;
  logic done;
  job_result_e result;
  logic [ChanIdWidth-1:0] chan;
  logic march_trip;
  logic [NumRams-1:0] mt_req;
  logic [NumRams-1:0] mt_gnt;
  logic [NumRams-1:0] mt_access;
  logic mt_we;
  logic mt_bank;
  logic [11:0] mt_addr;
  logic [71:0] mt_wdata;
  logic [NumRams-1:0][71:0] mt_rdata;
  logic [NumRams-1:0] init_done;

  ery_march dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .entry_i      (entry),
      .budget_left_i(budget_left),
      .eval_bank_i  (eval_bank),
      .done_o       (done),
      .result_o     (result),
      .chan_o       (chan),
      .march_trip_o (march_trip),
      .mt_req_o     (mt_req),
      .mt_gnt_i     (mt_gnt),
      .mt_access_o  (mt_access),
      .mt_we_o      (mt_we),
      .mt_bank_o    (mt_bank),
      .mt_addr_o    (mt_addr),
      .mt_wdata_o   (mt_wdata),
      .mt_rdata_i   (mt_rdata)
  );

  // owners
  int owner_errors[NumRams];
  int owner_steps[NumRams];
  int owner_cut[NumRams];
  int owner_reads[NumRams];
  int owner_granted[NumRams];
  bit sweep_go;
  bit [NumRams-1:0] sweep_ack;

  for (genvar r = 0; r < NumRams; r++) begin : g_owner
    tb_march_owner #(
        .Depth    (ram_depth(r)),
        .Wide     (r >= 7 && r <= 10),
        .TwoPort  (r >= 4 && r <= 6 || r == 11),
        .Handshake(r == 4 || r >= 7),
        .Erase    (r <= 3),
        .Number   (r),
        .Banks    (r <= 3 ? 2 : 1)
    ) u_owner (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .idle_i     (idle),
        .traffic_i  (traffic),
        .mt_req_i   (mt_req[r]),
        .mt_gnt_o   (mt_gnt[r]),
        .mt_access_i(mt_access[r]),
        .mt_we_i    (mt_we),
        .mt_bank_i  (mt_bank),
        .mt_addr_i  (mt_addr),
        .mt_wdata_i (mt_wdata),
        .mt_rdata_o (mt_rdata[r]),
        .init_done_o(init_done[r])
    );

    always_comb begin
      owner_errors[r]  = u_owner.errors;
      owner_steps[r]   = u_owner.steps;
      owner_cut[r]     = u_owner.cut_steps;
      owner_reads[r]   = u_owner.reads;
      owner_granted[r] = u_owner.granted_clocks;
    end

    initial begin
      sweep_ack[r] = 1'b0;
      forever begin
        wait (sweep_go);
        u_owner.sweep_check();
        sweep_ack[r] = 1'b1;
        wait (!sweep_go);
        sweep_ack[r] = 1'b0;
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int jobs = 0;
  int passes = 0;
  int overruns = 0;
  int fails = 0;
  int previous_trips;

`ifdef __ICARUS__
  // Icarus can neither force one bit nor follow the right side of a force, so the whole read
  // word is forced again, with the stuck bit replaced, whenever the RAM output changes.
  logic kept_stuck = 1'b0;
  logic kept_stuck_value;
  logic erased_stuck = 1'b0;

  always @(kept_stuck or g_owner[6].u_owner.g_1r1w.u_ram.array_rdata) begin
    if (kept_stuck) begin
      force g_owner[6].u_owner.g_1r1w.u_ram.test_rdata_o =
          g_owner[6].u_owner.g_1r1w.u_ram.array_rdata ^
          ((g_owner[6].u_owner.g_1r1w.u_ram.array_rdata[StuckKept] ^ kept_stuck_value) << StuckKept);
    end
  end

  always @(erased_stuck or g_owner[1].u_owner.g_sp.u_ram.array_rdata) begin
    if (erased_stuck) begin
      force g_owner[1].u_owner.g_sp.u_ram.test_rdata_o =
          g_owner[1].u_owner.g_sp.u_ram.array_rdata ^
          ((g_owner[1].u_owner.g_sp.u_ram.array_rdata[StuckErased] ^ 1'b1) << StuckErased);
    end
  end
`endif
  int trips = 0;
  bit running = 1'b0;
  bit expect_trip = 1'b0;

  // no march traffic outside a job, and a trip only where expected
  always @(negedge clk) begin
    if (rst_n && !running && (mt_req != '0 || mt_access != '0)) begin
      errors++;
      $error("march request outside a job");
    end
    if (rst_n && !running && done) begin
      errors++;
      $error("done outside a job");
    end
    if (rst_n && march_trip) begin
      trips++;
      if (!expect_trip || !done) begin
        errors++;
        $error("unexpected march trip");
      end
    end
  end

  function automatic int total_steps(int ram);
    return (ram < NumRams) ? owner_steps[ram] : 0;
  endfunction

  // One job as the scheduler runs it: the budget is counted down from the start clock, and
  // the answer must come by the clock after the budget has run out.
  task automatic run_job(input int target, input int slice, input int budget,
                         output job_result_e job_result, output int steps);
    int steps_before;
    int k;
    int expected_slice;
    steps_before   = total_steps(target);
    expected_slice = (slice == 0) ? 16 : slice;
    @(negedge clk);
    entry        = '0;
    entry.jtype  = JOB_MARCH;
    entry.target = 8'(target);
    entry.param  = 16'(slice);
    entry.budget = 12'(budget);
    start        = 1'b1;
    budget_left  = 12'(budget);
    running      = 1'b1;
    k            = 0;
    while (1) begin
      @(negedge clk);
      start = 1'b0;
      k++;
      budget_left = (budget > k) ? 12'(budget - k) : '0;
      if (done) break;
      if (k > budget + 1) begin
        errors++;
        $error("ram %0d budget %0d: no answer by the clock after the budget", target, budget);
        break;
      end
    end
    job_result = result;
    if (chan !== ((target <= 3) ? 2'(target) : 2'd0)) begin
      errors++;
      $error("ram %0d: channel %0d", target, chan);
    end
    @(negedge clk);
    if (done) begin
      errors++;
      $error("done longer than one clock");
    end
    running = 1'b0;
    @(negedge clk);
    steps = total_steps(target) - steps_before;
    jobs++;
    case (job_result)
      JR_PASS: passes++;
      JR_FAIL: fails++;
      JR_OVERRUN: overruns++;
      default: begin
        errors++;
        $error("result %0d", job_result);
      end
    endcase

    // result against the steps seen at the owner
    if (target >= NumRams) begin
      if (job_result != JR_FAIL || steps != 0) begin
        errors++;
        $error("ram number %0d: result %s", target, job_result.name());
      end
    end else if (job_result == JR_PASS && steps != expected_slice) begin
      errors++;
      $error("ram %0d: pass after %0d of %0d words", target, steps, expected_slice);
    end else if (job_result == JR_OVERRUN && steps >= expected_slice) begin
      errors++;
      $error("ram %0d: overrun after the whole slice", target);
    end else if (job_result == JR_FAIL && !expect_trip && target >= 4) begin
      errors++;
      $error("ram %0d: unexpected fail", target);
    end
    if (target < NumRams && budget >= WorstStep * expected_slice + 2 && job_result != JR_PASS &&
        !expect_trip) begin
      errors++;
      $error("ram %0d slice %0d budget %0d: %s", target, expected_slice, budget, job_result.name());
    end
    if (budget < StepBudget && steps != 0) begin
      errors++;
      $error("ram %0d: a step in a budget of %0d", target, budget);
    end
  endtask

  task automatic sweep_all();
    traffic = 1'b1;
    idle = 1'b0;
    sweep_go = 1'b1;
    wait (&sweep_ack);
    sweep_go = 1'b0;
    wait (sweep_ack == '0);
  endtask

  task automatic traffic_gap(int clocks);
    idle = 1'b0;
    repeat (clocks) @(negedge clk);
    idle = 1'b1;
    eval_bank = 1'($urandom);
    repeat (2) @(negedge clk);
  endtask

  initial begin
    job_result_e job_result;
    int steps;
    int target;
    int slice;
    int budget;
    int word;
    logic stuck_value;

    rst_n = 1'b0;
    idle = 1'b0;
    traffic = 1'b1;
    start = 1'b0;
    entry = '0;
    budget_left = '0;
    eval_bank = 1'b0;
    sweep_go = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&init_done);
    repeat (10) @(negedge clk);

    // random jobs between stretches of owner traffic
    for (int b = 0; b < Batches; b++) begin
      traffic_gap($urandom_range(20, 200));
      repeat ($urandom_range(
          1, 4
      )) begin
        target = ($urandom_range(0, 19) == 0) ? $urandom_range(12, 255) : $urandom_range(0, 11);
        slice = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 40);
        budget = ($urandom_range(0, 1) == 0) ? WorstStep * ((slice == 0) ? 16 : slice) + 2 :
            $urandom_range(0, 14 * ((slice == 0) ? 16 : slice) + 20);
        run_job(target, slice, budget, job_result, steps);
        repeat ($urandom_range(0, 5)) @(negedge clk);
      end
    end

    // a budget ending at every clock of the first steps
    for (int r = 0; r < 5; r++) begin
      target = (r == 0) ? 0 : (r == 1) ? 4 : (r == 2) ? 6 : (r == 3) ? 9 : 11;
      for (budget = 0; budget <= 48; budget++) begin
        traffic_gap($urandom_range(5, 30));
        run_job(target, 16, budget, job_result, steps);
        if (job_result != JR_OVERRUN) begin
          errors++;
          $error("ram %0d budget %0d: %s, expected an overrun", target, budget, job_result.name());
        end
      end
    end
    sweep_all();

    // With the grant on the first clock of every request, step i is decided GrantedStep * i
    // clocks after the start and is taken when the budget left then covers StepBudget.
    for (budget = 0; budget <= 60; budget++) begin
      int want;
      want = (budget < StepBudget) ? 0 : (budget - StepBudget) / GrantedStep + 1;
      if (want > 5) want = 5;
      traffic_gap($urandom_range(5, 30));
      run_job(6, 5, budget, job_result, steps);
      if (steps != want || job_result != ((want == 5) ? JR_PASS : JR_OVERRUN)) begin
        errors++;
        $error("budget %0d: %s after %0d steps, expected %0d", budget, job_result.name(), steps,
               want);
      end
    end

    // slice length 0 means 16, and a slice longer than the RAM wraps
    traffic_gap(20);
    run_job(8, 0, 400, job_result, steps);
    if (job_result != JR_PASS || steps != 16) begin
      errors++;
      $error("default slice: %s after %0d words", job_result.name(), steps);
    end
    traffic_gap(20);
    run_job(6, 300, 4000, job_result, steps);
    if (job_result != JR_PASS || steps != 300) begin
      errors++;
      $error("wrapping slice: %s after %0d words", job_result.name(), steps);
    end
    traffic_gap(20);
    eval_bank = 1'b1;
    run_job(2, 240, 4000, job_result, steps);
    if (job_result != JR_PASS || steps != 240) begin
      errors++;
      $error("wrapping image slice: %s after %0d words", job_result.name(), steps);
    end

    // A bit stuck at its stored value in a kept RAM fails the word and trips. The word is
    // restored, so the owner's copy still holds.
    traffic_gap(20);
    word = g_owner[6].u_owner.pointer[0];
    stuck_value = g_owner[6].u_owner.raw_q[word][StuckKept];
`ifdef __ICARUS__
    kept_stuck_value = stuck_value;
    kept_stuck = 1'b1;
`else
    force g_owner[6].u_owner.g_1r1w.u_ram.test_rdata_o[StuckKept] = stuck_value;
`endif
    expect_trip = 1'b1;
    previous_trips = trips;
    run_job(6, 8, 400, job_result, steps);
`ifdef __ICARUS__
    kept_stuck = 1'b0;
    release g_owner[6].u_owner.g_1r1w.u_ram.test_rdata_o;
`else
    release g_owner[6].u_owner.g_1r1w.u_ram.test_rdata_o[StuckKept];
`endif
    if (job_result != JR_FAIL || steps != 1 || trips != previous_trips + 1) begin
      errors++;
      $error("stuck bit in a kept RAM: %s after %0d words, %0d trips", job_result.name(), steps,
             trips - previous_trips);
    end

    // a stuck bit in the free image bank fails the job without a trip
    traffic_gap(20);
    eval_bank = 1'b0;
`ifdef __ICARUS__
    erased_stuck = 1'b1;
`else
    force g_owner[1].u_owner.g_sp.u_ram.test_rdata_o[StuckErased] = 1'b1;
`endif
    previous_trips = trips;
    run_job(1, 8, 400, job_result, steps);
`ifdef __ICARUS__
    erased_stuck = 1'b0;
    release g_owner[1].u_owner.g_sp.u_ram.test_rdata_o;
`else
    release g_owner[1].u_owner.g_sp.u_ram.test_rdata_o[StuckErased];
`endif
    expect_trip = 1'b0;
    if (job_result != JR_FAIL || steps != 1 || trips != previous_trips) begin
      errors++;
      $error("stuck bit in the free bank: %s after %0d words, %0d trips", job_result.name(), steps,
             trips - previous_trips);
    end

    // every word of every RAM read back against the owners' copies
    traffic_gap(50);
    sweep_all();

    for (int r = 0; r < NumRams; r++) begin
      errors += owner_errors[r];
      if (owner_cut[r] != 0 || owner_steps[r] < 20 || owner_reads[r] < 200) begin
        errors++;
        $error("ram %0d: steps %0d, cut %0d, reads %0d", r, owner_steps[r], owner_cut[r],
               owner_reads[r]);
      end
      $display("ram %2d: steps %5d, reads %6d, granted clocks %6d", r, owner_steps[r],
               owner_reads[r], owner_granted[r]);
    end
    $display("jobs %0d: pass %0d, overrun %0d, fail %0d, trips %0d, errors %0d", jobs, passes,
             overruns, fails, trips, errors);
    if (passes < 50 || overruns < 100 || fails < 5) begin
      errors++;
      $error("stimulus fell short");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WatchdogClocks) @(posedge clk);
    $error("watchdog: no end after %0d clocks", WatchdogClocks);
    $display("TEST FAILED");
    $finish;
  end

endmodule
