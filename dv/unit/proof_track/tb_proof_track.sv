module tb_proof_track;
  import ery_pkg::*;

  localparam int unsigned Entries = 512;
  localparam longint unsigned WatchdogClocks = 3_000_000;
  localparam logic [31:0] IntervalReset = 32'd3_600_000;

  // window indices
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegStatus = 1;
  localparam int unsigned RegInterval = 2;
  localparam int unsigned RegCover = 3;
  localparam int unsigned RegSel = 4;
  localparam int unsigned RegEntryLo = 5;
  localparam int unsigned RegEntryHi = 6;
  localparam int unsigned RegEcc = 7;
  localparam int unsigned RegOverdue = 8;
  localparam int unsigned RegRecord = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Reset falls before the first clock edge, so that the RAM requests are known at that edge in
  // a simulator that starts every register unknown.
  initial #1 rst_n = 1'b0;

  // stimulus
  logic [31:0] cycle = '0;
  logic jobs_commit = 1'b0;
  job_report_t job_report = '0;
  job_plan_t job_plan = '0;
  logic plan_done = 1'b0;
  win_req_t win_req = '0;
  logic mt_req = 1'b0;
  logic mt_access = 1'b0;
  logic mt_we = 1'b0;
  localparam int unsigned MarchAddrWidth = 9;
  logic [MarchAddrWidth-1:0] mt_addr = '0;
  logic [71:0] mt_wdata = '0;

  // results
  win_rsp_t win_rsp;
  logic irq_overdue;
  logic ecc_corr;
  logic ecc_uncorr;
  logic init_done;
  logic mt_gnt;
  logic [71:0] mt_rdata;

  ery_proof_track dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cycle_i      (cycle),
      .jobs_commit_i(jobs_commit),
      .job_report_i (job_report),
      .job_plan_i   (job_plan),
      .plan_done_i  (plan_done),
      .win_req_i    (win_req),
      .win_rsp_o    (win_rsp),
      .irq_overdue_o(irq_overdue),
      .ecc_corr_o   (ecc_corr),
      .ecc_uncorr_o (ecc_uncorr),
      .init_done_o  (init_done),
      .mt_req_i     (mt_req),
      .mt_gnt_o     (mt_gnt),
      .mt_access_i  (mt_access),
      .mt_we_i      (mt_we),
      .mt_addr_i    (mt_addr),
      .mt_wdata_i   (mt_wdata),
      .mt_rdata_o   (mt_rdata)
  );

  `include "tb_checks.svh"

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  // CRC-32C, reflected, one byte at a time from byte 0
  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] word);
    for (int b = 0; b < 4; b++) begin
      crc = crc ^ {24'h0, word[8*b+:8]};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // reference model

  logic [31:0] pass_cycle_m[Entries];
  int unsigned passes_m[Entries];
  int unsigned fails_m[Entries];
  logic [31:0] commit_m = '0;
  logic [31:0] interval_m = IntervalReset;

  // plan of the next sweep
  bit plan_planned[NumJobs];
  logic [3:0] plan_weight[NumJobs];
  logic [15:0] plan_interval[NumJobs];
  logic [1:0] plan_home[NumJobs];

  // latest sweep
  logic [31:0] sweep_words[ProofRecordWords];
  logic [NumJobs-1:0] overdue_m = '0;
  bit swept_m = 1'b0;
  int unsigned irq_expected = 0;

  function automatic void apply_report(logic [6:0] job, logic [1:0] chan, job_result_e result);
    int unsigned index;
    index = 4 * int'(job) + int'(chan);
    case (result)
      JR_PASS: begin
        pass_cycle_m[index] = cycle;
        if (passes_m[index] < 65535) passes_m[index]++;
      end
      JR_FAIL, JR_OVERRUN: begin
        if (fails_m[index] < 65535) fails_m[index]++;
      end
      default: ;
    endcase
  endfunction

  // the sweep of the spec, from the plan and the entries
  function automatic void model_sweep();
    longint unsigned pass_sum;
    longint unsigned fail_sum;
    logic [31:0] covered;
    logic [31:0] planned;
    logic [31:0] count;
    logic [NumJobs-1:0] overdue;
    logic [31:0] crc;
    covered = 0;
    planned = 0;
    count   = 0;
    overdue = '0;
    for (int j = 0; j < NumJobs; j++) begin
      int unsigned home;
      logic [31:0] pass_age;
      logic [31:0] commit_age;
      logic [31:0] age;
      bit passed;
      if (!plan_planned[j]) continue;
      home = 4 * j + int'(plan_home[j]);
      passed = passes_m[home] != 0;
      pass_age = cycle - pass_cycle_m[home];
      commit_age = cycle - commit_m;
      planned += 32'(plan_weight[j]);
      if (passed && pass_age <= interval_m) covered += 32'(plan_weight[j]);
      // age runs from the later of the last pass and the commit
      age = (passed && pass_age < commit_age) ? pass_age : commit_age;
      if (longint'(age) > 2 * longint'(plan_interval[j])) begin
        overdue[j] = 1'b1;
        count++;
      end
    end
    pass_sum = 0;
    fail_sum = 0;
    for (int i = 0; i < Entries; i++) begin
      pass_sum += longint'(passes_m[i]);
      fail_sum += longint'(fails_m[i]);
    end
    if ((overdue & ~overdue_m) != '0) irq_expected++;
    overdue_m = overdue;
    swept_m = 1'b1;
    sweep_words[0] = cycle;
    sweep_words[1] = covered;
    sweep_words[2] = planned;
    sweep_words[3] = count;
    for (int w = 0; w < 4; w++) sweep_words[4+w] = overdue[32*w+:32];
    sweep_words[8] = (pass_sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(pass_sum);
    sweep_words[9] = (fail_sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(fail_sum);
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < 10; w++) crc = crc_word(crc, sweep_words[w]);
    sweep_words[10] = ~crc;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // clock driver

  task automatic next_clock();
    @(negedge clk);
    clocks++;
    job_report  = '0;
    job_plan    = '0;
    plan_done   = 1'b0;
    jobs_commit = 1'b0;
  endtask

  task automatic idle(int unsigned count);
    repeat (count) next_clock();
  endtask

  int unsigned irq_seen = 0;
  int unsigned corr_seen = 0;
  int unsigned uncorr_seen = 0;

  always @(negedge clk) begin
    if (rst_n && irq_overdue) irq_seen++;
    if (rst_n && ecc_corr) corr_seen++;
    if (rst_n && ecc_uncorr) uncorr_seen++;
  end

  // ---------------------------------------------------------------------------------------------
  // window access

  int unsigned longest_wait = 0;

  task automatic win_access(input bit write, input int unsigned index, input logic [31:0] wdata,
                            input logic [3:0] strb, input bit safety_ok, output logic [31:0] rdata,
                            output bit err);
    int unsigned waited;
    waited = 0;
    next_clock();
    win_req.valid = 1'b1;
    win_req.write = write;
    win_req.index = WindowIndexWidth'(index);
    win_req.wdata = wdata;
    win_req.strb = strb;
    win_req.safety_ok = safety_ok;
    win_req.port = 1'b0;
    #1;
    while (!win_rsp.ready) begin
      waited++;
      if (waited > WindowWaitMax) begin
        fail($sformatf("window index %0d not ready within %0d clocks", index, WindowWaitMax));
        break;
      end
      next_clock();
      #1;
    end
    if (waited > longest_wait) longest_wait = waited;
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    // the unit answers a write or a refused access with read data 0
    if (write || err) begin
      checks++;
      if (rdata !== '0) begin
        fail($sformatf("index %0d answers a %s with read data 0x%08h", index,
                       err ? "refused access" : "write", rdata));
      end
    end
    next_clock();
    win_req = '0;
  endtask

  task automatic win_read(input int unsigned index, output logic [31:0] rdata);
    bit err;
    win_access(1'b0, index, '0, 4'hF, 1'b0, rdata, err);
    if (err) fail($sformatf("read of index %0d failed", index));
  endtask

  task automatic win_write(input int unsigned index, input logic [31:0] wdata, input bit safety);
    logic [31:0] rdata;
    bit err;
    win_access(1'b1, index, wdata, 4'hF, safety, rdata, err);
    if (err) fail($sformatf("write of index %0d failed", index));
  endtask

  task automatic expect_err(input bit write, input int unsigned index, input bit safety);
    logic [31:0] rdata;
    bit err;
    win_access(write, index, 32'hFFFF_FFFF, 4'hF, safety, rdata, err);
    checks++;
    if (!err) fail($sformatf("%s of index %0d not refused", write ? "write" : "read", index));
  endtask

  task automatic check_entry(int unsigned index);
    logic [31:0] lo;
    logic [31:0] hi;
    win_write(RegSel, index, 1'b0);
    win_read(RegEntryLo, lo);
    win_read(RegEntryHi, hi);
    check32($sformatf("entry %0d low", index), lo, pass_cycle_m[index]);
    check32($sformatf("entry %0d high", index), hi, {16'(fails_m[index]), 16'(passes_m[index])});
  endtask

  task automatic check_sweep(string where);
    logic [31:0] value;
    win_read(RegStatus, value);
    check32({where, " PROOF_STATUS sweep and overdue"}, value & 32'h6, {
            29'd0, swept_m, overdue_m != '0, 1'b0});
    win_read(RegCover, value);
    check32({where, " PROOF_COVER"}, value, {sweep_words[2][15:0], sweep_words[1][15:0]});
    for (int w = 0; w < 4; w++) begin
      win_read(RegOverdue + w, value);
      check32($sformatf("%s PROOF_OVERDUE%0d", where, w), value, sweep_words[4+w]);
    end
  endtask

  task automatic check_record(string where);
    logic [31:0] value;
    logic [31:0] crc;
    logic [31:0] words [ProofRecordWords];
    win_write(RegCtrl, 32'h1, 1'b0);
    win_read(RegStatus, value);
    check32({where, " record valid"}, value & 32'h1, 32'(swept_m));
    for (int w = 0; w < ProofRecordWords; w++) begin
      // Icarus crashes on an output argument that is an element of an automatic array
      logic [31:0] word;
      win_read(RegRecord + w, word);
      words[w] = word;
      check32($sformatf("%s PROOF_RECORD%0d", where, w), words[w], sweep_words[w]);
    end
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < 10; w++) crc = crc_word(crc, words[w]);
    check32({where, " record CRC over its own words"}, words[10], ~crc);
  endtask

  // ---------------------------------------------------------------------------------------------
  // diagnostics side

  task automatic report(logic [6:0] job, logic [1:0] chan, job_result_e result);
    next_clock();
    job_report.valid = 1'b1;
    job_report.job = job;
    job_report.chan = chan;
    job_report.result = result;
    apply_report(job, chan, result);
  endtask

  function automatic job_result_e random_result();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 55) return JR_PASS;
    if (pick < 75) return JR_FAIL;
    if (pick < 85) return JR_OVERRUN;
    return JR_NOT_RUN;
  endfunction

  // reports in bursts of up to six, then a pause long enough for the queue to drain
  task automatic random_reports(int unsigned count);
    int unsigned burst;
    burst = 0;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned job;
      job = $urandom_range(NumJobs - 1);
      report(7'(job), ($urandom_range(3) == 0) ? 2'($urandom) : plan_home[job], random_result());
      burst++;
      if (burst == 6 || $urandom_range(3) == 0) begin
        idle($urandom_range(12, 20));
        burst = 0;
      end
    end
    idle(20);
  endtask

  function automatic void random_plan(int unsigned max_interval);
    for (int j = 0; j < NumJobs; j++) begin
      plan_weight[j]   = 4'($urandom_range(15));
      plan_interval[j] = ($urandom_range(9) == 0) ? 16'd0 : 16'($urandom_range(1, max_interval));
      plan_home[j]     = 2'($urandom);
      plan_planned[j]  = plan_weight[j] != 0 && plan_interval[j] != 0;
    end
  endfunction

  // the scheduler's plan stream alone, one job per clock or every other clock, then done
  task automatic plan_stream(bit dense = 1'b1);
    for (int j = 0; j < NumJobs; j++) begin
      next_clock();
      job_plan.valid = 1'b1;
      job_plan.job = 7'(j);
      job_plan.planned = plan_planned[j];
      job_plan.weight = plan_weight[j];
      job_plan.interval = plan_interval[j];
      job_plan.home = plan_home[j];
      if (!dense) next_clock();
    end
    next_clock();
    plan_done = 1'b1;
  endtask

  // a whole sweep with its model and the tracker's sum pass
  task automatic sweep(bit dense);
    int unsigned irq_before;
    irq_before = irq_seen;
    plan_stream(dense);
    model_sweep();
    idle(Entries + 40);
    checks++;
    if (irq_seen != irq_expected) begin
      fail($sformatf("overdue interrupts %0d, want %0d", irq_seen, irq_expected));
      irq_seen = irq_expected;
    end
  endtask

  task automatic commit();
    next_clock();
    jobs_commit = 1'b1;
    commit_m = cycle;
  endtask

  // ---------------------------------------------------------------------------------------------
  // march port

  `include "tb_march_port.svh"

  // ---------------------------------------------------------------------------------------------
  // tests

  task automatic test_registers();
    logic [31:0] value;
    bit err;
    $display("test: registers and window errors");
    win_read(RegInterval, value);
    check32("PROOF_INTERVAL after reset", value, IntervalReset);
    win_read(RegStatus, value);
    check32("PROOF_STATUS after reset", value, 0);
    expect_err(1'b1, RegInterval, 1'b0);
    win_read(RegInterval, value);
    check32("PROOF_INTERVAL after refused write", value, IntervalReset);
    win_access(1'b1, RegInterval, 32'h1234_5678, 4'b0001, 1'b1, value, err);
    checks++;
    if (err) fail("PROOF_INTERVAL byte write refused");
    win_read(RegInterval, value);
    check32("PROOF_INTERVAL byte write", value, {IntervalReset[31:8], 8'h78});
    win_write(RegInterval, 32'd40, 1'b1);
    interval_m = 32'd40;
    win_read(RegInterval, value);
    check32("PROOF_INTERVAL", value, 32'd40);
    win_write(RegSel, 32'hFFFF_FF05, 1'b0);
    win_read(RegSel, value);
    check32("PROOF_SEL keeps nine bits", value, 32'h1_05);
    for (int unsigned index = 0; index < 64; index++) begin
      bit mapped;
      bit writable;
      mapped   = index <= RegEcc || (index >= 8 && index <= 11) || (index >= 16 && index <= 26);
      writable = index == RegCtrl || index == RegInterval || index == RegSel;
      if (!mapped) expect_err(1'b0, index, 1'b0);
      if (!writable) expect_err(1'b1, index, 1'b1);
    end
    win_access(1'b0, RegCtrl, '0, 4'hF, 1'b0, value, err);
    checks++;
    if (err || value != 0) fail("PROOF_CTRL does not read 0");
  endtask

  // pass at cycle C, job interval 10: not overdue at C+20, overdue at C+21
  task automatic test_overdue_directed();
    $display("test: overdue after twice the interval");
    for (int j = 0; j < NumJobs; j++) begin
      plan_planned[j]  = 1'b0;
      plan_weight[j]   = '0;
      plan_interval[j] = '0;
      plan_home[j]     = '0;
    end
    plan_planned[5] = 1'b1;
    plan_weight[5] = 4'd7;
    plan_interval[5] = 16'd10;
    plan_home[5] = 2'd1;
    plan_planned[9] = 1'b1;
    plan_weight[9] = 4'd3;
    plan_interval[9] = 16'd30;
    plan_home[9] = 2'd2;
    cycle = 32'd100;
    commit();
    idle(2);
    report(7'd5, 2'd1, JR_PASS);
    report(7'd9, 2'd3, JR_PASS);
    idle(10);
    cycle = 32'd120;
    sweep(1'b1);
    check_sweep("age 20");
    checks++;
    if (overdue_m[5]) fail("model: job 5 overdue at age 20");
    cycle = 32'd121;
    sweep(1'b0);
    check_sweep("age 21");
    checks++;
    if (!overdue_m[5] || irq_seen == 0) fail("job 5 not overdue at age 21");
    check_record("directed");
    check_entry(4 * 5 + 1);
    check_entry(4 * 9 + 3);
  endtask


  // waits for PROOF_COVER to leave a value, as a new sweep is published
  task automatic await_cover_change(string where, logic [31:0] previous, int unsigned limit);
    logic [31:0] value;
    longint unsigned start;
    start = clocks;
    do begin
      win_read(RegCover, value);
    end while (value == previous && clocks - start < longint'(limit));
    checks++;
    if (value == previous) fail($sformatf("%s: no sweep published within %0d clocks", where, limit));
  endtask

  // Two table sweeps whose first plan items lie 476 clocks apart, the shortest spacing of two
  // configuration boundaries, so the second arrives during the sum pass of the first.
  task automatic test_close_sweeps();
    localparam int unsigned Spacing = 476;
    localparam int unsigned PublishLimit = 4000;
    logic [31:0] first_words[ProofRecordWords];
    logic [31:0] second_words[ProofRecordWords];
    logic [NumJobs-1:0] first_overdue;
    logic [NumJobs-1:0] second_overdue;
    logic [31:0] previous;
    longint unsigned start;
    $display("test: second sweep during the sum pass of the first");

    // 128 jobs of interval 1 and weight 1 to 3, plan weight 255
    for (int j = 0; j < NumJobs; j++) begin
      plan_planned[j]  = 1'b1;
      plan_weight[j]   = 4'(j % 3 + 1);
      plan_interval[j] = 16'd1;
      plan_home[j]     = 2'(j % 4);
    end
    win_write(RegInterval, 32'd2, 1'b1);
    interval_m = 32'd2;
    cycle = 32'd990;
    commit();
    idle(2);

    // Passes at cycles 998 to 1000 make the covered weight and the overdue set of a sweep at
    // cycle 1000 differ from those of a sweep at cycle 1001.
    for (int j = 0; j < NumJobs; j++) begin
      case (j % 5)
        0: cycle = 32'd1000;
        1: cycle = 32'd998;
        2: cycle = 32'd999;
        default: cycle = 32'd997;
      endcase
      if (j % 5 == 3) begin
        report(7'(j), plan_home[j], JR_FAIL);
      end else if (j % 5 == 4) begin
        report(7'(j), plan_home[j] + 2'd1, JR_PASS);
      end else begin
        report(7'(j), plan_home[j], JR_PASS);
      end
      next_clock();
    end
    idle(20);
    win_read(RegCover, previous);

    // first sweep
    cycle = 32'd1000;
    start = clocks;
    plan_stream();
    model_sweep();
    for (int w = 0; w < ProofRecordWords; w++) first_words[w] = sweep_words[w];
    first_overdue = overdue_m;
    checks++;
    if (first_words[2] != 32'd255) fail($sformatf("model: plan weight %0d", first_words[2]));

    // second sweep
    while (clocks - start < longint'(Spacing) - 1) next_clock();
    cycle = 32'd1001;
    plan_stream();
    model_sweep();
    for (int w = 0; w < ProofRecordWords; w++) second_words[w] = sweep_words[w];
    second_overdue = overdue_m;
    checks++;
    if (second_words[1] == first_words[1] || second_overdue == first_overdue) begin
      fail("model: the two sweeps give the same covered weight or overdue set");
    end

    // each sweep published in turn
    await_cover_change("first sweep", previous, PublishLimit);
    for (int w = 0; w < ProofRecordWords; w++) sweep_words[w] = first_words[w];
    overdue_m = first_overdue;
    check_sweep("first close sweep");
    check_record("first close sweep");
    await_cover_change("second sweep", {first_words[2][15:0], first_words[1][15:0]}, PublishLimit);
    for (int w = 0; w < ProofRecordWords; w++) sweep_words[w] = second_words[w];
    overdue_m = second_overdue;
    check_sweep("second close sweep");
    check_record("second close sweep");
    idle(Entries + 40);
    check_sweep("after the close sweeps");
    checks++;
    if (irq_seen != irq_expected) begin
      fail($sformatf("overdue interrupts %0d, want %0d", irq_seen, irq_expected));
      irq_seen = irq_expected;
    end

    win_write(RegInterval, 32'd40, 1'b1);
    interval_m = 32'd40;
  endtask

  task automatic test_random_cycles(int unsigned sweeps);
    $display("test: %0d cycles of results and sweeps", sweeps);
    for (int unsigned s = 0; s < sweeps; s++) begin
      if (s % 8 == 0) random_plan($urandom_range(2, 25));
      cycle = cycle + 32'($urandom_range(1, 12));
      if ($urandom_range(9) == 0) commit();
      random_reports($urandom_range(10, 60));
      if ($urandom_range(3) == 0) cycle = cycle + 32'($urandom_range(1, 30));
      sweep($urandom_range(1) == 0);
      check_sweep($sformatf("sweep %0d", s));
      if ($urandom_range(2) == 0) check_record($sformatf("sweep %0d", s));
      for (int i = 0; i < 4; i++) check_entry($urandom_range(Entries - 1));
    end
  endtask

  // the selected entry follows results written after the selection
  task automatic test_selected_follows();
    logic [31:0] value;
    int unsigned index;
    $display("test: selected entry follows its results");
    index = $urandom_range(Entries - 1);
    win_write(RegSel, index, 1'b0);
    report(7'(index / 4), 2'(index % 4), JR_PASS);
    report(7'(index / 4), 2'(index % 4), JR_FAIL);
    idle(6);
    win_read(RegEntryHi, value);
    check32("selected entry high", value, {16'(fails_m[index]), 16'(passes_m[index])});
    win_read(RegEntryLo, value);
    check32("selected entry low", value, pass_cycle_m[index]);
  endtask

  // PROOF_ECC counts every error pulse of the tracker reads
  task automatic check_ecc_counts(string where);
    logic [31:0] value;
    win_read(RegEcc, value);
    check32({where, " PROOF_ECC"}, value, {16'(uncorr_seen), 16'(corr_seen)});
  endtask

  // results and a selection arrive while a march step holds the RAM
  task automatic test_march_yield();
    logic [71:0] raw;
    logic [71:0] saved;
    int unsigned index;
    int unsigned corr_before;
    int unsigned uncorr_before;
    $display("test: march yield and ECC on entries");
    check_ecc_counts("before errors");
    index = 4 * 17 + 2;
    report(7'd17, 2'd2, JR_PASS);
    idle(10);
    march_begin();
    report(7'd17, 2'd2, JR_FAIL);
    report(7'd40, 2'd0, JR_PASS);
    report(7'd40, 2'd0, JR_OVERRUN);
    march_read(9'(index), saved);
    march_end();
    idle(20);
    check_entry(index);
    check_entry(4 * 40);

    // one flipped bit is corrected on the way out
    corr_before = corr_seen;
    march_begin();
    march_read(9'(index), saved);
    raw = saved;
    raw[$urandom_range(71)] ^= 1'b1;
    march_write(9'(index), raw);
    march_end();
    check_entry(index);
    checks++;
    if (corr_seen == corr_before) fail("corrected error not signalled");
    check_ecc_counts("corrected");

    // two flipped bits are flagged, then the word is restored
    uncorr_before = uncorr_seen;
    march_begin();
    raw = saved;
    raw[3] ^= 1'b1;
    raw[40] ^= 1'b1;
    march_write(9'(index), raw);
    march_end();
    win_write(RegSel, 0, 1'b0);
    win_write(RegSel, index, 1'b0);
    idle(4);
    checks++;
    if (uncorr_seen == uncorr_before) fail("uncorrectable error not signalled");
    check_ecc_counts("uncorrectable");
    march_begin();
    march_write(9'(index), saved);
    march_end();
    check_entry(index);
  endtask

  // counts saturate at 65,535
  task automatic test_saturation();
    int unsigned index;
    $display("test: count saturation");
    index = 4 * 99 + 3;
    for (int i = 0; i < 65_540; i++) begin
      report(7'd99, 2'd3, JR_FAIL);
      next_clock();
      report(7'd99, 2'd3, JR_PASS);
      next_clock();
    end
    idle(20);
    check_entry(index);
    checks++;
    if (passes_m[index] != 65535 || fails_m[index] != 65535) fail("model did not saturate");
    cycle = cycle + 1;
    sweep(1'b1);
    check_sweep("saturated");
    check_record("saturated");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < Entries; i++) begin
      pass_cycle_m[i] = '0;
      passes_m[i] = 0;
      fails_m[i] = 0;
    end
    for (int j = 0; j < NumJobs; j++) begin
      plan_planned[j] = 1'b0;
      plan_weight[j] = '0;
      plan_interval[j] = '0;
      plan_home[j] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) next_clock();
    idle(4);

    test_registers();
    test_overdue_directed();
    test_close_sweeps();
    test_random_cycles(30);
    test_selected_follows();
    test_march_yield();
    test_saturation();
    test_random_cycles(6);
    check_ecc_counts("end");

    $display("%0d checks, %0d errors, %0d overdue interrupts, longest window wait %0d clocks",
             checks, errors, irq_seen, longest_wait);
    print_verdict();
    $finish;
  end

endmodule
