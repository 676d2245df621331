module tb_diag_sched;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'hD1A6_0001;
  localparam int unsigned WatchdogClocks = 3_000_000;
  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned PulseAnswerLimit = 400;

  // documented fit rule: budget plus three clocks within the idle clocks left at the decision
  localparam int unsigned FitMargin = 3;

  // documented sweep time: the last of the 128 entries is answered 131 clocks after the
  // boundary when the table answers every read in two clocks, as the register file does
  localparam int unsigned RegfileReadClocks = 2;
  localparam int unsigned SweepClocksMax = 131;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // stimulus
  logic cfg_boundary = 1'b0;
  logic idle = 1'b0;
  logic [31:0] idle_left = '0;
  logic jobs_commit = 1'b0;
  logic jtab_rvalid = 1'b0;
  job_entry_t jtab_rdata = '0;
  logic jtab_uncorr = 1'b0;
  logic selftest_done = 1'b0;
  job_result_e selftest_result = JR_PASS;
  logic [1:0] selftest_chan = '0;
  logic march_done = 1'b0;
  job_result_e march_result = JR_PASS;
  logic [1:0] march_chan = '0;
  logic crc_done = 1'b0;
  job_result_e crc_result = JR_PASS;
  logic [1:0] crc_chan = '0;
  logic loop_done = 1'b0;
  job_result_e loop_result = JR_PASS;
  logic [1:0] loop_chan = '0;
  logic [NumChan-1:0] loop_busy = '0;
  job_report_t loop_report = '0;
  logic pulse_done = 1'b0;
  job_result_e pulse_result = JR_PASS;
  win_req_t win_req = '0;
  logic standby = 1'b0;
  pair_role_e out_role = ROLE_ALONE;

  // results
  logic jtab_re;
  logic [JobIndexWidth-1:0] jtab_addr;
  job_entry_t exec_entry;
  logic [JobIndexWidth-1:0] exec_job;
  logic [11:0] exec_budget_left;
  logic selftest_start;
  logic march_start;
  logic crc_start;
  logic loop_start;
  logic loop_report_ready;
  logic pulse_arm;
  pulse_cmd_t pulse_cmd;
  job_report_t job_report;
  job_plan_t job_plan;
  logic plan_done;
  win_rsp_t win_rsp;
  logic [NumIrq-1:0] irq;
  logic event_valid;
  event_req_t event_out;
  logic skip_pulse;
  logic skip_loopback;

  ery_diag_sched dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_boundary_i     (cfg_boundary),
      .idle_i             (idle),
      .idle_left_i        (idle_left),
      .jobs_commit_i      (jobs_commit),
      .standby_i          (standby),
      .out_role_i         (out_role),
      .skip_pulse_o       (skip_pulse),
      .skip_loopback_o    (skip_loopback),
      .jtab_re_o          (jtab_re),
      .jtab_addr_o        (jtab_addr),
      .jtab_rvalid_i      (jtab_rvalid),
      .jtab_rdata_i       (jtab_rdata),
      .jtab_uncorr_i      (jtab_uncorr),
      .exec_entry_o       (exec_entry),
      .exec_job_o         (exec_job),
      .exec_budget_left_o (exec_budget_left),
      .selftest_start_o   (selftest_start),
      .selftest_done_i    (selftest_done),
      .selftest_result_i  (selftest_result),
      .selftest_chan_i    (selftest_chan),
      .march_start_o      (march_start),
      .march_done_i       (march_done),
      .march_result_i     (march_result),
      .march_chan_i       (march_chan),
      .crc_start_o        (crc_start),
      .crc_done_i         (crc_done),
      .crc_result_i       (crc_result),
      .crc_chan_i         (crc_chan),
      .loop_start_o       (loop_start),
      .loop_done_i        (loop_done),
      .loop_result_i      (loop_result),
      .loop_chan_i        (loop_chan),
      .loop_busy_i        (loop_busy),
      .loop_report_i      (loop_report),
      .loop_report_ready_o(loop_report_ready),
      .pulse_arm_o        (pulse_arm),
      .pulse_cmd_o        (pulse_cmd),
      .pulse_done_i       (pulse_done),
      .pulse_result_i     (pulse_result),
      .job_report_o       (job_report),
      .job_plan_o         (job_plan),
      .plan_done_o        (plan_done),
      .win_req_i          (win_req),
      .win_rsp_o          (win_rsp),
      .irq_o              (irq),
      .event_valid_o      (event_valid),
      .event_o            (event_out)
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

  // --------------------------------------------------------------------------------------------
  // model of the specification

  function automatic bit runnable(job_type_e jtype);
    return jtype == JOB_PULSE || jtype == JOB_SELFTEST || jtype == JOB_MARCH ||
        jtype == JOB_CFG_CRC || jtype == JOB_LOOPBACK;
  endfunction

  function automatic logic [1:0] home(job_entry_t entry);
    if (entry.jtype == JOB_LOOPBACK) return entry.target[1:0];
    if (entry.jtype == JOB_MARCH && entry.target < 8'd4) return entry.target[1:0];
    return 2'd0;
  endfunction

  job_entry_t table_m[NumJobs];
  job_entry_t table_next[NumJobs];

  function automatic job_entry_t job_entry(
      logic [3:0] weight, logic [11:0] budget, logic [15:0] interval, logic [15:0] param,
      logic [7:0] target, logic [3:0] reserved, job_type_e jtype);
    job_entry_t entry;
    entry.weight   = weight;
    entry.budget   = budget;
    entry.interval = interval;
    entry.param    = param;
    entry.target   = target;
    entry.reserved = reserved;
    entry.jtype    = jtype;
    return entry;
  endfunction

  // cycles are counted in boundaries; reset counts as boundary 0
  int unsigned boundaries = 0;
  int unsigned dispatched_at[NumJobs];

  // due jobs of the current cycle, in table order, and the one being handled
  int due_queue[$];

  // printed by hand, since Icarus cannot print a queue with %p
  function automatic string due_list();
    string text;
    text = "'{";
    for (int i = 0; i < due_queue.size(); i++) begin
      text = {text, (i == 0) ? "" : ", ", $sformatf("%0d", due_queue[i])};
    end
    return {text, "}"};
  endfunction
  bit head_fetched;
  int unsigned head_fetch_time;
  bit head_fetch_uncorr;
  bit head_started;

  // counters
  int unsigned runs_m = 0;
  int unsigned pass_m = 0;
  int unsigned fail_m = 0;
  int unsigned overrun_m = 0;
  int unsigned not_run_m = 0;
  int fail_job_m = 0;
  int overrun_job_m = 0;
  int last_dispatch_m = 0;
  logic [15:0] sweep_idle_m = '0;

  // A WIN_OPEN swapped at a boundary reaches the idle count two clocks later, so DIAG_STATUS is
  // compared from then on.
  int unsigned sweep_idle_at = 0;

  // coverage
  int fit_not_run = 0;
  int busy_not_run = 0;
  int flush_not_run = 0;
  int uncorr_not_run = 0;
  int pulse_skips = 0;
  int loop_skips = 0;
  int dispatched_count = 0;
  int pulse_finals = 0;
  int loop_finals = 0;
  int commits = 0;
  int sweeps = 0;
  int plan_entries = 0;
  int plan_dones = 0;

  // histories of the last clocks, by sample number
  bit idle_h[HistoryDepth];
  int unsigned left_h[HistoryDepth];
  bit pulse_busy_h[HistoryDepth];
  logic [NumChan-1:0] loop_busy_h[HistoryDepth];
  bit standby_h[HistoryDepth];
  bit pulse_hold_h[HistoryDepth];

  // skip pulses expected with the report of this clock
  bit skip_pulse_m;
  bit skip_loop_m;

  function automatic int slot(int unsigned t);
    return int'(t % HistoryDepth);
  endfunction

  // --------------------------------------------------------------------------------------------
  // cycle timing, controlled by the scenario

  int unsigned next_boundary = 200;
  int unsigned boundary_at = 0;
  int unsigned open_at = 0;
  int idle_lo = 1500;
  int idle_hi = 2500;
  int gap_min = 3000;
  bit commit_next = 1'b0;
  int unsigned commit_at = 0;

  // WIN_OPEN committed at the next boundary less the one in use. The cycle sequencer forms the
  // count of the boundary clock and of the clock after it with the old value, because the core
  // bank swaps on the clock after the boundary.
  int open_shift = 0;
  int boundary_shift = 0;
  int uncorr_rate = 0;

  // With pair_gap set, boundaries come in pairs: the first with no idle time, the second
  // pair_gap clocks after it, as when an evaluation waits for the boundary before it.
  int pair_gap = 0;
  bit pair_second = 1'b0;

  // table port: reads in flight, answered in order, by the clock of their answer
  int read_queue_addr[$];
  bit read_queue_sweep[$];
  int unsigned read_queue_at[$];
  bit read_sweep;
  int read_addr;
  int unsigned read_last_at = 0;
  int sweep_count = 128;

  // Rounds with fixed_latency set answer every read in two clocks and measure the sweep; the
  // others draw 1 to 3 clocks with some longer holds, so the in-flight limit is reached.
  bit fixed_latency = 1'b1;
  int unsigned sweep_boundary_at = 0;
  bit sweep_fixed = 1'b0;
  bit sweep_started = 1'b0;
  int unsigned sweep_clocks_max = 0;
  int fixed_sweeps = 0;
  int limit_stalls = 0;

  // expected plan entries by sample, as a list of sample and entry pairs because Icarus has
  // no associative arrays and no queues of structs
  int unsigned plan_expect_at[$];
  logic [$bits(job_plan_t)-1:0] plan_expect[$];

  function automatic int plan_expect_find(int unsigned at);
    for (int i = 0; i < plan_expect_at.size(); i++) begin
      if (plan_expect_at[i] == at) return i;
    end
    return -1;
  endfunction

  task automatic plan_expect_put(int unsigned at, job_plan_t plan);
    int index;
    index = plan_expect_find(at);
    if (index < 0) begin
      plan_expect_at.push_back(at);
      plan_expect.push_back(plan);
    end else begin
      plan_expect[index] = plan;
    end
  endtask
  int unsigned plan_done_expect = 0;

  // running executor of the bench
  bit exec_running = 1'b0;
  int unsigned exec_start_time;
  int exec_budget;
  int unsigned exec_done_at;
  job_result_e exec_result_pick;
  job_type_e exec_type;
  logic [1:0] exec_chan;

  // expected main report at one sample
  bit main_expect_valid = 1'b0;
  int unsigned main_expect_at;
  job_report_t main_expect;
  job_type_e main_expect_type;

  // pulse model
  bit pulse_flag = 1'b0;
  bit pulse_answer_pending = 1'b0;
  int unsigned pulse_answer_at;
  job_result_e pulse_answer_pick;
  int pulse_job_m;
  bit pulse_final_pending = 1'b0;
  int unsigned pulse_final_since;
  job_result_e pulse_final_m;
  int pulse_late_rate = 10;

  // loopback model
  bit loop_queued[NumChan];
  int unsigned loop_final_at[NumChan];
  job_result_e loop_final_pick[NumChan];
  int loop_job_m[NumChan];
  bit loop_offer = 1'b0;
  int loop_offer_chan;
  bit loop_expect_valid = 1'b0;
  int unsigned loop_expect_at;
  job_report_t loop_expect;

  function automatic job_result_e pick_result();
    int draw;
    draw = int'($urandom_range(99));
    if (draw < 50) return JR_PASS;
    if (draw < 75) return JR_FAIL;
    return JR_OVERRUN;
  endfunction

  function automatic bit fits_at(int unsigned t, int budget);
    return idle_h[slot(t)] && (budget + FitMargin <= left_h[slot(t)]);
  endfunction

  task automatic count_report(job_report_t report, job_type_e jtype);
    case (report.result)
      JR_PASS: pass_m++;
      JR_FAIL: begin
        fail_m++;
        fail_job_m = int'(report.job);
      end
      JR_OVERRUN: begin
        overrun_m++;
        overrun_job_m = int'(report.job);
      end
      default: not_run_m++;
    endcase
    if (report.result == JR_FAIL || report.result == JR_OVERRUN) begin
      if (!event_valid || event_out.etype != EV_DIAG_FAIL ||
          event_out.aux != ((report.result == JR_FAIL) ? 6'd1 : 6'd2) ||
          event_out.data != {20'h0, 4'(jtype), 1'b0, 7'(report.job)}) begin
        fail($sformatf("event %p for report %p of type %0d", event_out, report, jtype));
      end
    end
  endtask

  // a due job at the head of the queue is answered without a start
  task automatic head_report(job_report_t report);
    int job;
    job_entry_t entry;
    int unsigned decide;
    bit pulse_busy;
    bit loop_busy_now;
    if (due_queue.size() == 0) begin
      fail($sformatf("report %p with no due job", report));
      return;
    end
    job   = due_queue[0];
    entry = table_m[job];
    if (int'(report.job) != job || report.chan != home(entry)) begin
      fail($sformatf("report %p, expected job %0d channel %0d", report, job, home(entry)));
    end
    if (report.result == JR_NOT_RUN) begin
      decide = now - 1;
      pulse_busy = entry.jtype == JOB_PULSE && pulse_busy_h[slot(decide)];
      loop_busy_now = entry.jtype == JOB_LOOPBACK && loop_busy_h[slot(decide)][entry.target[1:0]];
      if (head_fetched && head_fetch_time == decide && head_fetch_uncorr) begin
        uncorr_not_run++;
      end else if (head_fetched && head_fetch_time == decide && entry.jtype == JOB_PULSE &&
                   pulse_hold_h[slot(
              decide
          )]) begin
        pulse_skips++;
        skip_pulse_m = 1'b1;
      end else if (head_fetched && head_fetch_time == decide && entry.jtype == JOB_LOOPBACK &&
                   standby_h[slot(
              decide
          )]) begin
        loop_skips++;
        skip_loop_m = 1'b1;
      end else if (!idle_h[slot(decide)]) begin
        flush_not_run++;
      end else if (!fits_at(decide, int'(entry.budget))) begin
        fit_not_run++;
      end else if (pulse_busy || loop_busy_now) begin
        busy_not_run++;
      end else begin
        fail($sformatf(
             "job %0d reported not run although budget %0d fits %0d idle clocks",
             job,
             entry.budget,
             left_h[slot(
                 decide
             )]
             ));
      end
    end else if (report.result == JR_OVERRUN && entry.jtype == JOB_PULSE && entry.budget == 0) begin
      // a pulse job of budget zero starts unseen and overruns at once
      if (!fits_at(now - 3, 0)) begin
        fail($sformatf("pulse job %0d started outside the fit rule", job));
      end
      dispatched_at[job] = boundaries;
      runs_m++;
      last_dispatch_m = job;
      dispatched_count++;
    end else begin
      fail($sformatf("unexpected report %p for due job %0d", report, job));
    end
    void'(due_queue.pop_front());
    head_fetched = 1'b0;
    head_started = 1'b0;
    count_report(report, entry.jtype);
  endtask

  // --------------------------------------------------------------------------------------------
  // monitor and reactive drivers, sampled at every clock edge

  int plan_index;

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      read_queue_addr.delete();
      read_queue_sweep.delete();
      read_queue_at.delete();
      due_queue.delete();
      exec_running = 1'b0;
      main_expect_valid = 1'b0;
      pulse_flag = 1'b0;
      pulse_answer_pending = 1'b0;
      pulse_final_pending = 1'b0;
      loop_offer = 1'b0;
      loop_expect_valid = 1'b0;
      for (int c = 0; c < NumChan; c++) loop_queued[c] = 1'b0;
      for (int j = 0; j < NumJobs; j++) dispatched_at[j] = 0;
      boundaries  = 0;
      sweep_count = 128;
    end else begin
      bit pulse_final_now;
      bit report_taken;
      int starts;

      idle_h[slot(now)] = idle;
      left_h[slot(now)] = idle_left;
      loop_busy_h[slot(now)] = loop_busy;
      standby_h[slot(now)] = standby;
      pulse_hold_h[slot(now)] = standby || out_role == ROLE_STANDBY;
      skip_pulse_m = 1'b0;
      skip_loop_m = 1'b0;

      // interrupts follow the report of the same clock
      if (irq[IrqOverrun] != (job_report.valid && job_report.result == JR_OVERRUN) ||
          irq[IrqJobFail] != (job_report.valid && job_report.result == JR_FAIL) ||
          (irq & ~((1 << IrqOverrun) | (1 << IrqJobFail))) != '0) begin
        fail($sformatf("interrupts %b for report %p", irq, job_report));
      end
      if (event_valid && !(job_report.valid &&
                           (job_report.result == JR_FAIL || job_report.result == JR_OVERRUN))) begin
        fail("event without a failed report");
      end

      // boundary: the previous walk has ended
      if (cfg_boundary) begin
        if (due_queue.size() != 0 || exec_running) begin
          fail($sformatf("boundary with %0d due jobs left", due_queue.size()));
        end
        boundaries++;
        sweep_count       = 0;
        sweep_boundary_at = now;
        sweep_fixed       = 1'b1;
        sweep_started     = 1'b0;
        sweep_idle_m      = !idle ? 16'h0 : sat16(open_at - now);
        sweep_idle_at     = now + 2;
        sweeps++;
      end

      // a commit restarts every age from the boundary of its swap
      if (jobs_commit) begin
        for (int j = 0; j < NumJobs; j++) dispatched_at[j] = boundaries;
        commits++;
      end

      // plan
      plan_index = plan_expect_find(now);
      if (plan_index >= 0) begin
        if (job_plan != job_plan_t'(plan_expect[plan_index])) begin
          fail($sformatf("plan %p, expected %p", job_plan, job_plan_t'(plan_expect[plan_index])));
        end
        plan_expect_at.delete(plan_index);
        plan_expect.delete(plan_index);
      end else if (job_plan.valid) begin
        fail($sformatf("unexpected plan %p", job_plan));
      end
      if (plan_done != (plan_done_expect == now)) begin
        fail("plan_done out of place");
      end
      if (job_plan.valid) plan_entries++;
      if (plan_done) plan_dones++;

      // table port answers
      if (jtab_rvalid) begin
        job_entry_t entry;
        if (read_queue_addr.size() == 0) begin
          fail("table answer without a read");
        end else begin
          read_addr  = read_queue_addr.pop_front();
          read_sweep = read_queue_sweep.pop_front();
          void'(read_queue_at.pop_front());
        end
        entry = table_m[read_addr];
        if (read_sweep) begin
          job_plan_t plan;
          if (!jtab_uncorr && runnable(
                  entry.jtype
              ) && entry.interval != 0 &&
                  boundaries - dispatched_at[read_addr] >= entry.interval) begin
            due_queue.push_back(read_addr);
          end
          plan          = '0;
          plan.valid    = 1'b1;
          plan.job      = 7'(read_addr);
          plan.planned  = !jtab_uncorr && entry.interval != 0 && entry.weight != 0;
          plan.weight   = entry.weight;
          plan.interval = entry.interval;
          plan.home     = home(entry);
          plan_expect_put(now + 1, plan);
          if (read_addr == NumJobs - 1) begin
            plan_done_expect = now + 2;
            if (sweep_fixed) begin
              if (now - sweep_boundary_at > SweepClocksMax) begin
                fail($sformatf("sweep took %0d clocks", now - sweep_boundary_at));
              end
              if (now - sweep_boundary_at > sweep_clocks_max) begin
                sweep_clocks_max = now - sweep_boundary_at;
              end
              fixed_sweeps++;
            end
          end
        end else begin
          head_fetched      = 1'b1;
          head_fetch_time   = now;
          head_fetch_uncorr = jtab_uncorr;
        end
      end
      // starts
      starts = int'(selftest_start) + int'(march_start) + int'(crc_start) + int'(loop_start) +
          int'(pulse_arm);
      if (starts > 1) begin
        fail("two executors started");
      end
      if (starts == 1) begin
        int job;
        job_entry_t entry;
        job_type_e seen;
        seen = job_type_e'(selftest_start ? JOB_SELFTEST : march_start ? JOB_MARCH :
            crc_start ? JOB_CFG_CRC : loop_start ? JOB_LOOPBACK : JOB_PULSE);
        if (due_queue.size() == 0 || !head_fetched || head_started) begin
          fail("start with no fetched due job");
        end else begin
          job   = due_queue[0];
          entry = table_m[job];
          if (entry.jtype != seen || exec_entry != entry || int'(exec_job) != job ||
              exec_budget_left != entry.budget) begin
            fail($sformatf("start of type %0d for job %0d %p", seen, job, exec_entry));
          end
          if (!fits_at(now - 1, int'(entry.budget)) || exec_running) begin
            fail($sformatf(
                 "job %0d started with budget %0d and %0d idle clocks",
                 job,
                 entry.budget,
                 left_h[slot(
                     now-1
                 )]
                 ));
          end
          if ((seen == JOB_PULSE && pulse_hold_h[slot(
                  now-1
              )]) || (seen == JOB_LOOPBACK && standby_h[slot(
                  now-1
              )])) begin
            fail($sformatf("job %0d of type %0d started while STANDBY or settling", job, seen));
          end
          if (now + 32'(entry.budget) + 1 >= open_at || now < boundary_at) begin
            fail($sformatf("job %0d may run past the window opening", job));
          end
          dispatched_at[job] = boundaries;
          runs_m++;
          last_dispatch_m = job;
          dispatched_count++;
          head_started = 1'b1;
          exec_running = 1'b1;
          exec_start_time = now;
          exec_budget = int'(entry.budget);
          exec_type = entry.jtype;
          exec_chan = home(entry);
          if (seen == JOB_PULSE) begin
            pulse_cmd_t expect_cmd;
            expect_cmd       = '0;
            expect_cmd.valid = 1'b1;
            expect_cmd.group = entry.target[4:0];
            expect_cmd.mask  = entry.target[7] ? {entry.param, 16'h0} : {16'h0, entry.param};
            if (pulse_cmd != expect_cmd || entry.budget == 0) begin
              fail($sformatf("pulse command %p, expected %p", pulse_cmd, expect_cmd));
            end
            exec_done_at = now + 1;
            exec_result_pick = JR_PASS;
            pulse_job_m = job;
            pulse_answer_pending = 1'b1;
            pulse_answer_pick = job_result_e'(($urandom_range(2) == 0) ? JR_PASS :
                                              ($urandom_range(1) == 0) ? JR_FAIL : JR_NOT_RUN);
            pulse_answer_at = ($urandom_range(99) < pulse_late_rate) ?
                now + $urandom_range(2000, 5000) : now + $urandom_range(2, 300);
          end else if (seen == JOB_LOOPBACK) begin
            exec_done_at = now + 1;
            exec_result_pick = job_result_e'((entry.budget == 0) ? JR_OVERRUN : JR_PASS);
          end else begin
            exec_done_at = now + $urandom_range(1, exec_budget + 1);
            exec_result_pick = pick_result();
          end
        end
      end

      // executor budget and answer
      if (exec_running) begin
        int unsigned used;
        used = now - exec_start_time;
        if (int'(exec_budget_left) != ((used >= exec_budget) ? 0 : exec_budget - used)) begin
          fail($sformatf(
               "budget left %0d after %0d of %0d clocks", exec_budget_left, used, exec_budget));
        end
        if (!idle) begin
          fail("executor running outside idle time");
        end
        if (now == exec_done_at) begin
          int job;
          job = due_queue[0];
          exec_running = 1'b0;
          if (exec_type == JOB_LOOPBACK && exec_result_pick == JR_PASS) begin
            int c;
            c = int'(exec_chan);
            loop_queued[c] = 1'b1;
            loop_job_m[c] = job;
            loop_final_pick[c] = job_result_e'(($urandom_range(2) == 0) ? JR_FAIL : JR_PASS);
            loop_final_at[c] = ($urandom_range(99) < 15) ? now + $urandom_range(3000, 6000) :
                now + $urandom_range(1, 600);
          end
          if (!((exec_type == JOB_LOOPBACK || exec_type == JOB_PULSE) &&
                exec_result_pick == JR_PASS)) begin
            main_expect_valid  = 1'b1;
            main_expect_at     = now + 1;
            main_expect        = '0;
            main_expect.valid  = 1'b1;
            main_expect.job    = 7'(job);
            main_expect.chan   = exec_chan;
            main_expect.result = exec_result_pick;
            main_expect_type   = exec_type;
          end
          void'(due_queue.pop_front());
          head_fetched = 1'b0;
          head_started = 1'b0;
        end
      end

      // reports
      pulse_final_now = 1'b0;
      if (job_report.valid) begin
        report_taken = 1'b0;
        if (main_expect_valid && main_expect_at == now) begin
          if (job_report != main_expect) begin
            fail($sformatf("report %p, expected %p", job_report, main_expect));
          end
          count_report(job_report, main_expect_type);
          main_expect_valid = 1'b0;
          report_taken = 1'b1;
        end else if (pulse_final_pending && int'(job_report.job) == pulse_job_m &&
                     job_report.chan == 2'd0 && job_report.result == pulse_final_m) begin
          pulse_final_pending = 1'b0;
          pulse_final_now = 1'b1;
          pulse_finals++;
          count_report(job_report, JOB_PULSE);
          report_taken = 1'b1;
        end else if (loop_expect_valid && loop_expect_at == now) begin
          if (job_report != loop_expect) begin
            fail($sformatf("report %p, expected loopback %p", job_report, loop_expect));
          end
          loop_expect_valid = 1'b0;
          loop_finals++;
          count_report(job_report, JOB_LOOPBACK);
          report_taken = 1'b1;
        end
        if (!report_taken) begin
          head_report(job_report);
        end
      end
      if (skip_pulse != skip_pulse_m || skip_loopback != skip_loop_m) begin
        fail($sformatf(
             "skip pulses %b %b, expected %b %b",
             skip_pulse,
             skip_loopback,
             skip_pulse_m,
             skip_loop_m
             ));
      end
      if (main_expect_valid && main_expect_at <= now) begin
        fail($sformatf("missing report %p", main_expect));
        main_expect_valid = 1'b0;
      end
      if (loop_expect_valid && loop_expect_at <= now) begin
        fail($sformatf("missing loopback report %p", loop_expect));
        loop_expect_valid = 1'b0;
      end
      if (pulse_final_pending && now - pulse_final_since > PulseAnswerLimit) begin
        fail("pulse answer never reported");
        pulse_final_pending = 1'b0;
      end

      // pulse executor busy from the arm to its final report
      pulse_busy_h[slot(now)] = pulse_flag && !pulse_final_now;
      if (pulse_final_now) pulse_flag = 1'b0;
      if (pulse_arm) pulse_flag = 1'b1;

      // loopback report handshake
      if (loop_offer && loop_report_ready) begin
        loop_expect_valid            = 1'b1;
        loop_expect_at               = now + 1;
        loop_expect                  = loop_report;
        loop_offer                   = 1'b0;
        loop_queued[loop_offer_chan] = 1'b0;
      end

      // table reads, after the reports of this clock
      // A sweep must read on every clock unless the reads in flight, counted before the answer
      // of this clock, are at the limit.
      if (sweep_started && sweep_count < NumJobs && !jtab_re) begin
        if (read_queue_addr.size() + int'(jtab_rvalid) < JobReadsInFlight) begin
          fail($sformatf(
               "sweep paused at job %0d with %0d reads in flight",
               sweep_count,
               read_queue_addr.size()
               ));
        end else begin
          limit_stalls++;
        end
      end
      if (jtab_re) begin
        bit sweep_read;
        int unsigned answer_at;
        if (read_queue_addr.size() >= JobReadsInFlight) begin
          fail($sformatf("table read with %0d reads in flight", read_queue_addr.size()));
        end
        sweep_read = sweep_count < NumJobs;
        if (sweep_read) begin
          sweep_started = 1'b1;
          if (int'(jtab_addr) != sweep_count) begin
            fail($sformatf("sweep read of job %0d, expected %0d", jtab_addr, sweep_count));
          end
          sweep_count++;
          if (!fixed_latency) sweep_fixed = 1'b0;
        end else begin
          if (read_queue_addr.size() != 0) begin
            fail("fetch with a table read in flight");
          end
          if (due_queue.size() == 0 || int'(jtab_addr) != due_queue[0] || head_fetched) begin
            fail($sformatf(
                 "fetch of job %0d out of order, due %s, fetched %0b",
                 jtab_addr,
                 due_list(),
                 head_fetched
                 ));
          end
        end
        if (fixed_latency) begin
          answer_at = now + RegfileReadClocks;
        end else if ($urandom_range(99) < 5) begin
          answer_at = now + $urandom_range(4, 12);
        end else begin
          answer_at = now + $urandom_range(1, 3);
        end
        if (answer_at <= read_last_at) answer_at = read_last_at + 1;
        read_last_at = answer_at;
        read_queue_addr.push_back(int'(jtab_addr));
        read_queue_sweep.push_back(sweep_read);
        read_queue_at.push_back(answer_at);
      end

      // ------------------------------------------------------------------------------------------
      // inputs of the next clock
      begin
        int unsigned t;
        logic [NumChan-1:0] busy_next;
        t = now + 1;

        cfg_boundary <= 1'b0;
        jobs_commit  <= t == commit_at;
        if (t == next_boundary) begin
          int idle_len;
          cfg_boundary <= 1'b1;
          boundary_at = t;
          idle_len = int'($urandom_range(idle_hi, idle_lo));
          if (pair_gap != 0 && !pair_second) idle_len = 0;
          open_at = t + idle_len;
          boundary_shift = open_shift;
          next_boundary = t + ((idle_len + 900 > gap_min) ? idle_len + 900 : gap_min) +
              $urandom_range(0, 200);
          if (pair_gap != 0 && !pair_second) next_boundary = t + pair_gap;
          pair_second = pair_gap != 0 && !pair_second;
          // the register file reports the swap on the clock after the boundary
          if (commit_next) begin
            commit_at   = t + 1;
            commit_next = 1'b0;
            for (int j = 0; j < NumJobs; j++) table_m[j] = table_next[j];
          end
        end
        if (t >= boundary_at && t < open_at) begin
          idle      <= 1'b1;
          idle_left <= 32'(open_at - t);
          if (t < boundary_at + 2) begin
            idle_left <= 32'(int'(open_at - t) - boundary_shift);
          end
        end else begin
          idle      <= 1'b0;
          idle_left <= $urandom;
        end

        jtab_rvalid <= 1'b0;
        jtab_rdata  <= job_entry_t'({$urandom, $urandom});
        jtab_uncorr <= 1'b0;
        if (read_queue_at.size() != 0 && read_queue_at[0] == t) begin
          jtab_rvalid <= 1'b1;
          jtab_rdata  <= table_m[read_queue_addr[0]];
          jtab_uncorr <= ($urandom_range(99) < uncorr_rate);
        end

        selftest_done <= 1'b0;
        march_done    <= 1'b0;
        crc_done      <= 1'b0;
        loop_done     <= 1'b0;
        if (exec_running && exec_done_at == t) begin
          case (exec_type)
            JOB_SELFTEST: begin
              selftest_done   <= 1'b1;
              selftest_result <= exec_result_pick;
              selftest_chan   <= exec_chan;
            end
            JOB_MARCH: begin
              march_done   <= 1'b1;
              march_result <= exec_result_pick;
              march_chan   <= exec_chan;
            end
            JOB_CFG_CRC: begin
              crc_done   <= 1'b1;
              crc_result <= exec_result_pick;
              crc_chan   <= exec_chan;
            end
            JOB_LOOPBACK: begin
              loop_done   <= 1'b1;
              loop_result <= exec_result_pick;
              loop_chan   <= exec_chan;
            end
            default: ;
          endcase
        end

        pulse_done <= 1'b0;
        if (pulse_answer_pending && pulse_answer_at == t) begin
          pulse_done   <= 1'b1;
          pulse_result <= pulse_answer_pick;
          pulse_answer_pending = 1'b0;
          pulse_final_pending  = 1'b1;
          pulse_final_since    = t;
          pulse_final_m        = pulse_answer_pick;
        end

        // one loopback answer offered at a time, lowest channel first
        if (!loop_offer) begin
          for (int c = NumChan - 1; c >= 0; c--) begin
            if (loop_queued[c] && loop_final_at[c] <= t) begin
              loop_offer = 1'b1;
              loop_offer_chan = c;
            end
          end
        end
        loop_report <= '0;
        if (loop_offer) begin
          job_report_t offer;
          offer        = '0;
          offer.valid  = 1'b1;
          offer.job    = 7'(loop_job_m[loop_offer_chan]);
          offer.chan   = 2'(loop_offer_chan);
          offer.result = loop_final_pick[loop_offer_chan];
          loop_report <= offer;
        end
        for (int c = 0; c < NumChan; c++) busy_next[c] = loop_queued[c];
        loop_busy <= busy_next;
      end
    end
  end

  // --------------------------------------------------------------------------------------------
  // scenario

  task automatic clock(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic job_entry_t random_job(int type_rate);
    job_entry_t entry;
    entry = '0;
    entry.jtype = job_type_e
        '(($urandom_range(99) < type_rate) ? $urandom_range(1, 5) : $urandom_range(0, 15));
    entry.target = 8'($urandom);
    entry.param = 16'($urandom);
    entry.interval = ($urandom_range(9) == 0) ? 16'h0 : 16'($urandom_range(1, 4));
    entry.weight = 4'($urandom);
    entry.budget = ($urandom_range(9) == 0) ? 12'($urandom_range(0, 2)) :
        12'($urandom_range(1, 700));
    if (entry.jtype == JOB_MARCH) entry.target = 8'($urandom_range(0, 11));
    return entry;
  endfunction

  task automatic commit_table();
    commit_next = 1'b1;
    while (commit_next) clock();
  endtask

  task automatic wait_cycles(int n);
    repeat (n) begin
      while (!cfg_boundary) clock();
      clock();
    end
  endtask

  task automatic read_register(int index, logic [31:0] expected, bit check_value);
    win_req       = '0;
    win_req.valid = 1'b1;
    win_req.index = 6'(index);
    #1;
    if (!win_rsp.ready || win_rsp.err != (index > 5)) begin
      fail($sformatf("window read of %0d: ready %0b err %0b", index, win_rsp.ready, win_rsp.err));
    end
    if (check_value && win_rsp.rdata != expected) begin
      fail($sformatf("register %0d reads %08x, expected %08x", index, win_rsp.rdata, expected));
    end
    clock();
    win_req = '0;
  endtask

  function automatic logic [15:0] sat16(int unsigned value);
    return (value > 16'hFFFF) ? 16'hFFFF : 16'(value);
  endfunction

  task automatic check_registers();
    while (due_queue.size() != 0 || exec_running || job_report.valid || now < sweep_idle_at) begin
      clock();
    end
    read_register(0, {8'h0, sweep_idle_m, 7'(last_dispatch_m), 1'b0}, 1'b1);
    read_register(1, runs_m, 1'b1);
    read_register(2, {9'h0, 7'(overrun_job_m), sat16(overrun_m)}, 1'b1);
    read_register(3, {9'h0, 7'(fail_job_m), sat16(fail_m)}, 1'b1);
    read_register(4, {16'h0, sat16(not_run_m)}, 1'b1);
    read_register(5, pass_m, 1'b1);
    read_register(6, '0, 1'b0);
    read_register(63, '0, 1'b0);
    win_req       = '0;
    win_req.valid = 1'b1;
    win_req.write = 1'b1;
    win_req.index = 6'd1;
    #1;
    if (!win_rsp.ready || !win_rsp.err) begin
      fail("write to a read-only register accepted");
    end
    clock();
    win_req = '0;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed_value)) begin
      seed_value = seed_value ^ Seed;
    end
    void'($urandom(seed_value));
    for (int j = 0; j < NumJobs; j++) begin
      table_m[j] = '0;
      table_next[j] = '0;
    end

    clock(4);
    rst_n = 1'b1;
    clock();

    // reset table: nothing due, the plan still lists every job
    wait_cycles(2);

    // directed table: intervals, the idle-time rule and table order
    idle_lo = 1000;
    idle_hi = 1000;
    for (int j = 0; j < NumJobs; j++) table_next[j] = '0;
    table_next[2]  = job_entry(4'd3, 12'd600, 16'd1, 16'h0, 8'd0, 4'h0, JOB_SELFTEST);
    table_next[5]  = job_entry(4'd1, 12'd600, 16'd1, 16'h0, 8'd4, 4'h0, JOB_MARCH);
    table_next[9]  = job_entry(4'd2, 12'd200, 16'd2, 16'h0, 8'd1, 4'h0, JOB_CFG_CRC);
    table_next[17] = job_entry(4'd1, 12'd5, 16'd3, 16'h0, 8'd2, 4'h0, JOB_LOOPBACK);
    table_next[30] = job_entry(4'd1, 12'd1, 16'd1, 16'hA5A5, 8'h93, 4'h0, JOB_PULSE);
    table_next[40] = job_entry(4'd1, 12'd9, 16'd1, 16'h0, 8'd0, 4'h0, JOB_NONE);
    table_next[41] = job_entry(4'd1, 12'd9, 16'd1, 16'h0, 8'd0, 4'h0, job_type_e'(4'd9));
    commit_table();
    wait_cycles(12);
    check_registers();

    // DR-5: a pulse job every cycle with a budget of one clock never overruns
    begin
      int unsigned overruns_before;
      int finals_before;
      pulse_late_rate = 0;
      for (int j = 0; j < NumJobs; j++) table_next[j] = '0;
      table_next[0] = job_entry(4'd1, 12'd1, 16'd1, 16'h00FF, 8'h05, 4'h0, JOB_PULSE);
      commit_table();
      overruns_before = overrun_m;
      finals_before   = pulse_finals;
      wait_cycles(20);
      if (overrun_m != overruns_before || pulse_finals < finals_before + 18) begin
        fail($sformatf(
             "pulse jobs: %0d overruns, %0d answers",
             overrun_m - overruns_before,
             pulse_finals - finals_before
             ));
      end
      pulse_late_rate = 10;
    end

    // pairing: pulse jobs skipped while a claim settles, pulse and loopback jobs while STANDBY,
    // and both run again once PRIMARY
    begin
      int pulse_before;
      int loop_before;
      int unsigned runs_before;
      pulse_late_rate = 0;
      for (int j = 0; j < NumJobs; j++) table_next[j] = '0;
      table_next[3]  = job_entry(4'd1, 12'd1, 16'd1, 16'h0F0F, 8'h02, 4'h0, JOB_PULSE);
      table_next[7]  = job_entry(4'd1, 12'd5, 16'd1, 16'h0, 8'd1, 4'h0, JOB_LOOPBACK);
      table_next[11] = job_entry(4'd1, 12'd50, 16'd1, 16'h0, 8'd0, 4'h0, JOB_SELFTEST);
      commit_table();
      wait_cycles(2);
      standby = 1'b1;
      out_role = ROLE_STANDBY;
      pulse_before = pulse_skips;
      loop_before = loop_skips;
      runs_before = runs_m;
      wait_cycles(4);
      if (pulse_skips - pulse_before < 3 || loop_skips - loop_before < 3) begin
        fail($sformatf(
             "STANDBY: %0d pulse and %0d loopback jobs skipped",
             pulse_skips - pulse_before,
             loop_skips - loop_before
             ));
      end
      if (runs_m - runs_before < 3) begin
        fail("self-test jobs did not run while STANDBY");
      end
      standby = 1'b0;
      out_role = ROLE_STANDBY;
      pulse_before = pulse_skips;
      loop_before = loop_skips;
      runs_before = runs_m;
      wait_cycles(4);
      if (pulse_skips - pulse_before < 3 || loop_skips != loop_before) begin
        fail($sformatf(
             "settling claim: %0d pulse and %0d loopback jobs skipped",
             pulse_skips - pulse_before,
             loop_skips - loop_before
             ));
      end
      if (runs_m - runs_before < 5) begin
        fail("loopback jobs did not run while a claim settles");
      end
      out_role = ROLE_PRIMARY;
      pulse_before = pulse_skips;
      runs_before = runs_m;
      wait_cycles(4);
      if (pulse_skips != pulse_before || runs_m - runs_before < 8) begin
        fail("jobs skipped or not run after the claim settled");
      end
      out_role = ROLE_ALONE;
      pulse_late_rate = 10;
      check_registers();
    end

    // random tables, idle times from none to long, commits and read errors
    for (int round = 0; round < 12; round++) begin
      int type_rate;
      type_rate = (round % 3 == 0) ? 60 : 95;
      for (int j = 0; j < NumJobs; j++) begin
        table_next[j] = ($urandom_range(2) == 0) ? random_job(type_rate) : '0;
      end
      case (round % 4)
        0: begin
          idle_lo = 0;
          idle_hi = 400;
        end
        1: begin
          idle_lo = 2000;
          idle_hi = 6000;
        end
        2: begin
          idle_lo = 0;
          idle_hi = 0;
        end
        default: begin
          idle_lo = 300;
          idle_hi = 3000;
        end
      endcase
      uncorr_rate   = (round % 2 == 0) ? 3 : 0;
      fixed_latency = round % 3 == 1;
      commit_table();
      wait_cycles(int'($urandom_range(4, 9)));
      if (round % 4 == 3) begin
        check_registers();
      end
    end
    uncorr_rate = 0;
    fixed_latency = 1'b1;
    idle_lo = 1000;
    idle_hi = 3000;
    wait_cycles(3);
    check_registers();

    // Boundaries 476 clocks apart, the shortest spacing, with every job due: the first sweep
    // and its flush of 128 jobs end before the second boundary, and each boundary gives one
    // whole sweep to the tracker.
    begin
      int sweeps_before;
      int entries_before;
      int dones_before;
      int flushed_before;
      for (int j = 0; j < NumJobs; j++) begin
        table_next[j] = job_entry(4'(j % 3 + 1), 12'd4, 16'd1, 16'h0, 8'd0, 4'h0, JOB_SELFTEST);
      end
      commit_table();
      wait_cycles(2);
      sweeps_before  = sweeps;
      entries_before = plan_entries;
      dones_before   = plan_dones;
      flushed_before = flush_not_run;
      pair_gap = 476;
      pair_second = 1'b0;
      wait_cycles(6);
      pair_gap = 0;
      wait_cycles(2);
      if (plan_dones - dones_before != sweeps - sweeps_before ||
          plan_entries - entries_before != NumJobs * (sweeps - sweeps_before)) begin
        fail($sformatf("%0d boundaries gave %0d plan entries and %0d done pulses",
                       sweeps - sweeps_before, plan_entries - entries_before,
                       plan_dones - dones_before));
      end
      if (flush_not_run - flushed_before < 3 * NumJobs) begin
        fail($sformatf("%0d jobs flushed at the close boundaries, want at least %0d",
                       flush_not_run - flushed_before, 3 * NumJobs));
      end
      check_registers();
    end

    // WIN_OPEN from 2,000 to 6,000 and back at a boundary before the tick: DIAG_STATUS bits 23:8
    // give the clocks from the boundary to the opening at the new value, and a job of 3,000
    // clocks runs only where the new value leaves room for it; then windows that open one and
    // two clocks after the boundary
    begin
      int shifts[8];
      int lengths[8];
      int unsigned runs_before;
      int fit_before;
      bit expect_run;
      logic [15:0] expected;
      shifts  = '{4000, -4000, 4000, -4000, 4000, -4000, 0, 0};
      lengths = '{24_000, 20_000, 66_891, 62_891, 5_000, 1_000, 1, 2};
      for (int j = 0; j < NumJobs; j++) table_next[j] = '0;
      table_next[6] = job_entry(4'd1, 12'd3000, 16'd1, 16'h0, 8'd0, 4'h0, JOB_SELFTEST);
      commit_table();
      wait_cycles(2);
      while (!plan_done) clock();
      check_registers();
      for (int i = 0; i < 8; i++) begin
        idle_lo = lengths[i];
        idle_hi = lengths[i];
        open_shift = shifts[i];
        runs_before = runs_m;
        fit_before = fit_not_run;
        wait_cycles(1);
        open_shift = 0;
        expected = sat16(open_at - boundary_at);
        clock(2);
        win_req       = '0;
        win_req.valid = 1'b1;
        win_req.index = 6'd0;
        #1;
        if (win_rsp.rdata[23:8] != expected) begin
          fail($sformatf("WIN_OPEN shifted by %0d: DIAG_STATUS idle clocks %0d, expected %0d",
                         shifts[i], win_rsp.rdata[23:8], expected));
        end
        clock();
        win_req = '0;
        while (!plan_done) clock();
        check_registers();
        expect_run = lengths[i] > 3200;
        if (runs_m - runs_before != (expect_run ? 1 : 0) ||
            (!expect_run && lengths[i] > 2 && fit_not_run - fit_before != 1)) begin
          fail($sformatf("idle time %0d: %0d runs and %0d not run for the budget",
                         lengths[i], runs_m - runs_before, fit_not_run - fit_before));
        end
      end
    end

    $display("%0d sweeps, %0d commits, %0d dispatched, %0d pulse and %0d loopback answers", sweeps,
             commits, dispatched_count, pulse_finals, loop_finals);
    $display("not run: %0d budget, %0d busy, %0d no idle time, %0d read error", fit_not_run,
             busy_not_run, flush_not_run, uncorr_not_run);
    $display("results: %0d pass, %0d fail, %0d overrun, %0d not run", pass_m, fail_m, overrun_m,
             not_run_m);
    $display("skipped for the pairing role: %0d pulse, %0d loopback", pulse_skips, loop_skips);
    $display("sweeps at two-clock reads: %0d, sweep clocks at limit: %0d", fixed_sweeps,
             limit_stalls);
    $display("TARGET sweep_clocks %0d %0d %s", sweep_clocks_max, SweepClocksMax,
             (fixed_sweeps > 0 && sweep_clocks_max <= SweepClocksMax) ? "PASS" : "FAIL");
    if (dispatched_count < 200 || fit_not_run < 10 || busy_not_run < 2 || flush_not_run < 20 ||
        uncorr_not_run < 1 || pulse_finals < 20 || loop_finals < 10 || overrun_m < 10 ||
        fail_m < 10 || fixed_sweeps < 20 || limit_stalls < 20) begin
      fail("coverage short");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
