`include "ery_assert.svh"

module ery_diag_sched
  import ery_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // cycle sequencer and commits
    input logic        cfg_boundary_i,
    input logic        idle_i,
    input logic [31:0] idle_left_i,
    input logic        jobs_commit_i,

    // pairing role
    input  logic       standby_i,
    input  pair_role_e out_role_i,
    output logic       skip_pulse_o,
    output logic       skip_loopback_o,

    // job table read port
    output logic                           jtab_re_o,
    output logic       [JobIndexWidth-1:0] jtab_addr_o,
    input  logic                           jtab_rvalid_i,
    input  job_entry_t                     jtab_rdata_i,
    input  logic                           jtab_uncorr_i,

    // executors
    output job_entry_t                      exec_entry_o,
    output logic        [JobIndexWidth-1:0] exec_job_o,
    output logic        [             11:0] exec_budget_left_o,
    output logic                            selftest_start_o,
    input  logic                            selftest_done_i,
    input  job_result_e                     selftest_result_i,
    input  logic        [  ChanIdWidth-1:0] selftest_chan_i,
    output logic                            march_start_o,
    input  logic                            march_done_i,
    input  job_result_e                     march_result_i,
    input  logic        [  ChanIdWidth-1:0] march_chan_i,
    output logic                            crc_start_o,
    input  logic                            crc_done_i,
    input  job_result_e                     crc_result_i,
    input  logic        [  ChanIdWidth-1:0] crc_chan_i,
    output logic                            loop_start_o,
    input  logic                            loop_done_i,
    input  job_result_e                     loop_result_i,
    input  logic        [  ChanIdWidth-1:0] loop_chan_i,
    input  logic        [      NumChan-1:0] loop_busy_i,
    input  job_report_t                     loop_report_i,
    output logic                            loop_report_ready_o,

    // pulse command towards the output control
    output logic        pulse_arm_o,
    output pulse_cmd_t  pulse_cmd_o,
    input  logic        pulse_done_i,
    input  job_result_e pulse_result_i,

    // proof-test tracker
    output job_report_t job_report_o,
    output job_plan_t   job_plan_o,
    output logic        plan_done_o,

    // registers, interrupts and events
    input  win_req_t                win_req_i,
    output win_rsp_t                win_rsp_o,
    output logic       [NumIrq-1:0] irq_o,
    output logic                    event_valid_o,
    output event_req_t              event_o
);

  localparam int unsigned BudgetWidth = 12;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned SweepWidth = JobIndexWidth + 1;
  localparam int unsigned ReadCountWidth = $clog2(JobReadsInFlight + 1);

  // A job may answer one clock after its budget has run out, and the start follows the fit
  // decision by one clock, so the budget plus three clocks must lie before the window opens.
  localparam int unsigned FitMargin = 3;

  // window registers
  localparam logic [WindowIndexWidth-1:0] RegStatus = 6'd0;
  localparam logic [WindowIndexWidth-1:0] RegRuns = 6'd1;
  localparam logic [WindowIndexWidth-1:0] RegOverrun = 6'd2;
  localparam logic [WindowIndexWidth-1:0] RegFail = 6'd3;
  localparam logic [WindowIndexWidth-1:0] RegNotRun = 6'd4;
  localparam logic [WindowIndexWidth-1:0] RegPass = 6'd5;

  // event aux codes
  localparam logic [5:0] AuxFail = 6'd1;
  localparam logic [5:0] AuxOverrun = 6'd2;

  typedef enum logic [2:0] {
    SC_IDLE,
    SC_SWEEP,
    SC_WALK,
    SC_FETCH,
    SC_RUN
  } sched_state_e;

  typedef logic [JobIndexWidth-1:0] job_index_t;

  function automatic logic runnable(job_type_e jtype);
    return jtype == JOB_PULSE || jtype == JOB_SELFTEST || jtype == JOB_MARCH ||
        jtype == JOB_CFG_CRC || jtype == JOB_LOOPBACK;
  endfunction

  // The tracker entry of a loopback or of a march of an image store is its channel.
  function automatic logic [ChanIdWidth-1:0] home_of(job_type_e jtype, logic [7:0] target);
    logic [ChanIdWidth-1:0] home;
    home = '0;
    if (jtype == JOB_LOOPBACK || (jtype == JOB_MARCH && target <= 8'(RAM_IMAGE3))) begin
      home = target[ChanIdWidth-1:0];
    end
    return home;
  endfunction

  sched_state_e state_q;
  sched_state_e state_d;

  // boundary and commit requests
  // The register file reports a swap one clock after the boundary, which is also the clock the
  // sweep begins, so a commit of that clock belongs to this sweep.
  logic sweep_req_q;
  logic commit_pending_q;
  logic sweep_commit_q;
  logic sweep_begin;
  logic flush;

  assign sweep_begin = state_q == SC_IDLE && sweep_req_q;
  assign flush = !idle_i || sweep_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_req_q      <= 1'b0;
      commit_pending_q <= 1'b0;
      sweep_commit_q   <= 1'b0;
    end else begin
      if (cfg_boundary_i) begin
        sweep_req_q <= 1'b1;
      end else if (sweep_begin) begin
        sweep_req_q <= 1'b0;
      end
      if (sweep_begin) begin
        commit_pending_q <= 1'b0;
      end else if (jobs_commit_i) begin
        commit_pending_q <= 1'b1;
      end
      if (sweep_begin) begin
        sweep_commit_q <= commit_pending_q || jobs_commit_i;
      end
    end
  end

  // table reads
  // Answers come back in the order of the reads, so the entry answered is counted apart from
  // the entry issued.
  logic [SweepWidth-1:0] sweep_next_q;
  logic [SweepWidth-1:0] sweep_next_d;
  job_index_t sweep_answer_q;
  logic [ReadCountWidth-1:0] reads_q;
  logic sweep_issue;
  logic sweep_rsp;
  logic fetch_rsp;
  logic sweep_last;

  assign sweep_issue = state_q == SC_SWEEP && !sweep_next_q[JobIndexWidth] &&
      32'(reads_q) < JobReadsInFlight;
  assign sweep_rsp = state_q == SC_SWEEP && jtab_rvalid_i;
  assign fetch_rsp = state_q == SC_FETCH && jtab_rvalid_i;
  assign sweep_last = sweep_rsp && sweep_answer_q == job_index_t'(NumJobs - 1);

  // per job state
  logic [NumJobs-1:0] due_q;
  logic [NumJobs-1:0] due_d;
  logic [AgeWidth-1:0] age_q[NumJobs];
  logic [NumJobs-1:0][ChanIdWidth-1:0] home_q;
  logic [AgeWidth-1:0] age_next;
  logic sweep_due;
  logic first_due_valid;
  job_index_t first_due;

  always_comb begin
    first_due_valid = 1'b0;
    first_due       = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (due_q[j]) begin
        first_due_valid = 1'b1;
        first_due       = job_index_t'(j);
      end
    end
  end

  // A job becomes due once its age in swept cycles reaches its interval. The sweep after a
  // table commit restarts every age at zero.
  always_comb begin
    age_next = '0;
    if (!sweep_commit_q) begin
      age_next = age_q[sweep_answer_q];
      if (age_next != '1) begin
        age_next = age_next + 1'b1;
      end
    end
    sweep_due = !jtab_uncorr_i && runnable(jtab_rdata_i.jtype) && jtab_rdata_i.interval != '0 &&
        age_next >= jtab_rdata_i.interval;
  end

  // dispatch
  job_index_t job_q;
  job_index_t job_d;
  job_entry_t entry_q;
  logic [BudgetWidth-1:0] budget_left_q;
  logic running_q;
  logic over_q;
  logic start_q;
  logic dispatch;
  logic exec_busy;
  logic fits;
  logic pulse_hold;
  logic skip;
  logic exec_done;
  job_result_e exec_result;
  logic [ChanIdWidth-1:0] exec_chan;
  logic deferred;

  // internal pulse executor
  logic pulse_start;
  logic pulse_exec_done_q;
  job_result_e pulse_exec_result_q;
  logic pulse_waiting_q;
  logic pulse_result_pending_q;
  job_result_e pulse_final_q;
  job_index_t pulse_job_q;
  logic pulse_busy;

  assign pulse_busy = pulse_waiting_q || pulse_result_pending_q;

  always_comb begin
    exec_busy = 1'b0;
    if (jtab_rdata_i.jtype == JOB_PULSE) begin
      exec_busy = pulse_busy;
    end else if (jtab_rdata_i.jtype == JOB_LOOPBACK) begin
      exec_busy = loop_busy_i[jtab_rdata_i.target[ChanIdWidth-1:0]];
    end
  end

  assign fits = idle_i && !sweep_req_q && (32'(jtab_rdata_i.budget) + FitMargin <= idle_left_i);

  // The channels and modules answer only the hub they follow, so a STANDBY runs no pulse or
  // loopback job, and a claim that has not settled runs no pulse job. Such a job is reported as
  // not run whatever its fit, and its age keeps growing.
  assign pulse_hold = standby_i || out_role_i == ROLE_STANDBY;
  assign skip = !jtab_uncorr_i && ((jtab_rdata_i.jtype == JOB_PULSE && pulse_hold) ||
                                   (jtab_rdata_i.jtype == JOB_LOOPBACK && standby_i));
  assign dispatch = fetch_rsp && !jtab_uncorr_i && runnable(
      jtab_rdata_i.jtype
  ) && fits && !exec_busy && !skip;

  always_comb begin
    exec_done   = 1'b0;
    exec_result = JR_FAIL;
    exec_chan   = '0;
    unique case (entry_q.jtype)
      JOB_PULSE: begin
        exec_done   = pulse_exec_done_q;
        exec_result = pulse_exec_result_q;
      end
      JOB_SELFTEST: begin
        exec_done   = selftest_done_i;
        exec_result = selftest_result_i;
        exec_chan   = selftest_chan_i;
      end
      JOB_MARCH: begin
        exec_done   = march_done_i;
        exec_result = march_result_i;
        exec_chan   = march_chan_i;
      end
      JOB_CFG_CRC: begin
        exec_done   = crc_done_i;
        exec_result = crc_result_i;
        exec_chan   = crc_chan_i;
      end
      JOB_LOOPBACK: begin
        exec_done   = loop_done_i;
        exec_result = loop_result_i;
        exec_chan   = loop_chan_i;
      end
      default: ;
    endcase
    exec_done = exec_done && state_q == SC_RUN;
  end

  // Pulse and loopback jobs that armed or queued their frame pass later or fail through their
  // own report path.
  assign deferred = exec_result == JR_PASS &&
      (entry_q.jtype == JOB_PULSE || entry_q.jtype == JOB_LOOPBACK);

  // main report of this clock
  logic main_valid;
  job_result_e main_result;
  job_index_t main_job;
  logic [ChanIdWidth-1:0] main_chan;
  job_type_e main_type;

  always_comb begin
    state_d      = state_q;
    sweep_next_d = sweep_next_q;
    due_d        = due_q;
    job_d        = job_q;
    main_valid   = 1'b0;
    main_result  = JR_NOT_RUN;
    main_job     = job_q;
    main_chan    = home_q[job_q];
    main_type    = entry_q.jtype;

    unique case (state_q)
      SC_IDLE: begin
        if (sweep_req_q) begin
          sweep_next_d = '0;
          state_d      = SC_SWEEP;
        end
      end

      SC_SWEEP: begin
        if (sweep_issue) begin
          sweep_next_d = sweep_next_q + 1'b1;
        end
        if (sweep_rsp) begin
          due_d[sweep_answer_q] = sweep_due;
        end
        if (sweep_last) begin
          state_d = SC_WALK;
        end
      end

      SC_WALK: begin
        if (!first_due_valid) begin
          state_d = SC_IDLE;
        end else if (flush) begin
          due_d[first_due] = 1'b0;
          main_valid       = 1'b1;
          main_job         = first_due;
          main_chan        = home_q[first_due];
        end else begin
          job_d   = first_due;
          state_d = SC_FETCH;
        end
      end

      SC_FETCH: begin
        if (jtab_rvalid_i) begin
          due_d[job_q] = 1'b0;
          state_d      = SC_WALK;
          if (dispatch) begin
            state_d = SC_RUN;
          end
          main_valid = !dispatch && (jtab_uncorr_i || runnable(jtab_rdata_i.jtype));
          main_type  = jtab_rdata_i.jtype;
        end
      end

      SC_RUN: begin
        if (exec_done) begin
          state_d     = SC_WALK;
          main_valid  = !deferred;
          main_result = exec_result;
        end
      end

      default: state_d = SC_IDLE;
    endcase
  end

  assign jtab_re_o   = sweep_issue || (state_q == SC_WALK && first_due_valid && !flush);
  assign jtab_addr_o = (state_q == SC_SWEEP) ? sweep_next_q[JobIndexWidth-1:0] : first_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SC_IDLE;
      sweep_next_q   <= '0;
      sweep_answer_q <= '0;
      reads_q        <= '0;
      due_q          <= '0;
      home_q         <= '0;
      job_q          <= '0;
    end else begin
      state_q      <= state_d;
      sweep_next_q <= sweep_next_d;
      due_q        <= due_d;
      job_q        <= job_d;
      reads_q      <= reads_q + ReadCountWidth'(jtab_re_o) - ReadCountWidth'(jtab_rvalid_i);
      if (sweep_begin) begin
        sweep_answer_q <= '0;
      end else if (sweep_rsp) begin
        sweep_answer_q <= sweep_answer_q + 1'b1;
      end
      if (sweep_rsp) begin
        home_q[sweep_answer_q] <= home_of(jtab_rdata_i.jtype, jtab_rdata_i.target);
      end
    end
  end

  // ages, written by the sweep and cleared at dispatch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NumJobs; j++) begin
        age_q[j] <= '0;
      end
    end else if (sweep_rsp) begin
      age_q[sweep_answer_q] <= age_next;
    end else if (dispatch) begin
      age_q[job_q] <= '0;
    end
  end

  // running job and its budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q       <= '0;
      budget_left_q <= '0;
      running_q     <= 1'b0;
      over_q        <= 1'b0;
      start_q       <= 1'b0;
    end else begin
      start_q <= dispatch;
      if (dispatch) begin
        entry_q       <= jtab_rdata_i;
        budget_left_q <= jtab_rdata_i.budget;
        running_q     <= 1'b1;
        over_q        <= 1'b0;
      end else begin
        if (budget_left_q != '0) begin
          budget_left_q <= budget_left_q - 1'b1;
        end
        if (exec_done) begin
          running_q <= 1'b0;
        end
        over_q <= running_q && !exec_done && budget_left_q == '0;
      end
    end
  end

  assign exec_entry_o       = entry_q;
  assign exec_job_o         = job_q;
  assign exec_budget_left_o = budget_left_q;
  assign selftest_start_o   = start_q && entry_q.jtype == JOB_SELFTEST;
  assign march_start_o      = start_q && entry_q.jtype == JOB_MARCH;
  assign crc_start_o        = start_q && entry_q.jtype == JOB_CFG_CRC;
  assign loop_start_o       = start_q && entry_q.jtype == JOB_LOOPBACK;
  assign pulse_start        = start_q && entry_q.jtype == JOB_PULSE;

  // Arming is the only step of a pulse job and takes one clock. The command rides in the
  // next output frame and the output control answers after the readback.
  always_comb begin
    pulse_cmd_o       = '0;
    pulse_cmd_o.valid = 1'b1;
    pulse_cmd_o.group = entry_q.target[GroupWidth-1:0];
    if (entry_q.target[7]) begin
      pulse_cmd_o.mask[31:16] = entry_q.param;
    end else begin
      pulse_cmd_o.mask[15:0] = entry_q.param;
    end
  end

  assign pulse_arm_o = pulse_start && budget_left_q != '0;

  // report arbitration: main path, then the pulse answer, then loopback answers
  logic pulse_report;
  logic loop_report;
  job_report_t report_d;
  job_type_e report_type;

  assign pulse_report = !main_valid && pulse_result_pending_q;
  assign loop_report = !main_valid && !pulse_result_pending_q && loop_report_i.valid;
  assign loop_report_ready_o = loop_report;

  always_comb begin
    report_d    = '0;
    report_type = main_type;
    if (main_valid) begin
      report_d.valid  = 1'b1;
      report_d.job    = main_job;
      report_d.chan   = main_chan;
      report_d.result = main_result;
    end else if (pulse_report) begin
      report_d.valid  = 1'b1;
      report_d.job    = pulse_job_q;
      report_d.result = pulse_final_q;
      report_type     = JOB_PULSE;
    end else if (loop_report) begin
      report_d    = loop_report_i;
      report_type = JOB_LOOPBACK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_exec_done_q      <= 1'b0;
      pulse_exec_result_q    <= JR_PASS;
      pulse_waiting_q        <= 1'b0;
      pulse_result_pending_q <= 1'b0;
      pulse_final_q          <= JR_NOT_RUN;
      pulse_job_q            <= '0;
    end else begin
      pulse_exec_done_q   <= pulse_start;
      pulse_exec_result_q <= JR_OVERRUN;
      if (pulse_arm_o) begin
        pulse_exec_result_q <= JR_PASS;
        pulse_waiting_q     <= 1'b1;
        pulse_job_q         <= job_q;
      end else if (pulse_done_i) begin
        pulse_waiting_q <= 1'b0;
      end
      if (pulse_done_i && pulse_waiting_q) begin
        pulse_result_pending_q <= 1'b1;
        pulse_final_q          <= pulse_result_i;
      end else if (pulse_report) begin
        pulse_result_pending_q <= 1'b0;
      end
    end
  end

  // reports, counters, interrupts and events
  job_report_t report_q;
  logic event_valid_q;
  event_req_t event_q;
  logic [NumIrq-1:0] irq_q;
  logic [31:0] runs_q;
  logic [31:0] pass_q;
  logic [CountWidth-1:0] overrun_count_q;
  job_index_t overrun_job_q;
  logic [CountWidth-1:0] fail_count_q;
  job_index_t fail_job_q;
  logic [CountWidth-1:0] not_run_q;
  logic [15:0] sweep_idle_q;
  logic [1:0] idle_wait_q;
  job_index_t status_job_q;
  logic skip_pulse_q;
  logic skip_loopback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q        <= '0;
      event_valid_q   <= 1'b0;
      event_q         <= '0;
      irq_q           <= '0;
      runs_q          <= '0;
      pass_q          <= '0;
      overrun_count_q <= '0;
      overrun_job_q   <= '0;
      fail_count_q    <= '0;
      fail_job_q      <= '0;
      not_run_q       <= '0;
      sweep_idle_q    <= '0;
      idle_wait_q     <= '0;
      status_job_q    <= '0;
      skip_pulse_q    <= 1'b0;
      skip_loopback_q <= 1'b0;
    end else begin
      report_q        <= report_d;
      skip_pulse_q    <= fetch_rsp && skip && jtab_rdata_i.jtype == JOB_PULSE;
      skip_loopback_q <= fetch_rsp && skip && jtab_rdata_i.jtype == JOB_LOOPBACK;
      event_valid_q   <= 1'b0;
      event_q         <= '0;
      irq_q           <= '0;
      if (report_d.valid) begin
        unique case (report_d.result)
          JR_PASS: begin
            if (pass_q != '1) begin
              pass_q <= pass_q + 1'b1;
            end
          end
          JR_FAIL: begin
            if (fail_count_q != '1) begin
              fail_count_q <= fail_count_q + 1'b1;
            end
            fail_job_q         <= report_d.job;
            irq_q[IrqJobFail]  <= 1'b1;
            event_valid_q      <= 1'b1;
            event_q.etype      <= EV_DIAG_FAIL;
            event_q.aux        <= AuxFail;
            event_q.data[6:0]  <= 7'(report_d.job);
            event_q.data[11:8] <= report_type;
          end
          JR_OVERRUN: begin
            if (overrun_count_q != '1) begin
              overrun_count_q <= overrun_count_q + 1'b1;
            end
            overrun_job_q      <= report_d.job;
            irq_q[IrqOverrun]  <= 1'b1;
            event_valid_q      <= 1'b1;
            event_q.etype      <= EV_DIAG_FAIL;
            event_q.aux        <= AuxOverrun;
            event_q.data[6:0]  <= 7'(report_d.job);
            event_q.data[11:8] <= report_type;
          end
          default: begin
            if (not_run_q != '1) begin
              not_run_q <= not_run_q + 1'b1;
            end
          end
        endcase
      end
      if (dispatch) begin
        status_job_q <= job_q;
        if (runs_q != '1) begin
          runs_q <= runs_q + 1'b1;
        end
      end

      // A WIN_OPEN swapped at the boundary reaches the idle count two clocks later, so the
      // count is taken then and the two clocks are added back. A window that opens first ends
      // the idle time there.
      idle_wait_q <= '0;
      if (cfg_boundary_i) begin
        idle_wait_q <= {1'b0, idle_i};
        if (!idle_i) begin
          sweep_idle_q <= '0;
        end
      end else if (idle_wait_q != '0) begin
        if (!idle_i) begin
          sweep_idle_q <= 16'(idle_wait_q);
        end else if (idle_wait_q == 2'd2) begin
          sweep_idle_q <= (idle_left_i > 32'hFFFD) ? 16'hFFFF : idle_left_i[15:0] + 16'd2;
        end else begin
          idle_wait_q <= 2'd2;
        end
      end
    end
  end

  assign job_report_o    = report_q;
  assign skip_pulse_o    = skip_pulse_q;
  assign skip_loopback_o = skip_loopback_q;
  assign irq_o           = irq_q;
  assign event_valid_o   = event_valid_q;
  assign event_o         = event_q;

  // plan of every swept job
  job_plan_t plan_q;
  logic plan_last_q;
  logic plan_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q      <= '0;
      plan_last_q <= 1'b0;
      plan_done_q <= 1'b0;
    end else begin
      plan_q      <= '0;
      plan_last_q <= sweep_last;
      plan_done_q <= plan_last_q;
      if (sweep_rsp) begin
        plan_q.valid <= 1'b1;
        plan_q.job <= sweep_answer_q;
        plan_q.planned  <= !jtab_uncorr_i && jtab_rdata_i.interval != '0 &&
            jtab_rdata_i.weight != '0;
        plan_q.weight <= jtab_rdata_i.weight;
        plan_q.interval <= jtab_rdata_i.interval;
        plan_q.home <= home_of(jtab_rdata_i.jtype, jtab_rdata_i.target);
      end
    end
  end

  assign job_plan_o  = plan_q;
  assign plan_done_o = plan_done_q;

  // register window
  logic [WordWidth-1:0] reg_rdata;
  logic reg_mapped;

  always_comb begin
    reg_rdata  = '0;
    reg_mapped = 1'b1;
    unique case (win_req_i.index)
      RegStatus: reg_rdata = {8'h0, sweep_idle_q, status_job_q, running_q};
      RegRuns: reg_rdata = runs_q;
      RegOverrun: reg_rdata = {9'h0, overrun_job_q, overrun_count_q};
      RegFail: reg_rdata = {9'h0, fail_job_q, fail_count_q};
      RegNotRun: reg_rdata = {16'h0, not_run_q};
      RegPass: reg_rdata = pass_q;
      default: reg_mapped = 1'b0;
    endcase
  end

  always_comb begin
    win_rsp_o       = '0;
    win_rsp_o.ready = win_req_i.valid;
    win_rsp_o.err   = win_req_i.valid && (win_req_i.write || !reg_mapped);
    if (win_req_i.valid && !win_req_i.write && reg_mapped) begin
      win_rsp_o.rdata = reg_rdata;
    end
  end

  logic unused_req;
  assign unused_req = ^{win_req_i.wdata, win_req_i.strb, win_req_i.safety_ok, win_req_i.port};

  // table port
  `ERY_ASSERT(ReadsBounded_A, 32'(reads_q) <= JobReadsInFlight, clk_i, rst_ni)
  `ERY_ASSERT(ReadAnswered_A, jtab_rvalid_i |-> reads_q != '0, clk_i, rst_ni)
  `ERY_ASSERT(OneFetchOutstanding_A, jtab_re_o && state_q != SC_SWEEP |-> reads_q == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(SweepAnswersIssued_A, sweep_rsp |-> {1'b0, sweep_answer_q} < sweep_next_q, clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(ReadKnown_A, {jtab_re_o, jtab_rvalid_i}, clk_i, rst_ni)
  `ERY_ASSERT(RdataKnown_A, jtab_rvalid_i |-> !$isunknown({jtab_rdata_i, jtab_uncorr_i}), clk_i,
              rst_ni)

  // executors
  `ERY_ASSERT(RunOnlyInIdle_A, running_q |-> idle_i, clk_i, rst_ni)
  `ERY_ASSERT(RunWithinBudget_A, over_q && running_q |-> exec_done, clk_i, rst_ni)
  `ERY_ASSERT(StartInIdle_A, start_q |-> idle_i && running_q, clk_i, rst_ni)
  `ERY_ASSERT(OneStart_A, $onehot0({selftest_start_o, march_start_o, crc_start_o, loop_start_o,
                                    pulse_start}), clk_i, rst_ni)
  `ERY_ASSERT(NoStrayDone_A,
              !running_q |-> !(selftest_done_i || march_done_i || crc_done_i || loop_done_i),
              clk_i, rst_ni)
  `ERY_ASSERT(DoneChannel_A, exec_done && entry_q.jtype != JOB_PULSE |-> exec_chan == home_of(
                             entry_q.jtype, entry_q.target), clk_i, rst_ni)
  `ERY_ASSERT(RunningInState_A, running_q |-> state_q == SC_RUN, clk_i, rst_ni)
  `ERY_ASSERT(PulseDoneAwaited_A, pulse_done_i |-> pulse_waiting_q, clk_i, rst_ni)
  `ERY_ASSERT(LoopReportHeld_A,
              loop_report_i.valid && !loop_report_ready_o |=> loop_report_i.valid, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(ExecKnown_A, {selftest_done_i, march_done_i, crc_done_i, loop_done_i,
                                  pulse_done_i, loop_report_i.valid}, clk_i, rst_ni)

  // outputs
  `ERY_ASSERT(ReportResultKnown_A, job_report_o.valid |-> !$isunknown(job_report_o), clk_i, rst_ni)
  `ERY_ASSERT(PlanOrder_A, job_plan_o.valid && $past(job_plan_o.valid) |-> job_plan_o.job == $past
                           (job_plan_o.job) + 1'b1, clk_i, rst_ni)
  `ERY_ASSERT(PlanDoneAfterLast_A, plan_done_o |-> $past(job_plan_o.valid && job_plan_o.job == '1),
              clk_i, rst_ni)
  `ERY_ASSERT(WindowReady_A, win_req_i.valid |-> win_rsp_o.ready, clk_i, rst_ni)

  // pairing role
  `ERY_ASSERT(
      SkipReportedNotRun_A,
      skip_pulse_o || skip_loopback_o |-> job_report_o.valid && job_report_o.result == JR_NOT_RUN,
      clk_i, rst_ni)
  `ERY_ASSERT(NoLoopbackOnStandby_A, dispatch && standby_i |-> jtab_rdata_i.jtype != JOB_LOOPBACK,
              clk_i, rst_ni)
  `ERY_ASSERT(NoPulseUnsettled_A, dispatch && pulse_hold |-> jtab_rdata_i.jtype != JOB_PULSE,
              clk_i, rst_ni)
  `ERY_COVER(SkipPulse_C, skip_pulse_o, clk_i, rst_ni)
  `ERY_COVER(SkipLoopback_C, skip_loopback_o, clk_i, rst_ni)
  `ERY_COVER(SkipSettlingPulse_C, fetch_rsp && skip && !standby_i, clk_i, rst_ni)

  `ERY_COVER(Overrun_C, job_report_o.valid && job_report_o.result == JR_OVERRUN, clk_i, rst_ni)
  `ERY_COVER(NotRunFit_C, fetch_rsp && !fits, clk_i, rst_ni)
  `ERY_COVER(ReadsFull_C, 32'(reads_q) == JobReadsInFlight, clk_i, rst_ni)

endmodule
