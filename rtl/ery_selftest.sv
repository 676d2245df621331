`include "ery_assert.svh"

module ery_selftest
  import ery_pkg::*;
(
               input  logic                 clk_i,
               input  logic                 rst_ni,
               input  logic                 start_i,
               input  job_entry_t           entry_i,
               input  logic          [11:0] budget_left_i,
               input  logic                 mismatch_i,
               output logic                 done_o,
               output job_result_e          result_o,
               output logic          [ 1:0] chan_o,
    (* keep *) output logic                 voter_test_en_o,
    (* keep *) output vote_in_t             voter_test_in_o,
               output logic                 voter_busy_o,
    (* keep *) output logic                 health_test_en_o,
    (* keep *) output health_in_t           health_test_in_o,
    (* keep *) output health_cfg_t          health_test_cfg_o,
    (* keep *) output health_state_t        health_test_state_o,
    (* keep *) output logic                 health_test_xchg_o,
               output logic                 health_busy_o,
               output logic                 test_port_fault_o
);

  // a health decision takes three clocks before the next may be sampled
  localparam int unsigned StepClocks = 3;
  // The pair holds for one clock between its exchanges, so that the bank holds a decision's
  // result while the live registers hold the saved state.
  localparam int unsigned PairClocks = 3;
  localparam logic [1:0] PairHoldPhase = 2'd1;
  // A voter result stays two clocks after the test port is released and the comparator flags
  // it one clock later. A health job has restored its live state by the end of the closing
  // exchange, so its drain is the clock that compares that state and the clock of the flag.
  localparam int unsigned VoterDrainClocks = 4;
  localparam int unsigned HealthDrainClocks = 2;
  // Checked on the clock before a step, so that the step, an exchange pair, the closing
  // exchange, the drain and done all fit. The start clock of a health job also needs the
  // opening exchange.
  localparam logic [11:0] VoterStepBudget = 12'(StepClocks + VoterDrainClocks + 1);
  localparam logic [11:0] HealthStepBudget =
      12'(StepClocks + PairClocks + 1 + HealthDrainClocks + 1);
  localparam int unsigned TargetVoter = 0;
  localparam int unsigned TargetHealth = 1;
  localparam int unsigned CountWidth = 9;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_OPEN,
    ST_STEP,
    ST_PAIR,
    ST_CLOSE,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  typedef struct packed {
    logic [7:0] count;
    logic [7:0] first;
  } param_t;

  state_e                         state_q;
  state_e                         state_d;
  logic          [           1:0] phase_q;
  logic          [           1:0] phase_d;
  logic          [           7:0] index_q;
  logic          [           7:0] index_d;
  logic          [CountWidth-1:0] left_q;
  logic          [CountWidth-1:0] left_d;
  logic                           voter_q;
  logic                           voter_d;
  logic                           health_q;
  logic                           health_d;
  logic                           fail_q;
  logic                           fail_d;
  logic                           overrun_q;
  logic                           overrun_d;
  logic                           empty_q;
  logic                           empty_d;
  logic          [           1:0] voter_tail_q;
  logic                           health_tail_q;

  param_t                         param;
  logic          [           7:0] last;
  vote_in_t                       table_vote;
  health_in_t                     table_health_in;
  health_cfg_t                    table_health_cfg;
  health_state_t                  table_health_state;
  logic                           table_health_xchg;
  logic          [          11:0] step_budget;
  logic          [          11:0] first_budget;
  logic                           step_fits;
  logic                           step_end;
  logic                           pair_end;
  logic                           pair_hold;
  logic                           drain_end;
  state_e                         wind_down;
  logic                           decide;
  logic                           health_step;
  logic                           exchange_state;
  logic                           job_q;
  logic                           voter_allowed;
  logic                           health_allowed;
  logic                           voter_port_fault;
  logic                           health_port_fault;
  logic                           test_port_fault_q;

  assign param = param_t'(entry_i.param);
  assign step_budget = health_q ? HealthStepBudget : VoterStepBudget;
  assign first_budget = entry_i.target[TargetHealth] ? HealthStepBudget + 12'd1 : VoterStepBudget;
  assign step_fits = budget_left_i >= step_budget;
  assign step_end = (state_q == ST_STEP) && (phase_q == 2'(StepClocks - 1));
  assign pair_end = (state_q == ST_PAIR) && (phase_q == 2'(PairClocks - 1));
  assign pair_hold = (state_q == ST_PAIR) && (phase_q == PairHoldPhase);
  assign drain_end = (state_q == ST_DRAIN) &&
      (phase_q == (health_q ? 2'(HealthDrainClocks - 1) : 2'(VoterDrainClocks - 1)));
  assign decide = (state_q == ST_STEP) && (phase_q == '0);

  // Icarus Verilog refuses an enum from a conditional operator, cast or not
  always_comb begin
    wind_down = ST_DRAIN;
    if (health_q) begin
      wind_down = ST_CLOSE;
    end
  end

  ery_selftest_table u_table (
      .index_i       (index_q),
      .last_o        (last),
      .vote_o        (table_vote),
      .health_in_o   (table_health_in),
      .health_cfg_o  (table_health_cfg),
      .health_state_o(table_health_state),
      .health_xchg_o (table_health_xchg)
  );

  // job sequence
  always_comb begin
    state_d   = state_q;
    phase_d   = phase_q;
    index_d   = index_q;
    left_d    = left_q;
    voter_d   = voter_q;
    health_d  = health_q;
    fail_d    = fail_q;
    overrun_d = overrun_q;
    empty_d   = empty_q;

    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          voter_d   = entry_i.target[TargetVoter];
          health_d  = entry_i.target[TargetHealth];
          index_d   = param.first & last;
          left_d    = (param.count == '0) ? {1'b0, last} + 1'b1 : {1'b0, param.count};
          fail_d    = 1'b0;
          overrun_d = 1'b0;
          empty_d   = !(entry_i.target[TargetVoter] || entry_i.target[TargetHealth]);
          phase_d   = '0;
          if (empty_d || (budget_left_i < first_budget)) begin
            overrun_d = !empty_d;
            state_d   = ST_FINISH;
          end else if (health_d) begin
            state_d = ST_OPEN;
          end else begin
            state_d = ST_STEP;
          end
        end
      end

      ST_OPEN: begin
        fail_d  = fail_q || mismatch_i;
        state_d = ST_STEP;
      end

      ST_STEP: begin
        fail_d  = fail_q || mismatch_i;
        phase_d = phase_q + 1'b1;
        if (step_end) begin
          index_d = (index_q + 1'b1) & last;
          left_d  = left_q - 1'b1;
          phase_d = '0;
          if (left_q == CountWidth'(1)) begin
            state_d = wind_down;
          end else if (!step_fits) begin
            overrun_d = 1'b1;
            state_d   = wind_down;
          end
          // the pair goes first, and its last clock checks the budget again
          if (health_q && table_health_xchg) begin
            state_d = ST_PAIR;
          end
        end
      end

      ST_PAIR: begin
        fail_d  = fail_q || mismatch_i;
        phase_d = phase_q + 1'b1;
        if (pair_end) begin
          phase_d = '0;
          if (left_q == '0) begin
            state_d = wind_down;
          end else if (!step_fits) begin
            overrun_d = 1'b1;
            state_d   = wind_down;
          end else begin
            state_d = ST_STEP;
          end
        end
      end

      ST_CLOSE: begin
        fail_d  = fail_q || mismatch_i;
        state_d = ST_DRAIN;
      end

      ST_DRAIN: begin
        fail_d  = fail_q || mismatch_i;
        phase_d = phase_q + 1'b1;
        if (drain_end) begin
          state_d = ST_IDLE;
        end
      end

      ST_FINISH: state_d = ST_IDLE;

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      phase_q       <= '0;
      index_q       <= '0;
      left_q        <= '0;
      voter_q       <= 1'b0;
      health_q      <= 1'b0;
      fail_q        <= 1'b0;
      overrun_q     <= 1'b0;
      empty_q       <= 1'b0;
      voter_tail_q  <= '0;
      health_tail_q <= '0;
    end else begin
      state_q       <= state_d;
      phase_q       <= phase_d;
      index_q       <= index_d;
      left_q        <= left_d;
      voter_q       <= voter_d;
      health_q      <= health_d;
      fail_q        <= fail_d;
      overrun_q     <= overrun_d;
      empty_q       <= empty_d;
      voter_tail_q  <= {voter_tail_q[0], voter_test_en_o};
      health_tail_q <= health_test_en_o;
    end
  end

  // Test ports of both copies. The copies OR a pattern into their live inputs, so every
  // pattern port is held at zero outside a test of its unit. The health test enable also
  // covers the exchange clocks and the held clock of a pair, which carry no pattern. A load
  // goes with the decide strobe, so that a row from the live state starts its decision from
  // the loaded state.
  assign health_step = (state_q == ST_STEP) && health_q;
  assign exchange_state = (state_q == ST_OPEN) || ((state_q == ST_PAIR) && !pair_hold) ||
      (state_q == ST_CLOSE);

  always_comb begin
    voter_test_en_o         = (state_q == ST_STEP) && voter_q;
    voter_test_in_o         = voter_test_en_o ? table_vote : '0;
    health_test_en_o        = health_q && (exchange_state || pair_hold || (state_q == ST_STEP));
    health_test_xchg_o      = health_q && exchange_state;
    health_test_in_o        = health_step ? table_health_in : '0;
    health_test_in_o.decide = decide && health_q;
    health_test_in_o.load   = decide && health_q && table_health_in.load;
    health_test_cfg_o       = health_step ? table_health_cfg : '0;
    health_test_state_o     = health_step ? table_health_state : '0;
  end

  // Check the test port nets that fan out to both copies. A stuck pattern bit or enable here
  // forces the same input in both copies, so the comparator cannot see it. The job window
  // comes from the scheduler's start and budget, not from the step sequence. The ports are
  // kept nets, because synthesis would otherwise prove the pattern half of the check constant
  // and remove it.
  assign voter_allowed = job_q && entry_i.target[TargetVoter] && (budget_left_i != '0);
  assign health_allowed = job_q && entry_i.target[TargetHealth] && (budget_left_i != '0);
  assign voter_port_fault = voter_test_en_o ? !voter_allowed : (voter_test_in_o != '0);
  assign health_port_fault = health_test_en_o ? !health_allowed :
      (health_test_in_o != '0) || (health_test_cfg_o != '0) || (health_test_state_o != '0) ||
      health_test_xchg_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q             <= 1'b0;
      test_port_fault_q <= 1'b0;
    end else begin
      if (start_i) begin
        job_q <= 1'b1;
      end else if (done_o) begin
        job_q <= 1'b0;
      end
      test_port_fault_q <= voter_port_fault || health_port_fault;
    end
  end

  assign test_port_fault_o = test_port_fault_q;

  // A test result stays on the voter outputs two clocks after the test port is released. The
  // health copies have restored their live state when it is released, and the health
  // consumers keep the latched decision one clock longer.
  assign voter_busy_o = voter_test_en_o || (voter_tail_q != '0);
  assign health_busy_o = health_test_en_o || health_tail_q;

  // result
  assign done_o = drain_end || (state_q == ST_FINISH);
  assign chan_o = '0;

  always_comb begin
    if (fail_q || empty_q || (mismatch_i && drain_end)) begin
      result_o = JR_FAIL;
    end else if (overrun_q) begin
      result_o = JR_OVERRUN;
    end else begin
      result_o = JR_PASS;
    end
  end

  // checks
  logic running;
  logic pair_open;
  assign running   = state_q != ST_IDLE;
  assign pair_open = (state_q == ST_PAIR) && (phase_q == '0);

  `ERY_ASSERT(StartWhenIdle_A, start_i |-> !running, clk_i, rst_ni)
  `ERY_ASSERT(TestOnlyInJob_A, voter_test_en_o || health_test_en_o |-> running, clk_i, rst_ni)
  `ERY_ASSERT(EntryStable_A, running && !start_i |-> $stable(entry_i), clk_i, rst_ni)
  `ERY_ASSERT(StepFits_A, decide |-> budget_left_i >= step_budget - 12'd1, clk_i, rst_ni)
  `ERY_ASSERT(DoneInBudget_A, drain_end |-> budget_left_i != '0, clk_i, rst_ni)
  `ERY_ASSERT(DonePulse_A, done_o |=> !done_o, clk_i, rst_ni)
  `ERY_ASSERT(DecideSpacing_A, health_test_in_o.decide |=> !health_test_in_o.decide [* 2], clk_i,
              rst_ni)
  `ERY_ASSERT(VoterPatternIdle_A, !voter_test_en_o |-> (voter_test_in_o == '0), clk_i, rst_ni)
  `ERY_ASSERT(HealthPatternIdle_A, !health_test_en_o |-> (health_test_in_o == '0), clk_i, rst_ni)
  `ERY_ASSERT(HealthCfgIdle_A, !health_test_en_o |-> (health_test_cfg_o == '0), clk_i, rst_ni)
  `ERY_ASSERT(HealthStateIdle_A, !health_test_en_o |-> (health_test_state_o == '0), clk_i, rst_ni)
  `ERY_ASSERT(ExchangeInTest_A, health_test_xchg_o |-> health_test_en_o, clk_i, rst_ni)
  `ERY_ASSERT(NoDecideOnExchange_A, health_test_xchg_o |-> !health_test_in_o.decide, clk_i, rst_ni)
  `ERY_ASSERT(LoadWithDecide_A, health_test_in_o.load |-> health_test_in_o.decide, clk_i, rst_ni)
  `ERY_ASSERT(JobOpensWithExchange_A, health_test_en_o && !health_tail_q |-> health_test_xchg_o,
              clk_i, rst_ni)
  `ERY_ASSERT(JobClosesWithExchange_A,
              health_test_en_o && !health_test_xchg_o |=> health_test_en_o, clk_i, rst_ni)
  `ERY_ASSERT(PairWhole_A, pair_open |-> health_test_xchg_o ##1 pair_hold ##1 health_test_xchg_o,
              clk_i, rst_ni)
  `ERY_ASSERT(PairHoldQuiet_A, pair_hold |-> health_test_en_o && !health_test_xchg_o, clk_i, rst_ni)
  `ERY_ASSERT(StopOnlyBetweenSteps_A, state_q == ST_CLOSE |-> $past(step_end || pair_end), clk_i,
              rst_ni)
  `ERY_ASSERT(ReleasedAtDone_A, done_o |-> !voter_test_en_o && !health_test_en_o, clk_i, rst_ni)
  `ERY_ASSERT(NoPortFault_A, !test_port_fault_o, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(DoneKnown_A, done_o, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(TestEnKnown_A, {voter_test_en_o, health_test_en_o}, clk_i, rst_ni)
  `ERY_ASSERT(ResultKnown_A, done_o |-> !$isunknown(result_o), clk_i, rst_ni)
  `ERY_COVER(Overrun_C, done_o && (result_o == JR_OVERRUN), clk_i, rst_ni)
  `ERY_COVER(Fail_C, done_o && (result_o == JR_FAIL), clk_i, rst_ni)

endmodule
