`include "ery_assert.svh"

module ery_health
  import ery_pkg::*;
#(
    parameter bit Complement = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  health_in_t                       in_i,
    input  logic          [        7:0]      persist_limit_i,
    input  logic          [       31:0]      degraded_cycles_i,
    input  logic          [NumChan-1:0]      auto_resync_i,
    input  logic                             test_en_i,
    input  logic                             test_xchg_i,
    input  health_in_t                       test_in_i,
    input  health_cfg_t                      test_cfg_i,
    input  health_state_t                    test_state_i,
    output health_out_t                      health_o,
    output logic          [NumChan-1:0][4:0] probation_count_o,
    output logic          [NumChan-1:0][7:0] persist_count_o,
    output logic          [       31:0]      degraded_remaining_o,
    output logic                             decide_done_o,
    output logic                             cmd_taken_o,
    output logic                             event_valid_o,
    output event_req_t                       event_o,
    output health_next_t                     next_o
);

  localparam int unsigned ProbationWidth = 5;
  localparam int unsigned PersistWidth = 8;
  localparam int unsigned CountWidth = $clog2(NumChan + 1);
  localparam int unsigned NumEvents = HealthEvents;
  localparam int unsigned ModeSlot = 2 * NumChan;
  localparam int unsigned EventCountWidth = $clog2(NumEvents + 1);
  localparam int unsigned DropWidth = 8;
  localparam int unsigned FaultFlagWidth = 5;
  localparam logic [ProbationWidth-1:0] ProbationDone = ProbationWidth'(ProbationCycles);

  typedef health_result_t result_t;
  typedef health_events_t events_t;

  // inputs and starting state of one decision
  typedef struct packed {
    health_state_t                         start;
    logic [NumChan-1:0][RxStatusWidth-1:0] rx_status;
    cmp_result_t                           cmp;
    resync_result_t                        resync;
    sw_cmd_t                               cmd;
    logic                                  tripped;
    health_cfg_t                           cfg;
  } sample_t;

  // per-channel outcome before start-up promotion
  typedef struct packed {
    chan_state_e [NumChan-1:0]              state;
    logic [NumChan-1:0][ProbationWidth-1:0] probation;
    logic [NumChan-1:0][PersistWidth-1:0]   persist;
    logic [NumChan-1:0]                     mismatch;
    logic                                   startup;
  } chan_next_t;

  typedef struct packed {
    logic sampled;
    logic decided;
    logic done;
  } pipe_t;

  // live registers as stored, exchanged with the bank in a self-test
  typedef struct packed {
    result_t result;
    events_t events;
  } bank_t;

  // copy B keeps every register complemented
  localparam result_t ResultFlip = result_t'({$bits(result_t) {Complement}});
  localparam sample_t SampleFlip = sample_t'({$bits(sample_t) {Complement}});
  localparam chan_next_t ChanNextFlip = chan_next_t'({$bits(chan_next_t) {Complement}});
  localparam pipe_t PipeFlip = pipe_t'({$bits(pipe_t) {Complement}});
  localparam events_t EventsFlip = events_t'({$bits(events_t) {Complement}});

  function automatic logic [EventCountWidth-1:0] count_events(logic [NumEvents-1:0] mask);
    logic [EventCountWidth-1:0] count;
    count = '0;
    for (int s = 0; s < NumEvents; s++) begin
      count = count + EventCountWidth'(mask[s]);
    end
    return count;
  endfunction

  // every channel in start-up probation, no voter
  function automatic result_t reset_result();
    result_t value;
    value                      = '0;
    value.health.state         = {NumChan{CH_PROBATION}};
    value.health.mode          = MODE_NONE;
    value.health.startup       = 1'b1;
    value.health.trip_no_voter = 1'b1;
    return value;
  endfunction

  localparam result_t ResultReset = reset_result();
  localparam bank_t BankReset = bank_t'({ResultReset ^ ResultFlip, EventsFlip});

  function automatic event_req_t make_record(event_type_e etype, logic [5:0] aux,
                                             logic [31:0] data);
    event_req_t record;
    record.etype = etype;
    record.aux   = aux;
    record.data  = data;
    return record;
  endfunction

  function automatic logic is_voting(logic [$bits(chan_state_e)-1:0] state);
    return (state == CH_ACTIVE) || (state == CH_SUSPECT);
  endfunction

  function automatic sys_mode_e mode_of(logic [CountWidth-1:0] voters);
    sys_mode_e mode;
    case (voters)
      CountWidth'(4): mode = MODE_2OO4;
      CountWidth'(3): mode = MODE_2OO3;
      CountWidth'(2): mode = MODE_1OO2;
      CountWidth'(1): mode = MODE_1OO1;
      default:        mode = MODE_NONE;
    endcase
    return mode;
  endfunction

  health_in_t                                        sel_in;
  health_cfg_t                                       live_cfg;
  health_cfg_t                                       current_cfg;
  logic                                              pattern_state;
  logic                                              sample_load;
  logic                                              load;
  result_t                                           held;
  health_state_t                                     live_state;
  health_state_t                                     current;
  sample_t                                           sample_d;
  sample_t                                           sample_q;
  sample_t                                           sample;
  chan_next_t                                        chan_next_d;
  chan_next_t                                        chan_next_q;
  chan_next_t                                        chan_next;
  pipe_t                                             pipe_d;
  pipe_t                                             pipe_q;
  pipe_t                                             pipe;
  result_t                                           result;
  result_t                                           live_d;
  result_t                                           live_q;
  result_t                                           live;
  logic                                              commit;
  logic                                              exchange;
  bank_t                                             live_stored;
  bank_t                                             bank_d;
  bank_t                                             bank_q;
  result_t                                           live_next;
  events_t                                           events_next;
  sys_mode_e                                         start_mode;
  logic          [NumEvents-1:0]                     event_mask;
  event_req_t    [NumEvents-1:0]                     slot_event;
  logic          [NumEvents-1:0]                     pick;
  event_req_t                                        pick_event;
  logic          [NumEvents-1:0]                     pending_left;
  events_t                                           events_d;
  events_t                                           events_q;
  events_t                                           events;
  rx_status_t    [  NumChan-1:0]                     sample_rx;
  logic          [  NumChan-1:0]                     frame_ok;
  logic          [  NumChan-1:0]                     voting_start;
  logic          [  NumChan-1:0]                     probation_start;
  logic          [  NumChan-1:0]                     agrees;
  logic          [  NumChan-1:0]                     disagree;
  logic          [  NumChan-1:0]                     resync_here;
  logic          [  NumChan-1:0]                     reference;
  logic                                              startup;
  logic                                              majority;
  logic                                              restart;
  chan_state_e   [  NumChan-1:0]                     next_state;
  logic          [  NumChan-1:0][ProbationWidth-1:0] next_probation;
  logic          [  NumChan-1:0][  PersistWidth-1:0] next_persist;
  logic          [  NumChan-1:0]                     next_mismatch;
  logic          [  NumChan-1:0]                     ready;
  logic          [  NumChan-1:0]                     promote;
  logic          [  NumChan-1:0]                     voting_after;
  logic                                              pair_fault;
  logic          [  NumChan-1:0]                     resync_veto;
  chan_state_e   [  NumChan-1:0]                     final_state;
  logic          [  NumChan-1:0]                     final_voting;
  logic          [  NumChan-1:0][ProbationWidth-1:0] final_probation;
  logic          [  NumChan-1:0][FaultFlagWidth-1:0] fault_flags;
  logic          [NumEvents-1:0]                     pending;

  // test port
  assign live_cfg.persist_limit   = persist_limit_i;
  assign live_cfg.degraded_cycles = degraded_cycles_i;
  assign live_cfg.auto_resync     = auto_resync_i;

  // A pattern is ORed into the live inputs instead of selected, because a stuck test enable
  // must never mask a live decision. The live inputs are all zero during a test and the
  // pattern is all zero outside one.
  assign sel_in                   = in_i | test_in_i;
  assign sample_load              = sel_in.decide;
  assign load                     = sel_in.load;
  assign cmd_taken_o              = in_i.decide ^ Complement;

  // A decision sampled on the clock of a load starts from the loaded state, so that the load
  // is not lost when the decision commits.
  assign held                     = load ? sel_in.load_result : live;

  // decision state, the held live registers or a pattern
  always_comb begin
    live_state                    = '0;
    live_state.state              = held.health.state;
    live_state.persist            = held.persist;
    live_state.probation          = held.probation;
    live_state.degraded_remaining = held.remaining;
    live_state.pending            = events.pending;
    live_state.drops              = events.drops;
  end

  // A pattern with every channel state code at zero starts from the live state and the live
  // static inputs, which is also how every decision outside a test starts.
  assign pattern_state = test_state_i.state != '0;
  assign current = pattern_state ? test_state_i : live_state;
  assign current_cfg = pattern_state ? test_cfg_i : live_cfg;

  // sample
  always_comb begin
    sample_d = sample;
    if (sample_load) begin
      sample_d.start     = current;
      sample_d.rx_status = sel_in.rx_status;
      sample_d.cmp       = sel_in.cmp;
      sample_d.resync    = sel_in.resync;
      sample_d.cmd       = sel_in.cmd;
      sample_d.tripped   = sel_in.tripped;
      sample_d.cfg       = current_cfg;
    end
  end

  // per-channel views of the sample
  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    assign frame_ok[c] = sample_rx[c].frame_ok;
    assign voting_start[c] = is_voting(sample.start.state[c]);
    assign probation_start[c] = sample.start.state[c] == CH_PROBATION;
    assign agrees[c] = frame_ok[c] && sample.cmp.hash_major[c] && sample.cmp.demand_major[c];
    assign resync_here[c] = sample.resync.chan == ChanIdWidth'(c);

    ery_health_chan #(
        .ProbationWidth(ProbationWidth),
        .PersistWidth  (PersistWidth)
    ) u_chan (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .state_i        (sample.start.state[c]),
        .probation_i    (sample.start.probation[c]),
        .persist_i      (sample.start.persist[c]),
        .persist_limit_i(sample.cfg.persist_limit),
        .frame_ok_i     (frame_ok[c]),
        .agrees_i       (agrees[c]),
        .hash_attr_i    (sample.cmp.hash_attr[c]),
        .disagree_i     (disagree[c]),
        .isolate_i      (sample.cmd.isolate[c]),
        .resync_i       (sample.cmd.resync[c]),
        .auto_resync_i  (sample.cfg.auto_resync[c]),
        .committed_i    (resync_here[c] && sample.resync.committed),
        .aborted_i      (resync_here[c] && sample.resync.aborted),
        .startup_i      (startup),
        .majority_i     (majority),
        .restart_i      (restart),
        .state_o        (next_state[c]),
        .probation_o    (next_probation[c]),
        .persist_o      (next_persist[c]),
        .mismatch_o     (next_mismatch[c])
    );

    // promotion
    assign ready[c] = (chan_next.state[c] == CH_PROBATION) &&
        (chan_next.probation[c] == ProbationDone);
    assign voting_after[c] = is_voting(chan_next.state[c]) || promote[c];

    // A live resync ends in ISOLATED when its donor or the pair fails at this decision,
    // which turns a commit into an abort. Restart keeps its own outcome.
    assign resync_veto[c] = sample.resync.running && resync_here[c] && pair_fault && !restart &&
        (sample.start.state[c] == CH_RESYNC);
    assign final_state[c] = promote[c] ? CH_ACTIVE : resync_veto[c] ? CH_ISOLATED :
        chan_next.state[c];
    assign final_voting[c] = is_voting(final_state[c]);
    assign final_probation[c] = (promote[c] || resync_veto[c]) ? '0 : chan_next.probation[c];

    // records of this channel
    assign fault_flags[c] = {
      chan_next.mismatch[c],
      sample.cmp.analog_attr[c],
      sample.cmp.input_attr[c],
      sample.cmp.demand_attr[c],
      sample.cmp.hash_attr[c]
    };
    assign slot_event[c] = make_record(
        EV_CHAN_FAULT, 6'(c), {15'd0, fault_flags[c], sample.rx_status[c]}
    );
    assign event_mask[c] = (voting_start[c] || probation_start[c]) &&
        ((fault_flags[c] != '0) || !frame_ok[c]);
    assign slot_event[NumChan+c] = make_record(
        EV_CHAN_STATE, 6'(c), {26'd0, sample.start.state[c], final_state[c]}
    );
    assign event_mask[NumChan+c] = final_state[c] != sample.start.state[c];
  end

  assign pair_fault = !voting_after[sample.resync.donor] || (count_chan(
      voting_after
  ) < CountWidth'(2));

  assign disagree = sample.cmp.demand_attr | sample.cmp.input_attr | sample.cmp.analog_attr;

  // with no voter the compare set is the reference
  assign startup = voting_start == '0;
  assign reference = startup ? (probation_start & frame_ok) : (voting_start & frame_ok);
  assign majority = count_chan(reference & sample.cmp.hash_major) >= CountWidth'(2);
  assign restart = sample.cmd.restart && sample.tripped;
  assign start_mode = mode_of(count_chan(voting_start));

  always_comb begin
    chan_next_d           = '0;
    chan_next_d.state     = next_state;
    chan_next_d.probation = next_probation;
    chan_next_d.persist   = next_persist;
    chan_next_d.mismatch  = next_mismatch;
    chan_next_d.startup   = startup && !restart;
  end

  // start-up channels at 16 join together, at least two at a time
  assign promote = (chan_next.startup && (count_chan(ready) >= CountWidth'(2))) ? ready : '0;

  // mode and degraded timer
  always_comb begin
    logic [CountWidth-1:0] voters;

    result               = '0;
    result.health.state  = final_state;
    result.health.voting = final_voting;
    result.probation     = final_probation;
    result.persist       = chan_next.persist;

    voters               = count_chan(final_voting);
    result.health.mode   = mode_of(voters);

    if (result.health.mode != MODE_1OO1) begin
      result.remaining = '0;
    end else if (start_mode != MODE_1OO1) begin
      result.remaining = sample.cfg.degraded_cycles;
    end else if (sample.start.degraded_remaining != '0) begin
      result.remaining = sample.start.degraded_remaining - 1'b1;
    end else begin
      result.remaining = '0;
    end

    result.health.startup         = voters == '0;
    result.health.trip_no_voter   = result.health.mode == MODE_NONE;
    result.health.trip_degraded   = (result.health.mode == MODE_1OO1) && (result.remaining == '0);
    result.health.trip_hash_split = sample.cmp.hash_split;
  end

  // pipeline
  assign pipe_d.sampled = sample_load;
  assign pipe_d.decided = pipe.sampled;
  assign pipe_d.done    = pipe.decided;
  assign commit         = pipe.decided;

  // a load replaces a commit of the same clock, and a test decision commits like a live one
  always_comb begin
    live_d = live;
    if (load) begin
      live_d = sel_in.load_result;
    end else if (commit) begin
      live_d = result;
    end
  end

  // Exchange with the bank. Both sides move in their stored form, so the bank of copy B stays
  // complemented and no bit is inverted on the way.
  assign exchange             = test_en_i && test_xchg_i;
  assign live_stored          = bank_t'({live_q, events_q});
  assign bank_d               = exchange ? live_stored : bank_q;
  assign live_next            = exchange ? bank_q.result : result_t'(live_d ^ ResultFlip);
  assign events_next          = exchange ? bank_q.events : events_t'(events_d ^ EventsFlip);

  // mode record
  assign slot_event[ModeSlot] = make_record(EV_MODE, '0, {26'd0, start_mode, result.health.mode});
  assign event_mask[ModeSlot] = result.health.mode != start_mode;

  // one record per clock, lowest slot first
  assign pending              = current.pending;

  always_comb begin
    pick = '0;
    for (int s = NumEvents - 1; s >= 0; s--) begin
      if (pending[s]) begin
        pick    = '0;
        pick[s] = 1'b1;
      end
    end

    pick_event = '0;
    for (int s = 0; s < NumEvents; s++) begin
      pick_event = pick_event | (slot_event[s] & {$bits(event_req_t) {pick[s]}});
    end
  end

  // records still pending when a new decision replaces them are counted
  always_comb begin
    logic [DropWidth:0] drop_sum;

    pending_left     = pending & ~pick;
    drop_sum         = {1'b0, current.drops} + (DropWidth + 1)'(count_events(pending_left));
    events_d.valid   = pending != '0;
    events_d.record  = pick_event;
    events_d.pending = pending_left;
    events_d.drops   = current.drops;
    if (commit) begin
      events_d.pending = event_mask;
    end else if (sample_load) begin
      events_d.pending = '0;
    end
    if (commit || sample_load) begin
      events_d.drops = drop_sum[DropWidth] ? '1 : drop_sum[DropWidth-1:0];
    end
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q    <= SampleFlip;
      chan_next_q <= ChanNextFlip;
      pipe_q      <= PipeFlip;
      live_q      <= result_t'(ResultReset ^ ResultFlip);
      events_q    <= EventsFlip;
      bank_q      <= BankReset;
    end else begin
      sample_q <= sample_t'(sample_d ^ SampleFlip);
      if (pipe.sampled) begin
        chan_next_q <= chan_next_t'(chan_next_d ^ ChanNextFlip);
      end
      pipe_q   <= pipe_t'(pipe_d ^ PipeFlip);
      live_q   <= live_next;
      events_q <= events_next;
      bank_q   <= bank_d;
    end
  end

  assign sample               = sample_t'(sample_q ^ SampleFlip);
  assign chan_next            = chan_next_t'(chan_next_q ^ ChanNextFlip);
  assign pipe                 = pipe_t'(pipe_q ^ PipeFlip);
  assign live                 = result_t'(live_q ^ ResultFlip);
  assign events               = events_t'(events_q ^ EventsFlip);
  assign sample_rx            = sample.rx_status;

  // copy B presents its outputs complemented, which is the stored form
  assign health_o             = live_q.health;
  assign probation_count_o    = live_q.probation;
  assign persist_count_o      = live_q.persist;
  assign degraded_remaining_o = live_q.remaining;
  assign decide_done_o        = pipe_q.done;
  assign event_valid_o        = events_q.valid;
  assign event_o              = events_q.record;
  // the load shows as a commit of the loaded state
  assign next_o.result        = result_t'((load ? sel_in.load_result : result) ^ ResultFlip);
  assign next_o.events        = events_next;
  assign next_o.exchange      = exchange ^ Complement;
  assign next_o.commit        = (commit || load) ^ Complement;

  // checks
  logic busy;
  assign busy = pipe.sampled || pipe.decided || (events.pending != '0);

  `ERY_ASSERT(PatternOnlyInTest_A,
              !test_en_i |-> (test_in_i == '0) && (test_cfg_i == '0) && (test_state_i == '0),
              clk_i, rst_ni)
  `ERY_ASSERT(LiveIdleInTest_A, test_en_i |-> (in_i == '0), clk_i, rst_ni)
  `ERY_ASSERT(DecideSpacing_A, in_i.decide |-> !busy, clk_i, rst_ni)
  `ERY_ASSERT(TestDecideSpacing_A,
              test_en_i && test_in_i.decide |-> !(pipe.sampled || pipe.decided), clk_i, rst_ni)
  `ERY_ASSERT(NoLiveDecideInTest_A, !(test_en_i && in_i.decide), clk_i, rst_ni)
  `ERY_ASSERT(DonePulse_A, pipe.done |=> !pipe.done, clk_i, rst_ni)
  `ERY_ASSERT(ExchangeOnlyInTest_A, test_xchg_i |-> test_en_i, clk_i, rst_ni)
  `ERY_ASSERT(NoCommitOnExchange_A, !(exchange && commit), clk_i, rst_ni)
  `ERY_ASSERT(NoLoadOnExchange_A, !(exchange && load), clk_i, rst_ni)
  `ERY_ASSERT(LoadWrites_A, load && !exchange |=> live == $past(sel_in.load_result), clk_i, rst_ni)
  `ERY_ASSERT(ExchangeSaves_A, exchange |=> bank_q == $past(live_stored), clk_i, rst_ni)
  `ERY_ASSERT(ExchangeLoads_A, exchange |=> live_stored == $past(bank_q), clk_i, rst_ni)
  `ERY_ASSERT(LiveOnlyAtCommit_A, !$past(commit || exchange || load) |-> $stable(live_q), clk_i,
              rst_ni)
  `ERY_ASSERT(BankOnlyOnExchange_A, !$past(exchange) |-> $stable(bank_q), clk_i, rst_ni)

  // where the live state of the start of the job is, moved by every exchange
`ifndef ERY_NO_SVA
  logic opening;
  logic test_q;
  logic exchange_q;
  logic saved_in_bank_q;

  assign opening = test_en_i && !test_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q          <= 1'b0;
      exchange_q      <= 1'b0;
      saved_in_bank_q <= 1'b0;
    end else begin
      test_q          <= test_en_i;
      exchange_q      <= exchange;
      saved_in_bank_q <= saved_in_bank_q ^ exchange;
    end
  end

  `ERY_ASSERT(OpenWithExchange_A, opening |-> exchange, clk_i, rst_ni)
  `ERY_ASSERT(CloseWithExchange_A, !test_en_i && test_q |-> exchange_q, clk_i, rst_ni)
  // The saved state is never committed over. In a test it waits in the live registers only
  // for the held clock between the two exchanges of a pair.
  `ERY_ASSERT(CommitOverBank_A, test_en_i && (commit || load) |-> saved_in_bank_q, clk_i, rst_ni)
  `ERY_ASSERT(SavedStateMoves_A, test_en_i && !saved_in_bank_q && !exchange |-> exchange_q, clk_i,
              rst_ni)
  `ERY_ASSERT(SavedStateReturns_A, test_en_i && !saved_in_bank_q && !exchange |=> exchange, clk_i,
              rst_ni)
  `ERY_ASSERT(JobEndsRestored_A, !test_en_i |-> !saved_in_bank_q, clk_i, rst_ni)
  // Records take their fields from the sample, which a test decision replaces. The top compares
  // the restored state with its copy of the live state of the clock before the job.
  `ERY_ASSERT(NoTestOverRecords_A, opening |-> (events.pending == '0) && !events.valid, clk_i,
              rst_ni)
  `ERY_ASSERT(NoTestOverDecision_A, opening |-> !pipe.sampled && !pipe.decided && $stable(live_q),
              clk_i, rst_ni)
`endif

  // a test decision may load any state, so the live invariants hold outside a test only
  `ERY_ASSERT(StartupNoVoter_A, !test_en_i |-> live.health.startup == (live.health.voting == '0),
              clk_i, rst_ni)
  `ERY_ASSERT(NoVoterIsNone_A,
              !test_en_i |-> live.health.trip_no_voter == (live.health.mode == MODE_NONE), clk_i,
              rst_ni)
  `ERY_ASSERT(TimerOnlyIn1oo1_A,
              !test_en_i && (live.health.mode != MODE_1OO1) |-> (live.remaining == '0), clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(OutputsKnown_A, {health_o, decide_done_o, event_valid_o, next_o}, clk_i, rst_ni)
  `ERY_COVER(EventDropped_C, events.drops != '0, clk_i, rst_ni)
  `ERY_COVER(LoadOnCommit_C, load && commit, clk_i, rst_ni)
  `ERY_COVER(LoadOnDecide_C, load && sample_load, clk_i, rst_ni)

  for (genvar c = 0; c < NumChan; c++) begin : g_check
    // states rise only along isolated, resync, probation, active
    `ERY_ASSERT(RiseToActive_A,
                commit && result.health.state[c] == CH_ACTIVE |->
                sample.start.state[c] inside {CH_ACTIVE, CH_PROBATION},
                clk_i, rst_ni)
    `ERY_ASSERT(RiseToProbation_A,
                commit && result.health.state[c] == CH_PROBATION |->
                restart || sample.start.state[c] inside {CH_PROBATION, CH_RESYNC},
                clk_i, rst_ni)
    `ERY_ASSERT(RiseToResync_A,
                commit && result.health.state[c] == CH_RESYNC |->
                sample.start.state[c] inside {CH_ISOLATED, CH_SUSPECT, CH_RESYNC},
                clk_i, rst_ni)
    `ERY_ASSERT(SuspectFromVoting_A,
                commit && result.health.state[c] == CH_SUSPECT |->
                sample.start.state[c] inside {CH_ACTIVE, CH_SUSPECT},
                clk_i, rst_ni)
    `ERY_ASSERT(CommitOnlyFromResult_A,
                commit && sample.start.state[c] == CH_RESYNC && result.health.state[c] == CH_PROBATION
                |-> restart || (resync_here[c] && sample.resync.committed),
                clk_i, rst_ni)
    `ERY_ASSERT(VotingMatchesState_A,
                !test_en_i |-> live.health.voting[c] == is_voting(live.health.state[c]), clk_i,
                rst_ni)
    `ERY_ASSERT(ProbationBound_A, !test_en_i |-> live.probation[c] <= ProbationDone, clk_i, rst_ni)
    `ERY_ASSERT(PersistOnlySuspect_A,
                !test_en_i && (live.health.state[c] != CH_SUSPECT) |-> (live.persist[c] == '0),
                clk_i, rst_ni)
  end

endmodule
