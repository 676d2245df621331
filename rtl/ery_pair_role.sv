`include "ery_assert.svh"

module ery_pair_role
  import ery_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          side_i,
    input  logic                          enable_i,
    input  logic       [PairWdogWidth-1:0] wdog_i,
    input  logic                          us_tick_i,
    input  logic                          tick_i,
    input  logic       [31:0]             cycle_i,
    input  logic                          eval_start_i,
    input  logic       [31:0]             eval_cycle_i,
    input  logic                          vote_start_i,
    input  logic                          link_ok_i,
    // acting telegram
    input  logic                          act_i,
    input  pair_type_e                    act_type_i,
    input  logic       [PairEpochWidth-1:0] act_epoch_i,
    input  logic                          act_tripped_i,
    input  logic       [31:0]             act_cycle_i,
    input  logic       [31:0]             act_word4_i,
    input  logic       [31:0]             act_word5_i,
    // tracking
    input  logic                          ready_i,
    input  logic                          match_i,
    input  logic                          match_ready_i,
    input  logic                          match_announce_i,
    input  logic       [31:0]             match_h_i,
    input  logic                          decision_build_i,
    // safe state and output frames
    input  logic                          tripped_i,
    input  logic                          trip_new_i,
    input  logic                          readback_good_i,
    input  logic       [31:0]             readback_cycle_i,
    input  logic                          readback_fault_i,
    input  logic                          command_i,
    // role
    output pair_role_e                    role_o,
    output pair_role_e                    role_next_o,
    output logic       [PairEpochWidth-1:0] epoch_o,
    output logic       [PairEpochWidth-1:0] epoch_next_o,
    output logic                          side_o,
    output logic                          released_o,
    output logic                          released_next_o,
    output logic                          settling_o,
    output logic                          role_change_o,
    output logic                          claim_o,
    output logic                          keep_o,
    output logic                          leave_primary_o,
    output logic                          isolate_resync_o,
    output logic                          trip_primary_o,
    output logic                          trip_pair_o,
    output logic                          other_tripped_o,
    output logic       [PairWdogWidth-1:0] wdog_count_o,
    output logic                          wdog_expired_o,
    // handover
    output logic                          running_o,
    output logic                          announce_o,
    output logic       [31:0]             announce_h_o,
    output logic       [31:0]             handover_h_o,
    output logic                          ack_o,
    output logic                          refused_o,
    output logic       [31:0]             status_h_o,
    output logic                          command_refused_o,
    output logic                          release_refused_o,
    output logic                          partner_ready_o,
    output logic       [31:0]             partner_word_o,
    output logic                          release_build_o,
    output logic       [31:0]             release_h_o,
    output logic                          release_trip_o,
    // records and counters, valid on the clock of the change
    output logic                          role_event_o,
    output logic       [3:0]              role_reason_o,
    output logic                          refuse_event_o,
    output logic       [3:0]              refuse_reason_o,
    output logic                          cancel_event_o,
    output logic       [3:0]              cancel_reason_o,
    output logic                          trip_event_o,
    output logic       [3:0]              trip_reason_o,
    output logic                          settled_o,
    output logic                          release_count_o,
    output logic                          claim_count_o
);

  // role change reasons of EV_PAIR kind 1
  localparam logic [3:0] RoleEnabled = 4'd1;
  localparam logic [3:0] RoleDisabled = 4'd2;
  localparam logic [3:0] RoleTakeoverReady = 4'd3;
  localparam logic [3:0] RoleTakeoverNotReady = 4'd4;
  localparam logic [3:0] RoleReleased = 4'd5;
  localparam logic [3:0] RoleClaimed = 4'd6;
  localparam logic [3:0] RoleSteppedDown = 4'd7;
  localparam logic [3:0] RoleClaimedAgain = 4'd8;

  // handover refusal reasons, kind 3
  localparam logic [3:0] RefuseRole = 4'd1;
  localparam logic [3:0] RefuseStandby = 4'd2;
  localparam logic [3:0] RefuseRunning = 4'd3;
  localparam logic [3:0] RefuseTripped = 4'd4;

  // handover cancel reasons, kind 4
  localparam logic [3:0] CancelTrip = 4'd1;
  localparam logic [3:0] CancelConditions = 4'd2;
  localparam logic [3:0] CancelRoleLost = 4'd3;
  localparam logic [3:0] CancelNotReady = 4'd4;
  localparam logic [3:0] CancelLate = 4'd5;

  // pair trip reasons, kind 5
  localparam logic [3:0] TripTakeover = 4'd1;
  localparam logic [3:0] TripRelease = 4'd2;
  localparam logic [3:0] TripReadback = 4'd3;

  // status telegram word 4 bits
  localparam int unsigned StatusReady = 0;
  localparam int unsigned StatusAck = 3;
  localparam int unsigned StatusRefused = 4;

  typedef logic [PairEpochWidth-1:0] epoch_t;

  // lowest epoch of the side above the given one, held at the side's highest
  function automatic epoch_t next_epoch(epoch_t epoch, logic side);
    logic [PairEpochWidth:0] step;
    logic [PairEpochWidth:0] claim;
    step  = (epoch[0] == side) ? (PairEpochWidth + 1)'(1) : (PairEpochWidth + 1)'(2);
    claim = {1'b0, epoch} + step;
    if (claim[PairEpochWidth]) begin
      claim = {1'b0, {(PairEpochWidth - 1) {1'b1}}, !side};
    end
    return claim[PairEpochWidth-1:0];
  endfunction

  // side, taken on the first clock out of reset

  logic side_q;
  logic side_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q       <= 1'b0;
      side_taken_q <= 1'b0;
    end else if (!side_taken_q) begin
      side_q       <= side_i;
      side_taken_q <= 1'b1;
    end
  end

  // enable edges

  logic enabled_q;
  logic enable_event;
  logic disable_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
    end else begin
      enabled_q <= enable_i;
    end
  end

  assign enable_event  = enable_i && !enabled_q;
  assign disable_event = !enable_i && enabled_q;

  // state

  pair_role_e role_q;
  pair_role_e role_d;
  epoch_t     epoch_q;
  epoch_t     epoch_d;
  logic       released_q;
  logic       released_d;

  logic is_primary;
  logic is_standby;

  assign is_primary = role_q == ROLE_PRIMARY;
  assign is_standby = role_q == ROLE_STANDBY;

  // acting telegram classes

  logic act_decision;
  logic act_trip;
  logic act_status;
  logic act_release;
  logic epoch_above;
  logic epoch_at_least;
  logic epoch_equal;
  logic epoch_own_side;

  assign act_decision   = act_i && act_type_i == PT_DECISION;
  assign act_trip       = act_i && act_type_i == PT_TRIP;
  assign act_status     = act_i && act_type_i == PT_STATUS;
  assign act_release    = act_i && act_type_i == PT_RELEASE;
  assign epoch_above    = act_epoch_i > epoch_q;
  assign epoch_at_least = act_epoch_i >= epoch_q;
  assign epoch_equal    = act_epoch_i == epoch_q;
  assign epoch_own_side = act_epoch_i[0] != side_q;

  assign keep_o = is_standby && act_decision && epoch_at_least;

  // pair watchdog

  logic [PairWdogWidth-1:0] wdog_count_q;
  logic                     wdog_expired;
  logic                     wdog_restart;

  assign wdog_expired = is_standby && wdog_count_q >= wdog_i;
  assign wdog_restart = is_standby && (act_decision && epoch_at_least ||
      act_release && epoch_equal || act_status && epoch_own_side && epoch_at_least);

  // handover of the primary

  logic        running_q;
  logic        announced_q;
  logic [31:0] h_q;
  logic        partner_valid_q;
  logic [31:0] partner_word_q;
  logic [31:0] partner_h_q;
  logic        trip_since_h_q;
  logic        command_refused_q;
  logic        release_refused_q;
  logic        accept;
  logic        refuse;
  logic [3:0]  refuse_reason;
  logic        announcing;
  logic        tick_h;
  logic        partner_acks;
  logic        release_now;
  logic        cancel_primary;
  logic [3:0]  cancel_primary_reason;

  assign partner_acks = partner_valid_q && partner_word_q[StatusAck] &&
      partner_word_q[StatusReady] && partner_h_q == h_q;

  always_comb begin
    refuse_reason = '0;
    if (!is_primary || settling_o || role_d != ROLE_PRIMARY) begin
      refuse_reason = RefuseRole;
    end else if (!link_ok_i || !partner_word_q[StatusReady]) begin
      refuse_reason = RefuseStandby;
    end else if (running_q) begin
      refuse_reason = RefuseRunning;
    end else if (tripped_i || trip_new_i) begin
      refuse_reason = RefuseTripped;
    end
  end

  assign accept     = command_i && refuse_reason == '0;
  assign refuse     = command_i && refuse_reason != '0;
  assign announcing = running_q && !announced_q && decision_build_i;
  assign tick_h     = is_primary && running_q && announced_q && tick_i;
  assign release_now = tick_h && cycle_i == h_q && !tripped_i && !trip_new_i && link_ok_i &&
      partner_acks;

  always_comb begin
    cancel_primary        = 1'b0;
    cancel_primary_reason = '0;
    if (running_q) begin
      if (trip_new_i && is_primary) begin
        cancel_primary        = 1'b1;
        cancel_primary_reason = CancelTrip;
      end else if (tick_h && !release_now) begin
        cancel_primary        = 1'b1;
        cancel_primary_reason = CancelConditions;
      end else if (role_d != ROLE_PRIMARY) begin
        cancel_primary        = !release_now;
        cancel_primary_reason = CancelRoleLost;
      end
    end
  end

  // handover of the standby

  logic        ack_q;
  logic [31:0] ack_h_q;
  logic [1:0]  ack_ticks_q;
  logic        known_h_q;
  logic [3:0]  known_reason_q;
  logic        refused_q;
  logic [31:0] status_h_q;
  logic        release_for_us;
  logic        window_open;
  logic        claim_release;
  logic        refuse_release;
  logic [3:0]  refuse_release_reason;
  logic        release_trip;

  assign release_for_us = is_standby && !released_q && act_release && epoch_equal;
  assign window_open    = ack_ticks_q == 2'd0 || ack_ticks_q == 2'd1 && !tick_i;
  assign release_trip   = act_tripped_i || act_word4_i[0];
  assign claim_release  = release_for_us && ack_q && act_cycle_i == ack_h_q && window_open &&
      ready_i;
  assign refuse_release = release_for_us && !claim_release &&
      (ack_q || known_h_q) && act_cycle_i == ack_h_q;

  always_comb begin
    refuse_release_reason = known_reason_q;
    if (ack_q) begin
      refuse_release_reason = window_open ? CancelNotReady : CancelLate;
    end
  end

  // released hub

  logic refusal_seen_q;
  logic leave_release;
  logic claim_again;

  assign leave_release = is_standby && released_q && act_decision && epoch_above;
  assign claim_again = is_standby && released_q && !leave_release && tick_i && !wdog_restart &&
      (refusal_seen_q || wdog_expired);

  // takeover

  logic takeover;

  assign takeover = is_standby && !released_q && tick_i && wdog_expired && !wdog_restart &&
      !claim_release;

  // next role and epoch

  logic [3:0] role_reason;
  logic       step_down;

  assign step_down = is_primary && act_decision && epoch_above;

  always_comb begin
    role_d      = role_q;
    epoch_d     = epoch_q;
    released_d  = released_q;
    role_reason = '0;
    if (disable_event) begin
      role_d      = ROLE_ALONE;
      epoch_d     = '0;
      released_d  = 1'b0;
      role_reason = RoleDisabled;
    end else if (enable_event) begin
      role_d      = ROLE_STANDBY;
      epoch_d     = '0;
      released_d  = 1'b0;
      role_reason = RoleEnabled;
    end else if (is_primary) begin
      if (step_down) begin
        role_d      = ROLE_STANDBY;
        epoch_d     = act_epoch_i;
        role_reason = RoleSteppedDown;
      end else if (release_now) begin
        role_d      = ROLE_STANDBY;
        released_d  = 1'b1;
        role_reason = RoleReleased;
      end
    end else if (is_standby && released_q) begin
      if (leave_release) begin
        epoch_d    = act_epoch_i;
        released_d = 1'b0;
      end else if (claim_again) begin
        role_d      = ROLE_PRIMARY;
        released_d  = 1'b0;
        role_reason = RoleClaimedAgain;
      end
    end else if (is_standby) begin
      if (claim_release) begin
        role_d      = ROLE_PRIMARY;
        epoch_d     = next_epoch(epoch_q, side_q);
        role_reason = RoleClaimed;
      end else if (takeover) begin
        role_d      = ROLE_PRIMARY;
        epoch_d     = next_epoch(epoch_q, side_q);
        role_reason = ready_i ? RoleTakeoverReady : RoleTakeoverNotReady;
      end else if (act_i && epoch_above) begin
        epoch_d = act_epoch_i;
      end
    end
  end

  logic role_change;
  logic enter_primary;
  logic enter_standby;

  assign role_change   = role_d != role_q;
  assign enter_primary = role_d == ROLE_PRIMARY && !is_primary;
  assign enter_standby = role_d == ROLE_STANDBY && !is_standby;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q       <= ROLE_ALONE;
      epoch_q      <= '0;
      released_q   <= 1'b0;
      wdog_count_q <= '0;
    end else begin
      role_q     <= role_d;
      epoch_q    <= epoch_d;
      released_q <= released_d;
      if (role_d != ROLE_STANDBY || enter_standby || wdog_restart) begin
        wdog_count_q <= '0;
      end else if (us_tick_i && wdog_count_q < wdog_i) begin
        wdog_count_q <= wdog_count_q + 1'b1;
      end
    end
  end

  // handover registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q         <= 1'b0;
      announced_q       <= 1'b0;
      h_q               <= '0;
      partner_valid_q   <= 1'b0;
      partner_word_q    <= '0;
      partner_h_q       <= '0;
      trip_since_h_q    <= 1'b0;
      command_refused_q <= 1'b0;
      release_refused_q <= 1'b0;
      refusal_seen_q    <= 1'b0;
    end else begin
      if (accept) begin
        running_q   <= 1'b1;
        announced_q <= 1'b0;
      end else if (cancel_primary || release_now) begin
        running_q   <= 1'b0;
        announced_q <= 1'b0;
      end else if (announcing) begin
        announced_q <= 1'b1;
        h_q         <= eval_cycle_i + 32'd1;
      end

      // Only a status telegram taken after the announcement counts for the release.
      if (announcing || role_change || disable_event) begin
        partner_valid_q <= 1'b0;
      end else if (act_status && is_primary) begin
        partner_valid_q <= 1'b1;
      end
      if (disable_event) begin
        partner_word_q <= '0;
        partner_h_q    <= '0;
      end else if (act_status) begin
        partner_word_q <= act_word4_i;
        partner_h_q    <= act_word5_i;
      end

      if (release_now) begin
        trip_since_h_q <= tripped_i;
      end else if (tripped_i) begin
        trip_since_h_q <= 1'b1;
      end

      if (accept) begin
        command_refused_q <= 1'b0;
      end else if (refuse) begin
        command_refused_q <= 1'b1;
      end

      if (accept || match_i && match_announce_i && match_ready_i && !tripped_i && !ack_q) begin
        release_refused_q <= 1'b0;
      end else if (refuse_release || released_q && act_status && act_word4_i[StatusRefused] &&
                   act_word5_i == h_q) begin
        release_refused_q <= 1'b1;
      end

      if (!released_d || role_change) begin
        refusal_seen_q <= 1'b0;
      end else if (act_status && act_word4_i[StatusRefused] && act_word5_i == h_q) begin
        refusal_seen_q <= 1'b1;
      end
    end
  end

  // acknowledgement of the standby

  logic ack_start;
  logic ack_drop;
  logic [3:0] ack_drop_reason;

  always_comb begin
    ack_start       = 1'b0;
    ack_drop        = 1'b0;
    ack_drop_reason = CancelNotReady;
    if (!is_standby || released_q || role_change) begin
      ack_drop = ack_q;
    end else if (match_i) begin
      if (match_announce_i && match_ready_i && !tripped_i) begin
        ack_start = !(ack_q && ack_h_q == match_h_i);
      end else begin
        ack_drop = ack_q;
      end
    end else if (ack_q && (!ready_i || tripped_i)) begin
      ack_drop = 1'b1;
    end else if (ack_q && tick_i && ack_ticks_q == 2'd1) begin
      ack_drop        = 1'b1;
      ack_drop_reason = CancelLate;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q          <= 1'b0;
      ack_h_q        <= '0;
      ack_ticks_q    <= '0;
      known_h_q      <= 1'b0;
      known_reason_q <= CancelLate;
      refused_q      <= 1'b0;
      status_h_q     <= '0;
    end else begin
      if (ack_start && !claim_release) begin
        ack_q       <= 1'b1;
        ack_h_q     <= match_h_i;
        ack_ticks_q <= '0;
        known_h_q   <= 1'b1;
        refused_q   <= 1'b0;
        status_h_q  <= match_h_i;
      end else if (claim_release || refuse_release || ack_drop) begin
        ack_q <= 1'b0;
      end else if (ack_q && tick_i && ack_ticks_q != 2'd2) begin
        ack_ticks_q <= ack_ticks_q + 2'd1;
      end
      if (ack_drop && !claim_release && !refuse_release) begin
        known_reason_q <= ack_drop_reason;
      end
      if (refuse_release) begin
        refused_q  <= 1'b1;
        status_h_q <= act_cycle_i;
      end else if (role_change || disable_event) begin
        refused_q  <= 1'b0;
        status_h_q <= '0;
        known_h_q  <= 1'b0;
      end else if (ack_drop && !ack_start) begin
        status_h_q <= refused_q ? status_h_q : '0;
      end
    end
  end

  // cycle h of the current or latest handover, on either side

  logic [31:0] latest_h_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_h_q <= '0;
    end else if (announcing) begin
      latest_h_q <= eval_cycle_i + 32'd1;
    end else if (ack_start) begin
      latest_h_q <= match_h_i;
    end else if (refuse_release) begin
      latest_h_q <= act_cycle_i;
    end
  end

  // settling of a claim

  logic        settling_q;
  logic        settle_armed_q;
  logic [31:0] settle_cycle_q;
  logic        settled;
  logic        settle_after;

  assign settle_after = $signed(readback_cycle_i - settle_cycle_q) >= 32'sd0;
  assign settled = is_primary && settling_q && settle_armed_q && readback_good_i && settle_after;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settling_q     <= 1'b0;
      settle_armed_q <= 1'b0;
      settle_cycle_q <= '0;
    end else begin
      if (enter_primary) begin
        settling_q     <= 1'b1;
        settle_armed_q <= 1'b0;
      end else if (role_d != ROLE_PRIMARY || settled) begin
        settling_q     <= 1'b0;
        settle_armed_q <= 1'b0;
      end else if (is_primary && settling_q && vote_start_i && !settle_armed_q) begin
        settle_armed_q <= 1'b1;
        settle_cycle_q <= eval_cycle_i;
      end
    end
  end

  // primary shown tripped, isolate on a claim, pair trips

  logic other_tripped_q;
  logic primary_tripped_q;
  logic isolate_q;
  logic isolate_eval_q;
  logic leave_primary_q;
  logic trip_pair_q;

  logic       trip_event;
  logic [3:0] trip_reason;

  always_comb begin
    trip_event  = 1'b0;
    trip_reason = '0;
    if (enable_i && !disable_event) begin
      if (takeover && !ready_i && role_d == ROLE_PRIMARY) begin
        trip_event  = 1'b1;
        trip_reason = TripTakeover;
      end else if (claim_release && release_trip && role_d == ROLE_PRIMARY) begin
        trip_event  = 1'b1;
        trip_reason = TripRelease;
      end else if (readback_fault_i && role_q != ROLE_ALONE) begin
        trip_event  = 1'b1;
        trip_reason = TripReadback;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_tripped_q   <= 1'b0;
      primary_tripped_q <= 1'b0;
      isolate_q         <= 1'b0;
      isolate_eval_q    <= 1'b0;
      leave_primary_q   <= 1'b0;
      trip_pair_q       <= 1'b0;
    end else begin
      if (disable_event || enable_event) begin
        other_tripped_q <= 1'b0;
      end else if (act_i) begin
        other_tripped_q <= act_tripped_i;
      end

      if (role_change || !enable_i) begin
        primary_tripped_q <= 1'b0;
      end else if (is_standby && ((act_decision || act_trip) && epoch_at_least ||
                                  act_release && epoch_equal)) begin
        primary_tripped_q <= act_tripped_i;
      end

      if (enter_primary) begin
        isolate_q      <= 1'b1;
        isolate_eval_q <= 1'b0;
      end else if (role_d != ROLE_PRIMARY) begin
        isolate_q      <= 1'b0;
        isolate_eval_q <= 1'b0;
      end else if (isolate_q && eval_start_i) begin
        isolate_eval_q <= 1'b1;
      end else if (isolate_q && isolate_eval_q && vote_start_i) begin
        isolate_q      <= 1'b0;
        isolate_eval_q <= 1'b0;
      end

      leave_primary_q <= is_primary && role_d != ROLE_PRIMARY;
      trip_pair_q     <= trip_event;
    end
  end

  // outputs

  assign role_o          = role_q;
  assign role_next_o     = role_d;
  assign epoch_o         = epoch_q;
  assign epoch_next_o    = epoch_d;
  assign side_o          = enable_i ? side_q : 1'b0;
  assign released_o      = released_q;
  assign released_next_o = released_d;
  assign settling_o      = is_primary && settling_q;
  assign role_change_o   = role_change;
  assign claim_o         = enter_primary;
  assign leave_primary_o = leave_primary_q;
  assign isolate_resync_o = isolate_q;
  assign trip_primary_o  = is_standby && primary_tripped_q;
  assign trip_pair_o     = trip_pair_q;
  assign other_tripped_o = other_tripped_q;
  assign wdog_count_o    = wdog_count_q;
  assign wdog_expired_o  = wdog_expired;

  assign running_o         = running_q;
  assign announce_o        = running_q && (announced_q || announcing) && !cancel_primary;
  assign announce_h_o      = announced_q ? h_q : eval_cycle_i + 32'd1;
  assign handover_h_o      = latest_h_q;
  assign ack_o             = ack_q;
  assign refused_o         = refused_q;
  assign status_h_o        = status_h_q;
  assign command_refused_o = command_refused_q;
  assign release_refused_o = release_refused_q;
  assign partner_ready_o   = partner_word_q[StatusReady];
  assign partner_word_o    = partner_word_q;

  // The release goes out on the clock after each tick, once the role shows STANDBY.
  logic release_build_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_build_q <= 1'b0;
    end else begin
      release_build_q <= tick_i && (release_now || is_standby && released_q) && released_d &&
          role_d == ROLE_STANDBY;
    end
  end

  assign release_build_o = release_build_q && released_q;
  assign release_h_o     = h_q;
  assign release_trip_o  = trip_since_h_q || tripped_i;

  assign role_event_o    = role_change;
  assign role_reason_o   = role_reason;
  assign refuse_event_o  = refuse;
  assign refuse_reason_o = refuse_reason;
  assign cancel_event_o  = cancel_primary || refuse_release;
  assign cancel_reason_o = cancel_primary ? cancel_primary_reason : refuse_release_reason;
  assign trip_event_o    = trip_event;
  assign trip_reason_o   = trip_reason;
  assign settled_o       = settled;
  assign release_count_o = release_now;
  assign claim_count_o   = claim_release && role_d == ROLE_PRIMARY;

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {enable_i, act_i, tick_i, us_tick_i, command_i, match_i,
                                    vote_start_i, readback_good_i, readback_fault_i}, clk_i,
                    rst_ni)
  `ERY_ASSERT(EpochNeverFalls_A, enable_i && enabled_q && epoch_q != '1 |=>
                                epoch_q >= $past(epoch_q), clk_i, rst_ni)
  `ERY_ASSERT(PrimaryOwnSide_A, is_primary && epoch_q != '0 |-> epoch_q[0] != side_q, clk_i,
              rst_ni)
  `ERY_ASSERT(AloneWhenOff_A, !enabled_q |-> role_q == ROLE_ALONE && epoch_q == '0, clk_i, rst_ni)
  `ERY_ASSERT(ReleasedIsStandby_A, released_q |-> is_standby, clk_i, rst_ni)
  `ERY_ASSERT(SettlingIsPrimary_A, settling_o |-> is_primary, clk_i, rst_ni)
  `ERY_ASSERT(PrimaryFromStandby_A, role_d == ROLE_PRIMARY && !is_primary |-> is_standby, clk_i,
              rst_ni)
  `ERY_ASSERT(AnnouncedIsRunning_A, announced_q |-> running_q, clk_i, rst_ni)
  `ERY_ASSERT(AckOnlyStandby_A, ack_q |-> is_standby && !released_q, clk_i, rst_ni)
  `ERY_ASSERT(WdogBounded_A, wdog_count_q <= wdog_i || $changed(wdog_i) || !is_standby, clk_i,
              rst_ni)
  `ERY_COVER(Takeover_C, takeover && role_d == ROLE_PRIMARY, clk_i, rst_ni)
  `ERY_COVER(Release_C, release_now, clk_i, rst_ni)
  `ERY_COVER(ClaimRelease_C, claim_release, clk_i, rst_ni)
  `ERY_COVER(ClaimAgain_C, claim_again, clk_i, rst_ni)

endmodule
