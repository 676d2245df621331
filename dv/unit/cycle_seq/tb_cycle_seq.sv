module tb_cycle_seq;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h5EC0_0001;
  localparam longint unsigned ClkPerSec = 64_000_000;
  localparam longint unsigned ResetAt = 700_000;
  localparam longint unsigned SaturateAt = 400_000;
  localparam longint unsigned RandomClocks = 1_000_000;
  localparam longint unsigned WrapMargin = 3000;
  localparam longint unsigned ResetLatest = ResetAt + 200_000;
  localparam int unsigned PlanSlots = 4;
  localparam longint unsigned Watchdog = ResetLatest + ClkPerSec + 100_000;
  localparam int unsigned AdjustWidth = PairAdjustWidth;
  // a pulse that follows a carried remainder of -65,535 with a correction of +65,535
  localparam longint PulseMax = 131_070;

  logic                              clk;
  logic                              rst_n;
  logic        [               31:0] period;
  logic        [               31:0] win_open;
  logic        [               31:0] win_close;
  logic        [        NumChan-1:0] rx_done;
  logic        [        NumChan-1:0] expected;
  logic                              tick_adjust_valid;
  logic signed [PairAdjustWidth-1:0] tick_adjust;
  logic                              cycle_load_valid;
  logic        [               31:0] cycle_load;
  logic                              tick;
  logic        [               31:0] cycle;
  logic        [               31:0] since_tick;
  logic                              win_active;
  logic                              win_close_pulse;
  logic                              win_bank;
  logic                              eval_start;
  logic        [               31:0] eval_cycle;
  logic                              eval_bank;
  logic                              eval_busy;
  logic                              sweep_start;
  pass_e                             sweep_pass;
  logic                              compare_done;
  logic                              xcheck_done;
  logic                              analog_done;
  logic                              decide;
  logic                              decide_done;
  logic                              vote_done;
  logic                              vote_wait;
  logic                              vote_go;
  logic                              vote_ready;
  logic                              fast_mode;
  logic                              compare_drive;
  logic                              xcheck_drive;
  logic                              analog_drive;
  logic                              decide_drive;
  logic                              vote_drive;
  logic                              cfg_boundary;
  logic                              idle;
  logic        [               31:0] idle_left;
  logic                              out_frame_start;
  logic        [               15:0] eval_latency;
  logic        [               15:0] eval_latency_max;
  logic                              us_tick;
  logic                              sec_tick;
  logic        [               19:0] usec;
  logic        [               31:0] sec;

  ery_cycle_seq u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .period_i           (period),
      .win_open_i         (win_open),
      .win_close_i        (win_close),
      .rx_done_i          (rx_done),
      .expected_i         (expected),
      .tick_adjust_valid_i(tick_adjust_valid),
      .tick_adjust_i      (tick_adjust),
      .cycle_load_valid_i (cycle_load_valid),
      .cycle_load_i       (cycle_load),
      .tick_o             (tick),
      .cycle_o            (cycle),
      .since_tick_o       (since_tick),
      .win_active_o       (win_active),
      .win_close_o        (win_close_pulse),
      .win_bank_o         (win_bank),
      .eval_start_o       (eval_start),
      .eval_cycle_o       (eval_cycle),
      .eval_bank_o        (eval_bank),
      .eval_busy_o        (eval_busy),
      .sweep_start_o      (sweep_start),
      .sweep_pass_o       (sweep_pass),
      .compare_done_i     (compare_done),
      .xcheck_done_i      (xcheck_done),
      .analog_done_i      (analog_done),
      .decide_o           (decide),
      .decide_done_i      (decide_done),
      .vote_done_i        (vote_done),
      .vote_wait_i        (vote_wait),
      .vote_go_i          (vote_go),
      .vote_ready_o       (vote_ready),
      .cfg_boundary_o     (cfg_boundary),
      .idle_o             (idle),
      .idle_left_o        (idle_left),
      .out_frame_start_i  (out_frame_start),
      .eval_latency_o     (eval_latency),
      .eval_latency_max_o (eval_latency_max),
      .us_tick_o          (us_tick),
      .sec_tick_o         (sec_tick),
      .usec_o             (usec),
      .sec_o              (sec)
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
  int unsigned idle_adjusts;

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
    M_WAIT,
    M_VOTE
  } model_state_e;

  longint unsigned       n;
  longint unsigned       total_clocks;
  int unsigned           errors;
  int unsigned           checks;

  longint unsigned       m_next_tick;
  longint unsigned       m_tick_clock;
  bit                    m_started;
  longint unsigned       m_cycle;
  bit                    m_load_pending;
  longint unsigned       m_load_value;
  longint unsigned       m_wait_from;
  longint unsigned       m_open;
  longint unsigned       m_close;
  longint unsigned       m_period;
  bit                    m_evaluated;
  bit                    m_pending;
  longint unsigned       m_pending_cycle;
  model_state_e          m_state;
  bit              [2:0] m_seen;
  longint unsigned       m_windows;
  longint unsigned       m_eval_windows;
  longint unsigned       m_pending_windows;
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
  bit                    done_q            [NumChan];
  longint unsigned       done_rise         [NumChan];
  longint unsigned       rise_plan         [NumChan] [PlanSlots];
  bit                    rise_valid        [NumChan] [PlanSlots];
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

  // pairing stimulus: one correction and one load plan per cycle, one wait plan per evaluation
  typedef enum {
    ADJ_NONE,
    ADJ_RANDOM,
    ADJ_ON_TICK,
    ADJ_BEFORE_TICK,
    ADJ_ON_CLOSE,
    ADJ_TOO_EARLY,
    ADJ_CUT_WINDOW,
    ADJ_LIMIT
  } adjust_kind_e;

  typedef enum {
    LOAD_NONE,
    LOAD_RANDOM,
    LOAD_BEFORE_TICK,
    LOAD_ON_TICK,
    LOAD_WITH_ADJUST
  } load_kind_e;

  typedef enum {
    WAIT_NONE,
    WAIT_GO,
    WAIT_DROP
  } wait_kind_e;

  bit              pair_mode;
  bit              reset_hunt;
  adjust_kind_e    adjust_kind;
  longint unsigned adjust_at;
  longint          adjust_value;
  bit              adjust_again;
  int unsigned     adjusts_this_cycle;
  bit              config_changed;
  load_kind_e      load_kind;
  longint unsigned load_at;
  wait_kind_e      wait_kind;
  longint unsigned wait_delay;
  bit              wait_long;
  int unsigned     adjust_count;
  int unsigned     clocks_since_adjust;

  // pairing coverage
  int unsigned     cov_adjust_up;
  int unsigned     cov_adjust_down;
  int unsigned     cov_limit_up;
  int unsigned     cov_limit_down;
  int unsigned     cov_on_tick;
  int unsigned     cov_before_tick;
  int unsigned     cov_on_close;
  int unsigned     cov_second_floor;
  int unsigned     cov_close_floor;
  int unsigned     cov_twice;
  int unsigned     cov_after_period_change;
  int unsigned     cov_loads;
  int unsigned     cov_load_before_tick;
  int unsigned     cov_load_on_tick;
  int unsigned     cov_load_with_adjust;
  int unsigned     cov_load_wrap;
  int unsigned     cov_wait_go;
  int unsigned     cov_go_at_rise;
  int unsigned     cov_wait_drop;
  int unsigned     cov_go_ignored;
  int unsigned     cov_no_wait;
  int unsigned     cov_late_open;
  int unsigned     cov_adjust_unstarted;
  int unsigned     cov_load_unstarted;
  bit              reset_in_wait;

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
    return m_started && clock >= m_tick_clock + m_open && clock <= m_tick_clock + m_close;
  endfunction

  function automatic bit open_clock(longint unsigned clock);
    return m_started && clock == m_tick_clock + m_open;
  endfunction

  function automatic bit close_clock(longint unsigned clock);
    return m_started && clock == m_tick_clock + m_close;
  endfunction

  task automatic model_reset();
    n                  = 0;
    m_next_tick        = 64'(FirstTickDelay - 1);
    m_tick_clock       = 0;
    m_started          = 0;
    m_cycle            = 0;
    m_load_pending     = 0;
    m_load_value       = 0;
    m_wait_from        = 0;
    adjust_kind        = ADJ_NONE;
    load_kind          = LOAD_NONE;
    wait_kind          = WAIT_NONE;
    adjust_again       = 0;
    adjusts_this_cycle = 0;
    config_changed     = 0;
    m_open             = 0;
    m_close            = 0;
    m_period           = 0;
    m_evaluated        = 0;
    m_pending          = 0;
    m_pending_cycle    = 0;
    m_state            = M_IDLE;
    m_seen             = '0;
    m_windows          = 0;
    m_eval_windows     = 0;
    m_pending_windows  = 0;
    m_idle             = 0;
    m_measuring        = 0;
    m_start_clock      = 0;
    m_latency          = 0;
    m_latency_max      = 0;
    m_eval_cycle       = 0;
    m_pass             = PASS_COMPARE;
    x_eval_start       = 0;
    x_sweep_start      = 0;
    x_decide           = 0;
    x_boundary         = 0;
    compare_at         = '1;
    xcheck_at          = '1;
    analog_at          = '1;
    decide_done_at     = '1;
    vote_done_at       = '1;
    frame_at           = '1;
    freeze_clear_at    = '1;
    for (int c = 0; c < NumChan; c++) begin
      done_q[c]    = 0;
      done_rise[c] = 0;
      for (int slot = 0; slot < PlanSlots; slot++) rise_valid[c][slot] = 0;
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
    pair_mode = reset_hunt || !m_started || chance(60);
    config_changed = 1;
  endtask

  // frame ends of one cycle, as done flag rises
  task automatic plan_frames();
    bit early_cycle;
    bit held;
    early_cycle = chance(50);
    held        = m_state != M_IDLE && wait_kind != WAIT_NONE && wait_long;

    // A long vote wait can hold a waiting start until this window opens, and a frame that
    // ended soon after the opening would then make a second evaluation wait. Frames left
    // from a cycle that a correction shortened are dropped for the same reason.
    if (held) begin
      for (int c = 0; c < NumChan; c++) begin
        for (int slot = 0; slot < PlanSlots; slot++) rise_valid[c][slot] = 0;
      end
    end
    for (int c = 0; c < NumChan; c++) begin
      longint unsigned open_at;
      longint unsigned close_at;
      longint unsigned end_at;
      longint unsigned mode;
      open_at  = m_tick_clock + m_open;
      close_at = m_tick_clock + m_close;
      mode     = pick(0, 9);
      if (m_open <= 2 && m_close + 1 == m_period) mode = early_cycle ? 7 : 9;
      if (held && mode <= 2) mode = 7;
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
      // Corrections can shorten a cycle, so a late frame may still be waiting when the next
      // cycle plans its own. A frame without a free slot is simply not sent.
      if (end_at != '1) begin
        for (int slot = 0; slot < PlanSlots; slot++) begin
          if (!rise_valid[c][slot]) begin
            rise_plan[c][slot]  = end_at + 1;
            rise_valid[c][slot] = 1;
            break;
          end
        end
      end
    end
  endtask

  function automatic longint unsigned load_value();
    if (chance(30)) return 64'hFFFF_FFFF - pick(0, 1);
    if (chance(50)) return (m_cycle + pick(0, 4) + 64'hFFFF_FFFF) & 64'hFFFF_FFFF;
    return 64'($urandom);
  endfunction

  // corrections and loads of one cycle, drawn at its tick
  task automatic plan_cycle();
    longint unsigned length;
    int unsigned     draw;
    length             = m_next_tick - m_tick_clock;
    adjusts_this_cycle = 0;
    config_changed     = 0;
    adjust_kind        = ADJ_NONE;
    load_kind          = LOAD_NONE;
    adjust_again       = chance(10);
    if (!pair_mode) return;

    draw = 32'(pick(0, 19));
    case (draw)
      0, 1, 2, 3, 4: adjust_kind = ADJ_NONE;
      5, 6, 7, 8, 9: adjust_kind = ADJ_RANDOM;
      10, 11: adjust_kind = ADJ_ON_TICK;
      12, 13: adjust_kind = ADJ_BEFORE_TICK;
      14: adjust_kind = ADJ_ON_CLOSE;
      15, 16: adjust_kind = ADJ_TOO_EARLY;
      17: adjust_kind = ADJ_CUT_WINDOW;
      default: adjust_kind = (cov_limit_up < 3 || cov_limit_down < 3) ? ADJ_LIMIT : ADJ_RANDOM;
    endcase

    // long cycles carry the latency overflow, which a shortened cycle would cut off
    if (m_period >= 50_000) adjust_kind = ADJ_NONE;
    case (adjust_kind)
      ADJ_RANDOM: begin
        adjust_at    = m_tick_clock + pick(0, length - 1);
        adjust_value = longint'(pick(0, 1500)) * (chance(50) ? 1 : -1);
      end
      ADJ_ON_TICK: begin
        adjust_at    = m_tick_clock;
        adjust_value = longint'(pick(0, 1500)) * (chance(50) ? 1 : -1);
      end
      ADJ_BEFORE_TICK: adjust_value = longint'(pick(0, 300)) * (chance(50) ? 1 : -1);
      ADJ_ON_CLOSE: begin
        adjust_at    = m_tick_clock + m_close;
        adjust_value = longint'(pick(0, 1500)) * (chance(50) ? 1 : -1);
      end
      // here adjust_at counts the clocks before the tick
      ADJ_TOO_EARLY: begin
        adjust_at    = pick(1, 6);
        adjust_value = 1 - longint'(adjust_at) - longint'(pick(0, 200));
      end
      ADJ_CUT_WINDOW: begin
        adjust_at    = m_tick_clock + pick(0, m_close - 1);
        adjust_value = -longint'(length - m_close) - longint'(pick(0, 500));
      end
      ADJ_LIMIT: begin
        adjust_at    = m_tick_clock + pick(0, length - 1);
        adjust_value = cov_limit_up < cov_limit_down ? PulseMax : -PulseMax;
      end
      default: ;
    endcase

    draw = 32'(pick(0, 19));
    case (draw)
      0, 1, 2, 3: begin
        load_kind = LOAD_RANDOM;
        load_at   = m_tick_clock + pick(0, length - 1);
      end
      4, 5: load_kind = LOAD_BEFORE_TICK;
      6, 7: load_kind = LOAD_ON_TICK;
      8, 9: begin
        load_kind    = LOAD_WITH_ADJUST;
        adjust_kind  = ADJ_BEFORE_TICK;
        adjust_value = longint'(pick(0, 300)) * (chance(50) ? 1 : -1);
      end
      default: load_kind = reset_hunt ? LOAD_RANDOM : LOAD_NONE;
    endcase
    if (reset_hunt && load_kind == LOAD_RANDOM) load_at = m_tick_clock + pick(0, m_close);
  endtask

  // wait plan of one evaluation
  task automatic plan_wait();
    int unsigned draw;
    wait_kind = WAIT_NONE;
    if (!pair_mode) return;
    draw = 32'(pick(0, 19));
    case (draw)
      0, 1, 2, 3, 4: wait_kind = WAIT_NONE;
      5, 6, 7, 8: wait_kind = WAIT_DROP;
      default: wait_kind = WAIT_GO;
    endcase
    if (reset_hunt) wait_kind = WAIT_GO;
    wait_delay = chance(30) ? 0 : pick(1, 300);
    wait_long  = chance(15);
    if (wait_long) wait_delay = 12_000;
    if (m_period >= 50_000 && chance(30)) wait_delay = pick(4100, 6000);
    if (m_period >= 50_000 && !saturate_done) wait_kind = WAIT_NONE;
    if (reset_hunt) wait_delay = pick(100, 600);
  endtask

  // sequencer inputs for pairing on this clock, and their effect on the model
  task automatic drive_pairing();
    bit adjust_now;
    bit load_now;
    bit before_tick;
    longint target;
    longint floor_second;
    longint floor_close;
    longint floor_clock;

    tick_adjust_valid = 0;
    cycle_load_valid  = 0;
    vote_wait         = 0;
    vote_go           = 0;
    tick_adjust       = '0;
    cycle_load        = '0;
    if (!pair_mode) return;
    tick_adjust = AdjustWidth'($urandom);
    cycle_load  = $urandom;

    // corrections
    adjust_now  = 0;
    case (adjust_kind)
      ADJ_RANDOM, ADJ_ON_TICK, ADJ_ON_CLOSE, ADJ_CUT_WINDOW, ADJ_LIMIT: adjust_now = n == adjust_at;
      ADJ_BEFORE_TICK: adjust_now = n + 1 == m_next_tick;
      ADJ_TOO_EARLY: adjust_now = n + adjust_at == m_next_tick;
      default: ;
    endcase
    if (!m_started && pick(0, 499) == 0) begin
      adjust_now   = 1;
      adjust_value = longint'(pick(0, 3000)) - 1500;
      cov_adjust_unstarted++;
    end
    if (adjust_now) begin
      tick_adjust_valid = 1;
      tick_adjust       = AdjustWidth'(adjust_value);
    end

    // loads
    load_now = 0;
    case (load_kind)
      LOAD_RANDOM: load_now = n == load_at;
      LOAD_BEFORE_TICK, LOAD_WITH_ADJUST: load_now = n + 1 == m_next_tick;
      LOAD_ON_TICK: load_now = m_started && n == m_tick_clock;
      default: ;
    endcase
    // none after the mid-run reset, which must have dropped the load pending at it
    if (!m_started && total_clocks < ResetAt && pick(0, 999) == 0) begin
      load_now = 1;
      cov_load_unstarted++;
    end
    if (load_now) begin
      cycle_load_valid = 1;
      cycle_load       = 32'(load_value());
    end

    // vote wait, with noise where the sequencer does not look at it
    vote_wait = chance(50);
    vote_go   = chance(2);
    if (m_state == M_AGREED) begin
      vote_wait = wait_kind != WAIT_NONE;
      vote_go   = chance(30);
    end
    if (m_state == M_WAIT) begin
      vote_wait = 1;
      vote_go   = 0;
      // a long wait holds a waiting start until the next window has opened
      if (n >= m_wait_from + wait_delay ||
          (m_pending && (!wait_long || m_windows != m_pending_windows))) begin
        if (wait_kind == WAIT_DROP) begin
          vote_wait = 0;
          cov_wait_drop++;
        end else begin
          vote_go = 1;
          cov_wait_go++;
          if (n == m_wait_from) cov_go_at_rise++;
        end
      end
    end

    // model: a correction moves the next tick, a load sets the number it starts
    before_tick = m_started && n + 1 == m_next_tick;
    if (tick_adjust_valid && m_started) begin
      target       = longint'(m_next_tick) + adjust_value;
      floor_second = longint'(n) + 2;
      floor_close  = longint'(m_tick_clock + m_close) + 1;
      floor_clock  = floor_second > floor_close ? floor_second : floor_close;
      if (adjust_value > 0) cov_adjust_up++;
      if (adjust_value < 0) cov_adjust_down++;
      if (adjust_value == PulseMax) cov_limit_up++;
      if (adjust_value == -PulseMax) cov_limit_down++;
      if (n == m_tick_clock) cov_on_tick++;
      if (before_tick) cov_before_tick++;
      if (n == m_tick_clock + m_close) cov_on_close++;
      if (target < floor_second && floor_second >= floor_close) cov_second_floor++;
      if (target < floor_close && floor_close > floor_second) cov_close_floor++;
      if (adjusts_this_cycle != 0) cov_twice++;
      if (config_changed) cov_after_period_change++;
      m_next_tick = 64'(target < floor_clock ? floor_clock : target);
      adjusts_this_cycle++;
      adjust_count++;
      clocks_since_adjust = 0;
      if (adjust_again && adjusts_this_cycle == 1) begin
        adjust_kind  = ADJ_RANDOM;
        adjust_at    = n + pick(1, 2000);
        adjust_value = longint'(pick(0, 1500)) * (chance(50) ? 1 : -1);
      end else begin
        adjust_kind = ADJ_NONE;
      end
    end
    if (cycle_load_valid) begin
      if (before_tick && !tick_adjust_valid) cov_load_before_tick++;
      if (before_tick && tick_adjust_valid) cov_load_with_adjust++;
      if (m_started && n == m_tick_clock) cov_load_on_tick++;
      cov_loads++;
      m_load_pending = 1;
      m_load_value   = 64'(cycle_load);
      load_kind      = LOAD_NONE;
    end
  endtask

  // model and scoreboard, one pass per clock
  task automatic step();
    bit trigger;
    bit start;
    bit all_done;
    bit fresh;
    bit frame_seen;

    if (clocks_since_adjust < 3) clocks_since_adjust++;

    // tick
    if (n == m_next_tick) begin
      if (!m_load_pending && m_cycle == 64'hFFFF_FFFF) cov_load_wrap++;
      m_cycle        = m_load_pending ? m_load_value : (m_cycle + 1) & 64'hFFFF_FFFF;
      m_load_pending = 0;
      m_started      = 1;
      m_tick_clock   = n;
      m_open         = 64'(win_open);
      m_close        = 64'(win_close);
      m_period       = 64'(period);
      m_next_tick    = n + m_period;
      m_evaluated    = 0;
      plan_frames();
      plan_cycle();
    end

    // window and idle bookkeeping of this clock
    if (open_clock(n)) m_windows++;
    if (x_boundary) m_idle = m_windows == m_eval_windows;
    else if (open_clock(n)) m_idle = 0;

    // compare outputs
    check(tick === (m_started && n == m_tick_clock), "tick");
    check(cycle === 32'(m_cycle), "cycle");
    check(since_tick === 32'(m_started ? n - m_tick_clock : n), "since_tick");
    check(vote_ready === (m_state == M_WAIT), "vote_ready");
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
      if (!saturate_done && m_period == 100_000 && m_eval_cycle == m_cycle &&
          total_clocks < ResetAt) begin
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
      for (int slot = 0; slot < PlanSlots; slot++) begin
        if (rise_valid[c][slot] && rise_plan[c][slot] == n) begin
          if (!done_q[c]) begin
            done_q[c]    = 1;
            done_rise[c] = n;
          end
          rise_valid[c][slot] = 0;
        end
      end
      rx_done[c] = done_q[c];
    end
    if (decide_drive || pick(0, 2999) == 0) begin
      expected = chance(10) ? '0 : NumChan'(pick(1, 15));
    end
    if (pick(0, 19999) == 0) new_config();
    if (n == SaturateAt && total_clocks < ResetAt) new_config();
    if (pair_mode && x_boundary && chance(15)) new_config();
    drive_pairing();

    // model transition into the next clock
    all_done = expected != '0;
    for (int c = 0; c < NumChan; c++) begin
      fresh = done_q[c] && m_started && done_rise[c] > m_tick_clock + m_open;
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
          x_eval_start   = 1;
          m_eval_cycle   = m_pending ? m_pending_cycle : m_cycle;
          m_eval_windows = m_pending ? m_pending_windows : m_windows;
          if (m_pending && m_windows != m_pending_windows) cov_late_open++;
          m_state       = M_SETTLE;
          m_measuring   = 1;
          m_start_clock = n + 1;
          plan_wait();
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
          m_seen = '0;
          if (vote_wait) begin
            m_state     = M_WAIT;
            m_wait_from = n + 1;
            if (vote_go) cov_go_ignored++;
          end else begin
            x_sweep_start = 1;
            m_pass        = PASS_VOTE;
            m_state       = M_VOTE;
            if (pair_mode) cov_no_wait++;
          end
        end
      end
      M_WAIT: begin
        if (vote_go || !vote_wait) begin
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
      if (m_pending) begin
        m_pending_cycle   = m_cycle;
        m_pending_windows = m_windows;
      end
    end else if (trigger) begin
      if (m_pending) begin
        errors++;
        $error("clock %0d: stimulus made two evaluations wait", n);
      end
      m_pending         = 1;
      m_pending_cycle   = m_cycle;
      m_pending_windows = m_windows;
    end
  endtask

  // reset values while the reset is asserted
  task automatic check_reset_values();
    check(!tick && cycle == 0 && !win_active && !win_close_pulse && !win_bank, "reset timer");
    check(!eval_start && eval_cycle == 0 && !eval_busy && !sweep_start, "reset evaluation");
    check(!decide && !cfg_boundary && !idle && eval_latency == 0 && eval_latency_max == 0,
          "reset sequence");
    check(!us_tick && !sec_tick && usec == 0 && sec == 0, "reset time base");
    check(since_tick == 0 && !vote_ready, "reset pairing outputs");
  endtask

  task automatic drive_idle_inputs();
    rx_done           = '0;
    compare_drive     = 0;
    xcheck_drive      = 0;
    analog_drive      = 0;
    decide_drive      = 0;
    vote_drive        = 0;
    out_frame_start   = 0;
    tick_adjust_valid = 0;
    tick_adjust       = '0;
    cycle_load_valid  = 0;
    cycle_load        = '0;
    vote_wait         = 0;
    vote_go           = 0;
  endtask

  initial begin
    seed_var = Seed;
    void'($value$plusargs("seed=%d", seed_var));
    void'($urandom(seed_var));
    errors              = 0;
    checks              = 0;
    total_clocks        = 0;
    evaluations         = 0;
    early_starts        = 0;
    deferred_starts     = 0;
    saturations         = 0;
    seconds_seen        = 0;
    saturate_done       = 0;
    reset_hunt          = 0;
    reset_in_wait       = 0;
    adjust_count        = 0;
    clocks_since_adjust = 3;
    expected            = '1;
    fast_mode           = 0;
    drive_idle_inputs();
    model_reset();
    new_config();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_reset_values();
    rst_n = 1'b1;
    new_config();

    // random traffic with a directed latency overflow, then a reset while the vote pass waits
    // with a cycle load pending
    while (total_clocks < ResetAt || (!(m_state == M_WAIT && m_load_pending) &&
                                      total_clocks < ResetLatest)) begin
      if (total_clocks == ResetAt) begin
        reset_hunt = 1;
        pair_mode  = 1;
      end
      step();
      @(negedge clk);
      n++;
      total_clocks++;
    end
    check(saturations == 1 && eval_latency_max == 16'hFFFF, "latency saturation not reached");
    reset_in_wait = m_state == M_WAIT && m_load_pending;
    check(reset_in_wait && vote_ready, "reset not reached in a vote wait with a load pending");
    reset_hunt = 0;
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

    // pairing scenarios reached
    check(cov_adjust_up > 10 && cov_adjust_down > 10, "too few corrections of either sign");
    check(cov_limit_up > 0 && cov_limit_down > 0, "no correction of the largest pulse");
    check(cov_on_tick > 2 && cov_before_tick > 2 && cov_on_close > 0, "no correction on a tick");
    check(cov_twice > 0 && cov_after_period_change > 0, "no repeated or late correction");
    check(cov_second_floor > 2 && cov_close_floor > 0, "no correction held by a floor");
    check(cov_adjust_unstarted > 0 && cov_load_unstarted > 0, "nothing before the first tick");
    check(cov_loads > 10 && cov_load_before_tick > 0 && cov_load_on_tick > 0, "too few loads");
    check(cov_load_with_adjust > 0 && cov_load_wrap > 0, "no load with a correction or wrap");
    check(cov_wait_go > 10 && cov_go_at_rise > 2 && cov_wait_drop > 2, "too few vote waits");
    check(cov_go_ignored > 0 && cov_no_wait > 5, "no early go or pass without a wait");
    check(cov_late_open > 0, "no waiting start after the next window opened");
    $display("cycle_seq: corrections %0d up, %0d down, %0d/%0d at the limit, %0d on tick,",
             cov_adjust_up, cov_adjust_down, cov_limit_up, cov_limit_down, cov_on_tick,
             " %0d before tick, %0d on close, %0d twice, %0d after a change,", cov_before_tick,
             cov_on_close, cov_twice, cov_after_period_change,
             " %0d at the second clock, %0d at the close, %0d before the first tick",
             cov_second_floor, cov_close_floor, cov_adjust_unstarted);
    $display("cycle_seq: loads %0d, %0d before tick, %0d on tick, %0d with a correction,",
             cov_loads, cov_load_before_tick, cov_load_on_tick, cov_load_with_adjust,
             " %0d at the wrap, %0d before the first tick", cov_load_wrap, cov_load_unstarted);
    $display("cycle_seq: vote waits %0d ended by go (%0d at the rise), %0d by a low wait,",
             cov_wait_go, cov_go_at_rise, cov_wait_drop, " %0d early go, %0d passes without wait,",
             cov_go_ignored, cov_no_wait, " %0d waiting starts after the next window opened",
             cov_late_open);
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
      if (idle_armed && (idle_config != {period, win_open} || idle_adjusts != adjust_count)) begin
        idle_armed = 1'b0;
      end
      if (win_active && !win_active_prev && idle_armed) begin
        check(idle_clock == open_expected, $sformatf(
              "idle_left: window opened at %0d, expected %0d", idle_clock, open_expected));
        idle_checks++;
        idle_armed = 1'b0;
      end
      // The count lags a correction by two clocks, and this block may run before or after the
      // step that drives one, so it arms only three clocks after the latest correction.
      if (idle && clocks_since_adjust >= 3) begin
        open_expected = idle_clock + 64'(idle_left);
        idle_config = {period, win_open};
        idle_adjusts = adjust_count;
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
