module tb_cycle_seq;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h5EC0_0001;
  localparam longint unsigned ClkPerSec = 64_000_000;
  localparam longint unsigned ResetAt = 700_000;
  localparam longint unsigned SaturateAt = 400_000;
  localparam longint unsigned RandomClocks = 1_000_000;
  localparam longint unsigned WrapMargin = 3000;
  localparam int unsigned PlanSlots = 2;
  localparam longint unsigned Watchdog = ResetAt + ClkPerSec + 100_000;

  logic                clk;
  logic                rst_n;
  logic  [       31:0] period;
  logic  [       31:0] win_open;
  logic  [       31:0] win_close;
  logic  [NumChan-1:0] rx_done;
  logic  [NumChan-1:0] expected;
  logic                tick;
  logic  [       31:0] cycle;
  logic                win_active;
  logic                win_close_pulse;
  logic                win_bank;
  logic                eval_start;
  logic  [       31:0] eval_cycle;
  logic                eval_bank;
  logic                eval_busy;
  logic                sweep_start;
  pass_e               sweep_pass;
  logic                compare_done;
  logic                xcheck_done;
  logic                analog_done;
  logic                decide;
  logic                decide_done;
  logic                vote_done;
  logic                fast_mode;
  logic                compare_drive;
  logic                xcheck_drive;
  logic                analog_drive;
  logic                decide_drive;
  logic                vote_drive;
  logic                cfg_boundary;
  logic                idle;
  logic  [       31:0] idle_left;
  logic                out_frame_start;
  logic  [       15:0] eval_latency;
  logic  [       15:0] eval_latency_max;
  logic                us_tick;
  logic                sec_tick;
  logic  [       19:0] usec;
  logic  [       31:0] sec;

  ery_cycle_seq u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .period_i          (period),
      .win_open_i        (win_open),
      .win_close_i       (win_close),
      .rx_done_i         (rx_done),
      .expected_i        (expected),
      .tick_o            (tick),
      .cycle_o           (cycle),
      .win_active_o      (win_active),
      .win_close_o       (win_close_pulse),
      .win_bank_o        (win_bank),
      .eval_start_o      (eval_start),
      .eval_cycle_o      (eval_cycle),
      .eval_bank_o       (eval_bank),
      .eval_busy_o       (eval_busy),
      .sweep_start_o     (sweep_start),
      .sweep_pass_o      (sweep_pass),
      .compare_done_i    (compare_done),
      .xcheck_done_i     (xcheck_done),
      .analog_done_i     (analog_done),
      .decide_o          (decide),
      .decide_done_i     (decide_done),
      .vote_done_i       (vote_done),
      .cfg_boundary_o    (cfg_boundary),
      .idle_o            (idle),
      .idle_left_o       (idle_left),
      .out_frame_start_i (out_frame_start),
      .eval_latency_o    (eval_latency),
      .eval_latency_max_o(eval_latency_max),
      .us_tick_o         (us_tick),
      .sec_tick_o        (sec_tick),
      .usec_o            (usec),
      .sec_o             (sec)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Units answer in the same clock while the test runs ahead to the end of the first second, so
  // the testbench needs no process of its own on every clock there.
  assign compare_done = fast_mode ? sweep_start && sweep_pass == PASS_COMPARE : compare_drive;
  assign xcheck_done  = fast_mode ? sweep_start && sweep_pass != PASS_VOTE : xcheck_drive;
  assign analog_done  = fast_mode ? sweep_start && sweep_pass != PASS_VOTE : analog_drive;
  assign decide_done  = fast_mode ? decide : decide_drive;
  assign vote_done    = fast_mode ? sweep_start && sweep_pass == PASS_VOTE : vote_drive;

  // random helpers
  int unsigned seed_var;
  longint unsigned idle_clock;
  longint unsigned open_expected;
  logic idle_armed;
  logic win_active_prev;
  int unsigned idle_checks;
  logic [63:0] idle_config;

  function automatic longint unsigned pick(longint unsigned low, longint unsigned high);
    return low + longint'($urandom) % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // reference model of the sequencer, in absolute clock numbers
  typedef enum {
    M_IDLE,
    M_SETTLE,
    M_COMPARE,
    M_DECIDE,
    M_AGREED,
    M_VOTE
  } model_state_e;

  longint unsigned       n;
  longint unsigned       total_clocks;
  int unsigned           errors;
  int unsigned           checks;

  longint unsigned       m_next_tick;
  longint unsigned       m_tick_clock;
  longint unsigned       m_cycle;
  longint unsigned       m_open;
  longint unsigned       m_close;
  longint unsigned       m_period;
  bit                    m_evaluated;
  bit                    m_pending;
  longint unsigned       m_pending_cycle;
  model_state_e          m_state;
  bit              [2:0] m_seen;
  bit                    m_opened;
  bit                    m_idle;
  bit                    m_measuring;
  longint unsigned       m_start_clock;
  longint unsigned       m_latency;
  longint unsigned       m_latency_max;
  longint unsigned       m_eval_cycle;
  pass_e                 m_pass;

  // expected pulses of the current clock
  bit                    x_eval_start;
  bit                    x_sweep_start;
  bit                    x_decide;
  bit                    x_boundary;

  // stimulus state
  bit                    done_q          [NumChan];
  longint unsigned       done_rise       [NumChan];
  longint unsigned       rise_plan       [NumChan] [PlanSlots];
  int unsigned           plan_count      [NumChan];
  longint unsigned       compare_at;
  longint unsigned       xcheck_at;
  longint unsigned       analog_at;
  longint unsigned       decide_done_at;
  longint unsigned       vote_done_at;
  longint unsigned       frame_at;
  longint unsigned       freeze_clear_at;
  bit                    saturate_done;
  int unsigned           evaluations;
  int unsigned           early_starts;
  int unsigned           deferred_starts;
  int unsigned           saturations;
  int unsigned           seconds_seen;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("clock %0d: %s (cycle %0d/%0d, eval cycle %0d/%0d, latency %0d/%0d)", n, what,
               cycle, m_cycle, eval_cycle, m_eval_cycle, eval_latency, m_latency);
      end
    end
  endtask

  function automatic bit in_window(longint unsigned clock);
    return m_cycle != 0 && clock >= m_tick_clock + m_open && clock <= m_tick_clock + m_close;
  endfunction

  function automatic bit open_clock(longint unsigned clock);
    return m_cycle != 0 && clock == m_tick_clock + m_open;
  endfunction

  function automatic bit close_clock(longint unsigned clock);
    return m_cycle != 0 && clock == m_tick_clock + m_close;
  endfunction

  task automatic model_reset();
    n               = 0;
    m_next_tick     = 64'(FirstTickDelay - 1);
    m_tick_clock    = 0;
    m_cycle         = 0;
    m_open          = 0;
    m_close         = 0;
    m_period        = 0;
    m_evaluated     = 0;
    m_pending       = 0;
    m_pending_cycle = 0;
    m_state         = M_IDLE;
    m_seen          = '0;
    m_opened        = 0;
    m_idle          = 0;
    m_measuring     = 0;
    m_start_clock   = 0;
    m_latency       = 0;
    m_latency_max   = 0;
    m_eval_cycle    = 0;
    m_pass          = PASS_COMPARE;
    x_eval_start    = 0;
    x_sweep_start   = 0;
    x_decide        = 0;
    x_boundary      = 0;
    compare_at      = '1;
    xcheck_at       = '1;
    analog_at       = '1;
    decide_done_at  = '1;
    vote_done_at    = '1;
    frame_at        = '1;
    freeze_clear_at = '1;
    for (int c = 0; c < NumChan; c++) begin
      done_q[c]    = 0;
      done_rise[c] = 0;
      plan_count[c] = 0;
    end
  endtask

  // a random configuration that passes the core bank rules
  task automatic new_config();
    longint unsigned p;
    longint unsigned o;
    longint unsigned c;
    if (n < SaturateAt + 250_000 && n >= SaturateAt - 20_000 && total_clocks < ResetAt) begin
      p = 100_000;
      o = 30_000;
      c = 50_000;
    end else if (chance(20)) begin
      p = pick(3000, 6000);
      o = pick(0, 2);
      c = p - 1;
    end else begin
      p = pick(3000, 9000);
      o = pick(0, p / 2);
      c = pick(o + 800, p - 1);
    end
    period    = 32'(p);
    win_open  = 32'(o);
    win_close = 32'(c);
  endtask

  // frame ends of one cycle, as done flag rises
  task automatic plan_frames();
    bit early_cycle;
    early_cycle = chance(50);
    for (int c = 0; c < NumChan; c++) begin
      longint unsigned open_at;
      longint unsigned close_at;
      longint unsigned end_at;
      longint unsigned mode;
      open_at  = m_tick_clock + m_open;
      close_at = m_tick_clock + m_close;
      mode     = pick(0, 9);
      if (m_open <= 2 && m_close + 1 == m_period) mode = early_cycle ? 7 : 9;
      end_at = '1;
      if (mode == 6 && m_close + 1 == m_period) mode = 3;
      case (mode)
        0, 1, 2: end_at = open_at + pick(0, m_close - m_open);
        3: end_at = close_at;
        4: end_at = close_at - 1;
        5: end_at = m_tick_clock + m_period - 1;
        6: end_at = close_at + pick(1, m_period - 1 - m_close);
        7, 8: begin
          end_at = open_at + pick(230, 400);
          if (end_at > close_at) end_at = close_at;
        end
        default: end_at = '1;
      endcase
      if (end_at != '1) begin
        rise_plan[c][plan_count[c]] = end_at + 1;
        plan_count[c]++;
      end
    end
  endtask

  // model and scoreboard, one pass per clock
  task automatic step();
    bit trigger;
    bit start;
    bit all_done;
    bit fresh;
    bit frame_seen;

    // tick
    if (n == m_next_tick) begin
      m_cycle++;
      m_tick_clock = n;
      m_open       = 64'(win_open);
      m_close      = 64'(win_close);
      m_period     = 64'(period);
      m_next_tick  = n + m_period;
      m_evaluated  = 0;
      plan_frames();
    end

    // window and idle bookkeeping of this clock
    if (x_eval_start) m_opened = 0;
    if (open_clock(n)) m_opened = 1;
    if (x_boundary) m_idle = !m_opened;
    else if (open_clock(n)) m_idle = 0;

    // compare outputs
    check(tick === (m_cycle != 0 && n == m_tick_clock), "tick");
    check(cycle === 32'(m_cycle), "cycle");
    check(win_bank === m_cycle[0], "win_bank");
    check(win_active === in_window(n), "win_active");
    check(win_close_pulse === close_clock(n), "win_close");
    check(eval_start === x_eval_start, "eval_start");
    check(eval_cycle === 32'(m_eval_cycle), "eval_cycle");
    check(eval_bank === m_eval_cycle[0], "eval_bank");
    check(eval_busy === (m_state != M_IDLE), "eval_busy");
    check(sweep_start === x_sweep_start, "sweep_start");
    check(sweep_pass === m_pass, "sweep_pass");
    check(decide === x_decide, "decide");
    check(cfg_boundary === x_boundary, "cfg_boundary");
    check(idle === m_idle, "idle");
    check(eval_latency === 16'(m_latency), "eval_latency");
    check(eval_latency_max === 16'(m_latency_max), "latency max");
    check(us_tick === (n != 0 && n % 64'(ClkPerUs) == 0), "us_tick");
    check(usec === 20'((n / 64'(ClkPerUs)) % 1_000_000), "usec");
    check(sec === 32'(n / ClkPerSec), "sec");
    check(sec_tick === (n != 0 && n % ClkPerSec == 0), "sec_tick");

    // units answer the passes after random delays
    if (sweep_start && sweep_pass == PASS_COMPARE) begin
      compare_at = n + pick(1, 300);
      xcheck_at  = chance(20) ? compare_at : n + pick(1, 300);
      analog_at  = chance(20) ? xcheck_at : n + pick(1, 300);
    end
    if (decide) decide_done_at = n + pick(1, 20);
    if (sweep_start && sweep_pass == PASS_AGREED) begin
      xcheck_at = n + pick(1, 250);
      analog_at = chance(30) ? xcheck_at : n + pick(1, 250);
    end
    if (sweep_start && sweep_pass == PASS_VOTE) begin
      vote_done_at = n + pick(1, 60);
      frame_at     = n + pick(1, 80);
      if (!saturate_done && m_period == 100_000 && total_clocks < ResetAt) begin
        frame_at      = n + 70_000;
        saturate_done = 1;
        saturations++;
      end
    end
    if (eval_start) freeze_clear_at = n + 1;

    // drive this clock
    compare_drive   = n == compare_at;
    xcheck_drive    = n == xcheck_at;
    analog_drive    = n == analog_at;
    decide_drive    = n == decide_done_at;
    vote_drive      = n == vote_done_at;
    out_frame_start = n == frame_at || (m_state == M_IDLE && !m_measuring && chance(1));
    if (n == freeze_clear_at) begin
      for (int c = 0; c < NumChan; c++) done_q[c] = 0;
    end
    for (int c = 0; c < NumChan; c++) begin
      if (plan_count[c] != 0 && rise_plan[c][0] == n) begin
        if (!done_q[c]) begin
          done_q[c]    = 1;
          done_rise[c] = n;
        end
        rise_plan[c][0] = rise_plan[c][1];
        plan_count[c]--;
      end
      rx_done[c] = done_q[c];
    end
    if (decide_drive || pick(0, 2999) == 0) begin
      expected = chance(10) ? '0 : NumChan'(pick(1, 15));
    end
    if (pick(0, 19999) == 0) new_config();
    if (n == SaturateAt && total_clocks < ResetAt) new_config();

    // model transition into the next clock
    all_done = expected != '0;
    for (int c = 0; c < NumChan; c++) begin
      fresh = done_q[c] && m_cycle != 0 && done_rise[c] > m_tick_clock + m_open;
      if (expected[c] && !fresh) all_done = 0;
    end
    trigger = !m_evaluated && ((in_window(n) && all_done) || close_clock(n));
    if (trigger) m_evaluated = 1;
    if (trigger && !close_clock(n)) early_starts++;
    start         = (trigger || m_pending) && m_state == M_IDLE;

    x_eval_start  = 0;
    x_sweep_start = 0;
    x_decide      = 0;
    x_boundary    = 0;

    frame_seen    = m_measuring && out_frame_start;
    if (frame_seen) begin
      m_latency     = (n - m_start_clock > 65535) ? 65535 : n - m_start_clock;
      m_latency_max = m_latency > m_latency_max ? m_latency : m_latency_max;
      m_measuring   = 0;
    end

    case (m_state)
      M_IDLE: begin
        if (start) begin
          x_eval_start  = 1;
          m_eval_cycle  = m_pending ? m_pending_cycle : m_cycle;
          m_state       = M_SETTLE;
          m_measuring   = 1;
          m_start_clock = n + 1;
          evaluations++;
          if (m_pending) deferred_starts++;
        end
      end
      M_SETTLE: begin
        x_sweep_start = 1;
        m_pass        = PASS_COMPARE;
        m_seen        = '0;
        m_state       = M_COMPARE;
      end
      M_COMPARE: begin
        m_seen |= {analog_drive, xcheck_drive, compare_drive};
        if (m_seen == 3'b111) begin
          m_seen   = '0;
          x_decide = 1;
          m_state  = M_DECIDE;
        end
      end
      M_DECIDE: begin
        if (decide_drive) begin
          x_sweep_start = 1;
          m_pass        = PASS_AGREED;
          m_state       = M_AGREED;
        end
      end
      M_AGREED: begin
        m_seen |= {analog_drive, xcheck_drive, 1'b1};
        if (m_seen == 3'b111) begin
          m_seen        = '0;
          x_sweep_start = 1;
          m_pass        = PASS_VOTE;
          m_state       = M_VOTE;
        end
      end
      M_VOTE: begin
        if (vote_drive) begin
          x_boundary = 1;
          m_state    = M_IDLE;
        end
      end
      default: ;
    endcase

    if (start) begin
      m_pending = m_pending && trigger;
      if (m_pending) m_pending_cycle = m_cycle;
    end else if (trigger) begin
      if (m_pending) begin
        errors++;
        $error("clock %0d: stimulus made two evaluations wait", n);
      end
      m_pending       = 1;
      m_pending_cycle = m_cycle;
    end
  endtask

  // reset values while the reset is asserted
  task automatic check_reset_values();
    check(!tick && cycle == 0 && !win_active && !win_close_pulse && !win_bank, "reset timer");
    check(!eval_start && eval_cycle == 0 && !eval_busy && !sweep_start, "reset evaluation");
    check(!decide && !cfg_boundary && !idle && eval_latency == 0 && eval_latency_max == 0,
          "reset sequence");
    check(!us_tick && !sec_tick && usec == 0 && sec == 0, "reset time base");
  endtask

  task automatic drive_idle_inputs();
    rx_done         = '0;
    compare_drive   = 0;
    xcheck_drive    = 0;
    analog_drive    = 0;
    decide_drive    = 0;
    vote_drive      = 0;
    out_frame_start = 0;
  endtask

  initial begin
    seed_var = Seed;
    void'($value$plusargs("seed=%d", seed_var));
    void'($urandom(seed_var));
    errors          = 0;
    checks          = 0;
    total_clocks    = 0;
    evaluations     = 0;
    early_starts    = 0;
    deferred_starts = 0;
    saturations     = 0;
    seconds_seen    = 0;
    saturate_done   = 0;
    expected        = '1;
    fast_mode       = 0;
    drive_idle_inputs();
    model_reset();
    new_config();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_reset_values();
    rst_n = 1'b1;
    new_config();

    // random traffic with a directed latency overflow, then a reset in mid-cycle
    while (total_clocks < ResetAt) begin
      step();
      @(negedge clk);
      n++;
      total_clocks++;
    end
    check(saturations == 1 && eval_latency_max == 16'hFFFF, "latency saturation not reached");
    #3 rst_n = 1'b0;
    drive_idle_inputs();
    #4 check_reset_values();
    @(negedge clk);
    check_reset_values();
    model_reset();
    rst_n = 1'b1;

    // random traffic after the reset
    while (n < RandomClocks) begin
      step();
      @(negedge clk);
      n++;
      total_clocks++;
    end

    // The second rolls over after 64,000,000 clocks, which takes over a minute to simulate, so
    // that part runs only with +full_second.
    if ($test$plusargs("full_second")) begin
      drive_idle_inputs();
      expected  = '0;
      fast_mode = 1;
      #((ClkPerSec - WrapMargin - RandomClocks - 1) * 10 + 5);
      @(negedge clk);
      total_clocks += ClkPerSec - WrapMargin - RandomClocks;
      n = ClkPerSec - WrapMargin;
      while (n < ClkPerSec + WrapMargin) begin
        check(us_tick === (n % 64'(ClkPerUs) == 0), "us_tick near the second");
        check(usec === 20'((n / 64'(ClkPerUs)) % 1_000_000), "usec near the second");
        check(sec === 32'(n / ClkPerSec), "sec near the second");
        check(sec_tick === (n % ClkPerSec == 0), "sec_tick near the second");
        seconds_seen += 32'(sec_tick);
        @(negedge clk);
        n++;
        total_clocks++;
      end
      check(seconds_seen == 1 && sec == 1, "second rollover not seen");
    end

    check(early_starts > 30 && deferred_starts > 5 && evaluations > 150, $sformatf(
          "scenario mix: %0d evaluations, %0d early, %0d deferred",
          evaluations,
          early_starts,
          deferred_starts
          ));
    $display("cycle_seq: %0d clocks, %0d evaluations, %0d early, %0d deferred, %0d checks",
             total_clocks, evaluations, early_starts, deferred_starts, checks);
    check(idle_checks > 100, $sformatf("idle_left checked %0d times", idle_checks));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // idle_left_o counts the clocks until the next window opens

  always @(negedge rst_n) idle_armed = 1'b0;

  // the bench changes the configuration at random clocks, the top only at the boundary
  always @(negedge clk) begin
    if (!rst_n) begin
      idle_armed = 1'b0;
      win_active_prev = 1'b0;
    end else begin
      idle_clock++;
      if (idle_armed && idle_config != {period, win_open}) idle_armed = 1'b0;
      if (win_active && !win_active_prev && idle_armed) begin
        check(idle_clock == open_expected, $sformatf(
              "idle_left: window opened at %0d, expected %0d", idle_clock, open_expected));
        idle_checks++;
        idle_armed = 1'b0;
      end
      if (idle) begin
        open_expected = idle_clock + 64'(idle_left);
        idle_config = {period, win_open};
        idle_armed = 1'b1;
      end
      win_active_prev = win_active;
    end
  end

  // cycle watchdog
  initial begin
    #(Watchdog * 10);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
