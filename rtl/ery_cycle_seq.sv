`include "ery_assert.svh"

module ery_cycle_seq
  import ery_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic        [               31:0] period_i,
    input  logic        [               31:0] win_open_i,
    input  logic        [               31:0] win_close_i,
    input  logic        [        NumChan-1:0] rx_done_i,
    input  logic        [        NumChan-1:0] expected_i,
    input  logic                              tick_adjust_valid_i,
    input  logic signed [PairAdjustWidth-1:0] tick_adjust_i,
    input  logic                              cycle_load_valid_i,
    input  logic        [               31:0] cycle_load_i,
    output logic                              tick_o,
    output logic        [               31:0] cycle_o,
    output logic        [               31:0] since_tick_o,
    output logic                              win_active_o,
    output logic                              win_close_o,
    output logic                              win_bank_o,
    output logic                              eval_start_o,
    output logic        [               31:0] eval_cycle_o,
    output logic                              eval_bank_o,
    output logic                              eval_busy_o,
    output logic                              sweep_start_o,
    output pass_e                             sweep_pass_o,
    input  logic                              compare_done_i,
    input  logic                              xcheck_done_i,
    input  logic                              analog_done_i,
    output logic                              decide_o,
    input  logic                              decide_done_i,
    input  logic                              vote_done_i,
    input  logic                              vote_wait_i,
    input  logic                              vote_go_i,
    output logic                              vote_ready_o,
    output logic                              cfg_boundary_o,
    output logic                              idle_o,
    output logic        [               31:0] idle_left_o,
    input  logic                              out_frame_start_i,
    output logic        [               15:0] eval_latency_o,
    output logic        [               15:0] eval_latency_max_o,
    output logic                              us_tick_o,
    output logic                              sec_tick_o,
    output logic        [               19:0] usec_o,
    output logic        [               31:0] sec_o
);

  localparam int unsigned TimeWidth = 32;
  localparam int unsigned LatencyWidth = 16;
  localparam int unsigned UsecWidth = 20;
  localparam int unsigned PrescaleWidth = $clog2(ClkPerUs);
  localparam int unsigned UsecPerSec = 1_000_000;
  localparam int unsigned StallLimit = 4096;
  localparam int unsigned WaitLimit = 2 ** PairLimitWidth;

  localparam logic [TimeWidth-1:0] FirstTickPhase = FirstTickDelay - 2;
  localparam logic [LatencyWidth-1:0] LatencyMax = '1;
  localparam logic [PrescaleWidth-1:0] PrescaleLast = PrescaleWidth'(ClkPerUs - 1);
  localparam logic [UsecWidth-1:0] UsecLast = UsecWidth'(UsecPerSec - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETTLE,
    ST_COMPARE,
    ST_DECIDE,
    ST_AGREED,
    ST_VOTE,
    ST_WAIT
  } seq_state_e;

  typedef struct packed {
    logic compare;
    logic xcheck;
    logic selector;
  } pass_done_t;

  // cycle timer
  logic        [TimeWidth-1:0] phase_q;
  logic        [TimeWidth-1:0] phase_d;
  logic        [TimeWidth-1:0] tick_phase_q;
  logic        [TimeWidth-1:0] tick_phase_d;
  logic        [TimeWidth-1:0] open_q;
  logic        [TimeWidth-1:0] open_d;
  logic        [TimeWidth-1:0] close_q;
  logic        [TimeWidth-1:0] close_d;
  logic                        started_q;
  logic                        started_d;
  logic                        tick_q;
  logic                        tick_d;
  logic        [TimeWidth-1:0] cycle_q;
  logic        [TimeWidth-1:0] cycle_d;
  logic                        win_open_q;
  logic                        win_open_d;
  logic                        win_active_q;
  logic                        win_active_d;
  logic                        win_close_q;
  logic                        win_close_d;

  // tick correction and cycle load
  logic                        adjust;
  logic signed [  TimeWidth:0] adjust_base;
  logic signed [  TimeWidth:0] adjust_step;
  logic signed [  TimeWidth:0] adjust_target;
  logic signed [  TimeWidth:0] adjust_floor;
  logic        [TimeWidth-1:0] adjusted_phase;
  logic                        load_now;
  logic        [TimeWidth-1:0] load_cycle;
  logic                        load_pending_q;
  logic                        load_pending_d;
  logic        [TimeWidth-1:0] load_cycle_q;

  // The corrected tick comes no earlier than the second clock after the correction and never
  // before the clock after the window close, so that a correction cannot cut a window short.
  assign adjust = tick_adjust_valid_i && started_q;
  assign adjust_base = {1'b0, tick_phase_q};
  assign adjust_step = {
    {(TimeWidth - PairAdjustWidth + 1) {tick_adjust_i[PairAdjustWidth-1]}}, tick_adjust_i
  };
  assign adjust_target = adjust_base + adjust_step;
  assign adjust_floor = {1'b0, phase_q < close_q ? close_q : phase_q + 1'b1};
  assign adjusted_phase = adjust_target < adjust_floor ? adjust_floor[TimeWidth-1:0] :
      adjust_target[TimeWidth-1:0];

  assign load_now = cycle_load_valid_i || load_pending_q;
  assign load_cycle = cycle_load_valid_i ? cycle_load_i : load_cycle_q;

  always_comb begin
    tick_d         = !adjust && phase_q == tick_phase_q;
    phase_d        = tick_d ? '0 : phase_q + 1'b1;
    started_d      = started_q || tick_d;
    cycle_d        = tick_d ? (load_now ? load_cycle : cycle_q + 1'b1) : cycle_q;
    load_pending_d = load_now && !tick_d;
    tick_phase_d   = tick_d ? period_i - 1'b1 : adjust ? adjusted_phase : tick_phase_q;
    open_d         = tick_d ? win_open_i : open_q;
    close_d        = tick_d ? win_close_i : close_q;
    win_open_d     = started_d && phase_d == open_d;
    win_active_d   = win_open_d || (win_active_q && !win_close_q && !tick_d);
    win_close_d    = win_active_d && phase_d == close_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= '0;
      tick_phase_q   <= FirstTickPhase;
      open_q         <= '0;
      close_q        <= '0;
      started_q      <= 1'b0;
      tick_q         <= 1'b0;
      cycle_q        <= '0;
      win_open_q     <= 1'b0;
      win_active_q   <= 1'b0;
      win_close_q    <= 1'b0;
      load_pending_q <= 1'b0;
      load_cycle_q   <= '0;
    end else begin
      phase_q        <= phase_d;
      tick_phase_q   <= tick_phase_d;
      open_q         <= open_d;
      close_q        <= close_d;
      started_q      <= started_d;
      tick_q         <= tick_d;
      cycle_q        <= cycle_d;
      win_open_q     <= win_open_d;
      win_active_q   <= win_active_d;
      win_close_q    <= win_close_d;
      load_pending_q <= load_pending_d;
      load_cycle_q   <= load_cycle;
    end
  end

  // evaluation request
  logic       [  NumChan-1:0] stale_q;
  logic       [  NumChan-1:0] stale_d;
  logic       [  NumChan-1:0] stale_now;
  logic                       all_done;
  logic                       trigger;
  logic                       evaluated_q;
  logic                       evaluated_d;
  logic                       pending_q;
  logic                       pending_d;
  logic       [TimeWidth-1:0] pending_cycle_q;
  logic       [TimeWidth-1:0] pending_cycle_d;
  logic                       start_eval;

  seq_state_e                 state_q;
  seq_state_e                 state_d;

  // A frame that ends inside the window raises its done flag after the open clock. A flag that is
  // already high at the open clock is left from an earlier frame (a late frame or a babble frame
  // after an early start), so it is ignored until the receiver drops it at the next freeze.
  assign stale_now = win_open_q ? rx_done_i : stale_q;
  assign stale_d = stale_now & rx_done_i;
  assign all_done = (expected_i != '0) && ((rx_done_i & ~stale_now & expected_i) == expected_i);
  assign trigger = !evaluated_q && ((win_active_q && all_done) || win_close_q);
  assign start_eval = (trigger || pending_q) && state_q == ST_IDLE;

  always_comb begin
    evaluated_d     = tick_d ? 1'b0 : evaluated_q || trigger;
    pending_d       = pending_q;
    pending_cycle_d = pending_cycle_q;
    if (start_eval) begin
      pending_d       = pending_q && trigger;
      pending_cycle_d = cycle_q;
    end else if (trigger) begin
      pending_d       = 1'b1;
      pending_cycle_d = cycle_q;
    end
  end

  // pass sequence
  pass_done_t                 seen_q;
  pass_done_t                 seen_d;
  pass_done_t                 seen_now;
  logic                       eval_start_q;
  logic       [TimeWidth-1:0] eval_cycle_q;
  logic       [TimeWidth-1:0] eval_cycle_d;
  logic                       sweep_start_q;
  logic                       sweep_start_d;
  pass_e                      sweep_pass_q;
  pass_e                      sweep_pass_d;
  logic                       decide_q;
  logic                       decide_d;
  logic                       boundary_q;
  logic                       boundary_d;

  assign seen_now.compare  = seen_q.compare || compare_done_i;
  assign seen_now.xcheck   = seen_q.xcheck || xcheck_done_i;
  assign seen_now.selector = seen_q.selector || analog_done_i;

  always_comb begin
    state_d       = state_q;
    seen_d        = seen_q;
    eval_cycle_d  = eval_cycle_q;
    sweep_start_d = 1'b0;
    sweep_pass_d  = sweep_pass_q;
    decide_d      = 1'b0;
    boundary_d    = 1'b0;

    case (state_q)
      ST_IDLE: begin
        if (start_eval) begin
          eval_cycle_d = pending_q ? pending_cycle_q : cycle_q;
          state_d      = ST_SETTLE;
        end
      end

      // The receivers register their verdicts at the end of the evaluation start clock, so the
      // compare pass starts one clock later and the sweep samples its read set from them.
      ST_SETTLE: begin
        sweep_start_d = 1'b1;
        sweep_pass_d  = PASS_COMPARE;
        seen_d        = '0;
        state_d       = ST_COMPARE;
      end

      ST_COMPARE: begin
        seen_d = seen_now;
        if (seen_now.compare && seen_now.xcheck && seen_now.selector) begin
          seen_d   = '0;
          decide_d = 1'b1;
          state_d  = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        if (decide_done_i) begin
          sweep_start_d = 1'b1;
          sweep_pass_d  = PASS_AGREED;
          state_d       = ST_AGREED;
        end
      end

      ST_AGREED: begin
        seen_d = seen_now;
        if (seen_now.xcheck && seen_now.selector) begin
          seen_d = '0;
          if (vote_wait_i) begin
            state_d = ST_WAIT;
          end else begin
            sweep_start_d = 1'b1;
            sweep_pass_d  = PASS_VOTE;
            state_d       = ST_VOTE;
          end
        end
      end

      ST_WAIT: begin
        if (vote_go_i || !vote_wait_i) begin
          sweep_start_d = 1'b1;
          sweep_pass_d  = PASS_VOTE;
          state_d       = ST_VOTE;
        end
      end

      ST_VOTE: begin
        if (vote_done_i) begin
          boundary_d = 1'b1;
          state_d    = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q         <= '0;
      evaluated_q     <= 1'b0;
      pending_q       <= 1'b0;
      pending_cycle_q <= '0;
      state_q         <= ST_IDLE;
      seen_q          <= '0;
      eval_start_q    <= 1'b0;
      eval_cycle_q    <= '0;
      sweep_start_q   <= 1'b0;
      sweep_pass_q    <= PASS_COMPARE;
      decide_q        <= 1'b0;
      boundary_q      <= 1'b0;
    end else begin
      stale_q         <= stale_d;
      evaluated_q     <= evaluated_d;
      pending_q       <= pending_d;
      pending_cycle_q <= pending_cycle_d;
      state_q         <= state_d;
      seen_q          <= seen_d;
      eval_start_q    <= start_eval;
      eval_cycle_q    <= eval_cycle_d;
      sweep_start_q   <= sweep_start_d;
      sweep_pass_q    <= sweep_pass_d;
      decide_q        <= decide_d;
      boundary_q      <= boundary_d;
    end
  end

  // idle time
  logic opened_q;
  logic opened_d;
  logic late_open_q;
  logic late_open_d;
  logic new_pending;
  logic idle_q;
  logic idle_d;

  // A held vote pass can keep an evaluation busy past the next window opening. A start that
  // waited then keeps that opening, so the idle flag never rises for a window already open.
  assign new_pending = trigger && (!start_eval || pending_q);

  always_comb begin
    late_open_d = new_pending ? win_open_d : late_open_q || win_open_d;
    opened_d    = start_eval ? win_open_d || (pending_q && late_open_q) : opened_q || win_open_d;
    idle_d      = idle_q && !win_open_d;
    if (boundary_d) begin
      idle_d = !opened_q && !win_open_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q    <= 1'b0;
      late_open_q <= 1'b0;
      idle_q      <= 1'b0;
    end else begin
      opened_q    <= opened_d;
      late_open_q <= late_open_d;
      idle_q      <= idle_d;
    end
  end

  // clocks left until the next window opens
  logic [TimeWidth-1:0] idle_left_q;
  logic [TimeWidth-1:0] idle_left_d;

  always_comb begin
    if (phase_q < open_q) begin
      idle_left_d = open_q - phase_q - 1'b1;
    end else begin
      idle_left_d = tick_phase_q - phase_q + win_open_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_left_q <= '0;
    end else begin
      idle_left_q <= idle_left_d;
    end
  end

  // evaluation latency
  logic                    measuring_q;
  logic                    measuring_d;
  logic [LatencyWidth-1:0] latency_count_q;
  logic [LatencyWidth-1:0] latency_count_d;
  logic [LatencyWidth-1:0] latency_q;
  logic [LatencyWidth-1:0] latency_d;
  logic [LatencyWidth-1:0] latency_max_q;
  logic [LatencyWidth-1:0] latency_max_d;
  logic                    frame_seen;

  assign frame_seen = measuring_q && out_frame_start_i;

  always_comb begin
    measuring_d     = measuring_q && !out_frame_start_i;
    latency_count_d = latency_count_q;
    latency_d       = latency_q;
    latency_max_d   = latency_max_q;
    if (measuring_q && latency_count_q != LatencyMax) begin
      latency_count_d = latency_count_q + 1'b1;
    end
    if (frame_seen) begin
      latency_d = latency_count_q;
      if (latency_count_q > latency_max_q) begin
        latency_max_d = latency_count_q;
      end
    end
    if (start_eval) begin
      measuring_d     = 1'b1;
      latency_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measuring_q     <= 1'b0;
      latency_count_q <= '0;
      latency_q       <= '0;
      latency_max_q   <= '0;
    end else begin
      measuring_q     <= measuring_d;
      latency_count_q <= latency_count_d;
      latency_q       <= latency_d;
      latency_max_q   <= latency_max_d;
    end
  end

  // microsecond and second time base
  logic [PrescaleWidth-1:0] prescale_q;
  logic                     us_wrap;
  logic                     sec_wrap;
  logic                     us_tick_q;
  logic                     sec_tick_q;
  logic [    UsecWidth-1:0] usec_q;
  logic [    TimeWidth-1:0] sec_q;

  assign us_wrap  = prescale_q == PrescaleLast;
  assign sec_wrap = us_wrap && usec_q == UsecLast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      us_tick_q  <= 1'b0;
      sec_tick_q <= 1'b0;
      usec_q     <= '0;
      sec_q      <= '0;
    end else begin
      prescale_q <= us_wrap ? '0 : prescale_q + 1'b1;
      us_tick_q  <= us_wrap;
      sec_tick_q <= sec_wrap;
      if (sec_wrap) begin
        usec_q <= '0;
        sec_q  <= sec_q + 1'b1;
      end else if (us_wrap) begin
        usec_q <= usec_q + 1'b1;
      end
    end
  end

  // outputs
  assign tick_o             = tick_q;
  assign cycle_o            = cycle_q;
  assign since_tick_o       = phase_q;
  assign win_active_o       = win_active_q;
  assign win_close_o        = win_close_q;
  assign win_bank_o         = cycle_q[0];
  assign eval_start_o       = eval_start_q;
  assign eval_cycle_o       = eval_cycle_q;
  assign eval_bank_o        = eval_cycle_q[0];
  assign eval_busy_o        = state_q != ST_IDLE;
  assign sweep_start_o      = sweep_start_q;
  assign sweep_pass_o       = sweep_pass_q;
  assign decide_o           = decide_q;
  assign vote_ready_o       = state_q == ST_WAIT;
  assign cfg_boundary_o     = boundary_q;
  assign idle_o             = idle_q;
  assign idle_left_o        = idle_left_q;
  assign eval_latency_o     = latency_q;
  assign eval_latency_max_o = latency_max_q;
  assign us_tick_o          = us_tick_q;
  assign sec_tick_o         = sec_tick_q;
  assign usec_o             = usec_q;
  assign sec_o              = sec_q;

  // pass progress watchdog, simulation only
`ifndef SYNTHESIS
  logic [$clog2(WaitLimit):0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (state_q == ST_IDLE || state_d != state_q) begin
      stall_q <= '0;
    end else if (stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  `ERY_ASSERT(PassProgress_A, 32'(stall_q) < (state_q == ST_WAIT ? WaitLimit : StallLimit), clk_i,
              rst_ni)
`endif

  `ERY_ASSERT_KNOWN(InputsKnown_A, {rx_done_i, expected_i, compare_done_i, xcheck_done_i,
                                    analog_done_i, decide_done_i, vote_done_i, out_frame_start_i,
                                    tick_adjust_valid_i, cycle_load_valid_i, vote_wait_i, vote_go_i
                    }, clk_i, rst_ni)
  `ERY_ASSERT(AdjustKnown_A, tick_adjust_valid_i |-> !$isunknown(tick_adjust_i), clk_i, rst_ni)
  `ERY_ASSERT(LoadKnown_A, cycle_load_valid_i |-> !$isunknown(cycle_load_i), clk_i, rst_ni)
  `ERY_ASSERT(WindowInsideCycle_A,
              started_q && tick_q |-> open_q < close_q && close_q <= tick_phase_q, clk_i, rst_ni)
  `ERY_ASSERT(TickPulse_A, tick_q |=> !tick_q, clk_i, rst_ni)
  `ERY_ASSERT(NoTickAfterAdjust_A, adjust |=> !tick_q, clk_i, rst_ni)
  `ERY_ASSERT(ReadyOnlyWaiting_A, vote_ready_o |-> eval_busy_o && !sweep_start_q, clk_i, rst_ni)
  `ERY_ASSERT(CloseInWindow_A, win_close_q |-> win_active_q, clk_i, rst_ni)
  `ERY_ASSERT(NoWindowBeforeFirstTick_A, !started_q |-> !win_active_q && cycle_q == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(NoRequestLost_A, !(trigger && pending_q && !start_eval), clk_i, rst_ni)
  `ERY_ASSERT(StartOpensEvaluation_A, eval_start_q |-> state_q == ST_SETTLE, clk_i, rst_ni)
  `ERY_ASSERT(DecideInOrder_A, decide_q |-> state_q == ST_DECIDE, clk_i, rst_ni)
  `ERY_ASSERT(ComparePassInStep_A,
              sweep_start_q && sweep_pass_q == PASS_COMPARE |-> state_q == ST_COMPARE, clk_i,
              rst_ni)
  `ERY_ASSERT(AgreedPassInStep_A,
              sweep_start_q && sweep_pass_q == PASS_AGREED |-> state_q == ST_AGREED, clk_i, rst_ni)
  `ERY_ASSERT(VotePassInStep_A, sweep_start_q && sweep_pass_q == PASS_VOTE |-> state_q == ST_VOTE,
              clk_i, rst_ni)
  `ERY_ASSERT(IdleOutsideEvaluation_A, idle_q |-> state_q == ST_IDLE, clk_i, rst_ni)
  `ERY_ASSERT(IdleOutsideWindowOpen_A, idle_q |-> !(win_active_q && !$past(win_active_q)), clk_i,
              rst_ni)
  `ERY_ASSERT(LatencyMaxBound_A, latency_q <= latency_max_q, clk_i, rst_ni)
  `ERY_ASSERT(UsecInRange_A, usec_q <= UsecLast, clk_i, rst_ni)
  `ERY_COVER(DeferredStart_C, pending_q && state_q == ST_IDLE, clk_i, rst_ni)
  `ERY_COVER(EarlyStart_C, trigger && !win_close_q, clk_i, rst_ni)
  `ERY_COVER(VoteHeld_C, vote_ready_o && vote_go_i, clk_i, rst_ni)
  `ERY_COVER(TickMoved_C, adjust && phase_q == tick_phase_q, clk_i, rst_ni)

endmodule
