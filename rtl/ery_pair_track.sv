`include "ery_assert.svh"

module ery_pair_track
  import ery_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  pair_cfg_t                                  cfg_i,
    input  logic            [31:0]                     period_i,
    input  logic                                       cfg_boundary_i,
    // role
    input  logic                                       enabled_i,
    input  logic                                       standby_i,
    input  logic                                       primary_i,
    input  logic                                       role_change_i,
    input  logic                                       link_ok_i,
    // received telegrams
    input  logic                                       keep_i,
    input  logic            [PairTelegramWords-2:0][31:0] words_i,
    input  logic            [31:0]                     since_beat_i,
    input  logic            [31:0]                     since_tick_i,
    input  logic                                       invalid_i,
    // sequencer
    input  logic                                       tick_i,
    input  logic            [31:0]                     cycle_i,
    input  logic                                       eval_start_i,
    input  logic            [31:0]                     eval_cycle_i,
    input  logic                                       vote_ready_i,
    input  logic                                       vote_start_i,
    output logic                                       vote_wait_o,
    output logic                                       vote_go_o,
    output logic                                       tick_adjust_valid_o,
    output logic signed     [PairAdjustWidth-1:0]      tick_adjust_o,
    output logic                                       cycle_load_valid_o,
    output logic            [31:0]                     cycle_load_o,
    // own results and loads
    input  health_result_t                             health_i,
    input  logic            [NumAnalog-1:0]            analog_trip_i,
    input  logic            [31:0]                     payload_crc_i,
    input  logic                                       tripped_i,
    input  logic                                       trip_new_i,
    output logic                                       health_load_o,
    output health_result_t                             health_load_result_o,
    output logic                                       analog_load_o,
    output logic            [NumAnalog-1:0]            analog_trip_o,
    output logic                                       primary_valid_o,
    output logic            [NumGroups-1:0]            primary_group_trip_o,
    output logic            [PeerCrossWords-1:0][31:0] primary_applied_o,
    output pulse_cmd_t                                 primary_pulse_o,
    output logic                                       peer_mirror_load_o,
    output peer_mirror_t                               peer_mirror_o,
    // configuration banks
    input  logic            [NumCfgBanks-1:0][31:0]    crc_active_i,
    input  logic            [NumCfgBanks-1:0][31:0]    crc_pending_i,
    input  logic            [NumCfgBanks-1:0]          matched_i,
    output logic            [NumCfgBanks-1:0]          swap_allow_o,
    output logic            [NumCfgBanks-1:0]          swap_reject_o,
    output logic            [15:0]                     commit_status_o,
    // readiness and match point
    output logic                                       ready_o,
    output logic                                       locked_o,
    output logic                                       cfg_equal_o,
    output logic            [7:0]                      matched_count_o,
    output logic                                       match_o,
    output logic                                       match_ready_o,
    output logic                                       match_announce_o,
    output logic            [31:0]                     match_h_o,
    output logic signed     [31:0]                     tick_error_o,
    output logic signed     [31:0]                     tick_corr_o,
    // records and counters
    output logic                                       ready_event_o,
    output logic            [3:0]                      ready_reason_o,
    output logic                                       matched_count_step_o,
    output logic                                       unmatched_o,
    output logic                                       alone_o
);

  // readiness change reasons of EV_PAIR kind 2
  localparam logic [3:0] ReadyBecame = 4'd1;
  localparam logic [3:0] ReadyNotMatched = 4'd2;
  localparam logic [3:0] ReadyInvalid = 4'd3;
  localparam logic [3:0] ReadyTrip = 4'd4;
  localparam logic [3:0] ReadyAfterAlone = 4'd5;
  localparam logic [3:0] ReadyNotLocked = 4'd6;
  localparam logic [3:0] ReadyConfig = 4'd7;
  localparam logic [3:0] ReadyLink = 4'd8;
  localparam logic [3:0] ReadyRole = 4'd9;

  // decision telegram words
  localparam int unsigned WordCycle = 3;
  localparam int unsigned WordSince = 4;
  localparam int unsigned WordAnnounce = 5;
  localparam int unsigned WordHandover = 6;
  localparam int unsigned WordCrc = 7;
  localparam int unsigned WordHealth = 10;
  localparam int unsigned WordAnalog = 14;
  localparam int unsigned WordGroupTrip = 22;
  localparam int unsigned WordApplied = 23;
  localparam int unsigned WordPayloadCrc = 25;
  localparam int unsigned WordPulse = 26;
  localparam int unsigned WordPulseMask = 27;
  localparam int unsigned WordPeerState = 28;
  localparam int unsigned WordPeerSeq = 29;
  localparam int unsigned WordPeerMark = 30;
  localparam int unsigned WordPeerHeld = 31;

  localparam int unsigned AnalogTelegramWords = NumAnalog / 32;
  localparam int unsigned ErrorWidth = 34;

  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [PairAdjustWidth-1:0] adjust_t;

  // Icarus 13 takes no variable index into a member of a packed struct
  function automatic health_result_t health_of(logic [3:0][31:0] words);
    health_result_t            result;
    chan_state_e [NumChan-1:0] state;
    logic [NumChan-1:0][4:0]   probation;
    logic [NumChan-1:0][7:0]   persist;
    for (int c = 0; c < NumChan; c++) begin
      state[c]     = chan_state_e'(words[0][4*c+:3]);
      probation[c] = words[1][5*c+:5];
      persist[c]   = words[2][8*c+:8];
    end
    result.health.state           = state;
    result.health.voting          = words[0][19:16];
    result.health.mode            = sys_mode_e'(words[0][22:20]);
    result.health.startup         = words[0][24];
    result.health.trip_no_voter   = words[0][25];
    result.health.trip_degraded   = words[0][26];
    result.health.trip_hash_split = words[0][27];
    result.probation              = probation;
    result.persist                = persist;
    result.remaining              = words[3];
    return result;
  endfunction

  function automatic logic [7:0] inc8(logic [7:0] value);
    return value != '1 ? value + 8'd1 : value;
  endfunction

  // kept decision telegram, apart from the one being received

  typedef struct packed {
    logic                            tripped;
    logic [31:0]                     cycle;
    logic                            announce;
    logic [31:0]                     handover;
    logic [NumCfgBanks-1:0][31:0]    crc;
    logic [3:0][31:0]                health;
    logic [NumAnalog-1:0]            analog;
    logic [NumGroups-1:0]            group_trip;
    logic [PeerCrossWords-1:0][31:0] applied;
    logic [31:0]                     payload_crc;
    pulse_cmd_t                      pulse;
    peer_mirror_t                    mirror;
  } kept_t;

  kept_t kept_q;
  kept_t received;
  logic  kept_valid_q;

  logic [NumCfgBanks-1:0][31:0]    received_crc;
  logic [3:0][31:0]                received_health;
  logic [NumAnalog-1:0]            received_analog;
  logic [PeerCrossWords-1:0][31:0] received_applied;
  logic [PeerCrossWords-1:0][31:0] received_held;

  always_comb begin
    for (int b = 0; b < NumCfgBanks; b++) begin
      received_crc[b] = words_i[WordCrc+b];
    end
    for (int w = 0; w < 4; w++) begin
      received_health[w] = words_i[WordHealth+w];
    end
    for (int w = 0; w < AnalogTelegramWords; w++) begin
      received_analog[32*w+:32] = words_i[WordAnalog+w];
    end
    for (int k = 0; k < PeerCrossWords; k++) begin
      received_applied[k] = words_i[WordApplied+k];
      received_held[k]    = words_i[WordPeerHeld+k];
    end
  end

  always_comb begin
    received.tripped         = words_i[0][4];
    received.cycle           = words_i[WordCycle];
    received.announce        = words_i[WordAnnounce][0];
    received.handover        = words_i[WordHandover];
    received.crc             = received_crc;
    received.health          = received_health;
    received.analog          = received_analog;
    received.group_trip      = words_i[WordGroupTrip][NumGroups-1:0];
    received.applied         = received_applied;
    received.payload_crc     = words_i[WordPayloadCrc];
    received.pulse.valid     = words_i[WordPulse][31];
    received.pulse.group     = words_i[WordPulse][GroupWidth-1:0];
    received.pulse.mask      = words_i[WordPulseMask];
    received.mirror.state    = peer_state_e'(words_i[WordPeerState][1:0]);
    received.mirror.marked   = words_i[WordPeerState][2];
    received.mirror.rt_count = words_i[WordPeerState][4+:PeerWdogWidth];
    received.mirror.next_seq = words_i[WordPeerSeq];
    received.mirror.mark_seq = words_i[WordPeerMark];
    received.mirror.held     = received_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q       <= '0;
      kept_valid_q <= 1'b0;
    end else begin
      if (keep_i) begin
        kept_q <= received;
      end
      if (!enabled_i) begin
        kept_valid_q <= 1'b0;
      end else if (keep_i) begin
        kept_valid_q <= 1'b1;
      end else if (role_change_i) begin
        kept_valid_q <= 1'b0;
      end
    end
  end

  // tick error: e = s - p - latency, then the wrap by PERIOD and the limit to the slew

  logic             error_valid_q;
  logic             error_corrects_q;
  error_t           error_raw_q;
  logic [31:0]      error_cycle_q;
  logic             corrected_q;
  error_t           half;
  error_t           wrapped;
  logic             wrap_up;
  logic             wrap_down;
  error_t           slew;
  error_t           limited;
  error_t           lock;
  logic             lock_ok;

  // PERIOD only changes at a boundary, so a registered copy cuts the input path of the wrap
  logic [31:0] period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else begin
      period_q <= period_i;
    end
  end

  assign half      = error_t'({1'b0, period_q[31:1]});
  assign wrap_down = error_raw_q >= half;
  assign wrap_up   = error_raw_q < -half;
  assign slew      = error_t'(cfg_i.slew);
  assign lock      = error_t'(cfg_i.lock);

  always_comb begin
    wrapped = error_raw_q;
    if (wrap_down) begin
      wrapped = error_raw_q - error_t'(period_q);
    end else if (wrap_up) begin
      wrapped = error_raw_q + error_t'(period_q);
    end
    limited = wrapped;
    if (wrapped > slew) begin
      limited = slew;
    end else if (wrapped < -slew) begin
      limited = -slew;
    end
  end

  assign lock_ok = wrapped >= -lock && wrapped <= lock;

  logic               locked_q;
  logic               pending_q;
  logic               correct;
  logic               adjust_pulse_q;
  error_t             adjust_new;
  error_t             adjust_rest;
  adjust_t            adjust_new_q;
  adjust_t            adjust_rest_q;
  error_t             interval_sum_q;
  error_t             interval_sum_d;
  adjust_t            adjust_out;
  logic               load_pulse_q;
  logic        [31:0] load_cycle_q;
  logic signed [31:0] tick_error_q;
  logic signed [31:0] tick_corr_q;
  logic        [31:0] primary_cycle;
  logic               ready_q;

  // A shortening that came too late for the tick carries its remainder into the next interval,
  // since a standby whose telegrams arrive in the last clocks of its cycle would otherwise never
  // move its ticks.
  logic [31:0] since_before_q;
  error_t      shortfall;
  error_t      carried;
  logic        carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_before_q <= '0;
    end else begin
      since_before_q <= since_tick_i;
    end
  end

  assign shortfall = error_t'(period_q) + interval_sum_q - error_t'(since_before_q) -
      error_t'(1);
  assign carried   = shortfall < -slew ? -slew : shortfall;
  assign correct   = error_valid_q && error_corrects_q;
  assign carry     = tick_i && standby_i && pending_q && shortfall < 0 && !correct &&
      !adjust_pulse_q;

  // The sequencer adds up every correction it is given in an interval, so a pulse carries the
  // target of the interval less what the interval already got. Both values are registered, and
  // the tick of the pulse clock picks one, because only then is the interval known. The target
  // and the sum each stay within the slew, so a pulse needs PairAdjustWidth bits.
  assign adjust_new     = correct ? limited : carried;
  assign adjust_rest    = adjust_new - interval_sum_d;
  assign adjust_out     = tick_i ? adjust_new_q : adjust_rest_q;
  assign interval_sum_d = (tick_i || !standby_i ? error_t'(0) : interval_sum_q) +
      (adjust_pulse_q && standby_i ? error_t'(adjust_out) : error_t'(0));

  always_comb begin
    primary_cycle = error_cycle_q;
    if (wrap_down) begin
      primary_cycle = error_cycle_q - 32'd1;
    end else if (wrap_up) begin
      primary_cycle = error_cycle_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q    <= 1'b0;
      error_corrects_q <= 1'b0;
      error_raw_q      <= '0;
      error_cycle_q    <= '0;
      corrected_q      <= 1'b0;
      locked_q         <= 1'b0;
      pending_q        <= 1'b0;
      adjust_pulse_q   <= 1'b0;
      adjust_new_q     <= '0;
      adjust_rest_q    <= '0;
      interval_sum_q   <= '0;
      load_pulse_q     <= 1'b0;
      load_cycle_q     <= '0;
      tick_error_q     <= '0;
      tick_corr_q      <= '0;
    end else begin
      error_valid_q    <= keep_i && standby_i && !role_change_i;
      error_corrects_q <= keep_i && !corrected_q;
      if (keep_i) begin
        error_raw_q   <= error_t'(since_beat_i) - error_t'(words_i[WordSince]) -
            error_t'(cfg_i.latency);
        error_cycle_q <= words_i[WordCycle];
      end

      if (tick_i || role_change_i) begin
        corrected_q <= 1'b0;
      end else if (keep_i) begin
        corrected_q <= 1'b1;
      end

      if (role_change_i || !enabled_i) begin
        locked_q <= 1'b0;
      end else if (error_valid_q) begin
        locked_q <= lock_ok;
      end

      if (error_valid_q) begin
        tick_error_q <= 32'(wrapped);
      end

      // correction of the interval, from the telegram or the carried remainder
      if (correct) begin
        pending_q   <= 1'b1;
        tick_corr_q <= 32'(limited);
      end else if (carry) begin
        tick_corr_q <= 32'(carried);
      end else if (tick_i || !standby_i) begin
        pending_q <= 1'b0;
      end

      adjust_pulse_q <= correct || carry;
      adjust_new_q   <= adjust_t'(adjust_new);
      adjust_rest_q  <= adjust_t'(adjust_rest);
      interval_sum_q <= interval_sum_d;

      load_pulse_q <= correct && !ready_q && primary_cycle != cycle_i;
      if (correct) begin
        load_cycle_q <= primary_cycle + 32'd1;
      end
    end
  end

  assign tick_adjust_valid_o = adjust_pulse_q && standby_i;
  assign tick_adjust_o       = adjust_out;
  assign cycle_load_valid_o  = load_pulse_q && standby_i && !ready_q;
  assign cycle_load_o        = load_cycle_q;
  assign tick_error_o        = tick_error_q;
  assign tick_corr_o         = tick_corr_q;
  assign locked_o            = locked_q;

  // match point

  logic [PairLimitWidth:0] elapsed_q;
  logic                    waiting_q;
  logic                    alone_q;
  logic                    in_time;
  logic                    at_limit;
  logic                    candidate;
  logic                    match;
  logic                    go;
  logic                    go_alone;

  assign in_time   = elapsed_q < {1'b0, cfg_i.decide_limit};
  assign at_limit  = {1'b0, elapsed_q} + 1'b1 >= {2'b0, cfg_i.decide_limit};
  assign candidate = kept_valid_q && kept_q.cycle == eval_cycle_i;
  assign match     = standby_i && !role_change_i && waiting_q && vote_ready_i && candidate &&
      in_time;
  assign go        = standby_i && waiting_q && vote_ready_i && (match || at_limit ||
      role_change_i);
  assign go_alone  = go && !match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      waiting_q <= 1'b0;
      alone_q   <= 1'b0;
    end else begin
      if (eval_start_i) begin
        elapsed_q <= (PairLimitWidth + 1)'(1);
      end else if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (eval_start_i) begin
        waiting_q <= 1'b1;
      end else if (go || vote_start_i) begin
        waiting_q <= 1'b0;
      end
      if (role_change_i || keep_i) begin
        alone_q <= 1'b0;
      end else if (go_alone && !role_change_i) begin
        alone_q <= 1'b1;
      end
    end
  end

  assign vote_wait_o = standby_i;
  assign vote_go_o   = go;

  // compare at the match point

  logic [NumCfgBanks-1:0] bank_equal;
  logic                   cfg_equal;
  logic                   matched;
  logic                   trip_equal;
  logic [7:0]             count_q;
  logic [7:0]             count_after;
  logic                   ready_after;

  logic [NumCfgBanks-1:0][31:0] kept_crc;

  assign kept_crc = kept_q.crc;

  for (genvar b = 0; b < NumCfgBanks; b++) begin : g_bank_equal
    assign bank_equal[b] = kept_crc[b] == crc_active_i[b] ||
        matched_i[b] && kept_crc[b] == crc_pending_i[b];
  end

  assign cfg_equal   = &bank_equal;
  assign matched     = health_of(kept_q.health) == health_i && kept_q.analog == analog_trip_i &&
      kept_q.payload_crc == payload_crc_i;
  assign trip_equal  = kept_q.tripped == tripped_i;
  assign count_after = (matched && trip_equal) ? inc8(count_q) : '0;
  assign ready_after = link_ok_i && locked_q && cfg_equal && trip_equal && matched &&
      count_after >= cfg_i.ready_count;

  // readiness

  logic       ready_d;
  logic [7:0] count_d;
  logic [3:0] fall_reason;
  logic       after_alone;
  logic       cfg_equal_q;

  assign after_alone = keep_i && (alone_q || go_alone) && standby_i;

  always_comb begin
    ready_d     = ready_q;
    count_d     = count_q;
    fall_reason = '0;
    if (match) begin
      ready_d = ready_after;
      count_d = count_after;
      if (!matched) begin
        fall_reason = ReadyNotMatched;
      end else if (!trip_equal) begin
        fall_reason = ReadyTrip;
      end else if (!locked_q) begin
        fall_reason = ReadyNotLocked;
      end else if (!cfg_equal) begin
        fall_reason = ReadyConfig;
      end else if (!link_ok_i) begin
        fall_reason = ReadyLink;
      end
    end
    if (role_change_i || !enabled_i) begin
      ready_d = 1'b0;
      count_d = '0;
      if (fall_reason == '0) fall_reason = ReadyRole;
    end
    if (after_alone) begin
      ready_d = 1'b0;
      count_d = '0;
      if (fall_reason == '0 || fall_reason > ReadyAfterAlone) fall_reason = ReadyAfterAlone;
    end
    if (trip_new_i && standby_i) begin
      ready_d = 1'b0;
      count_d = '0;
      if (fall_reason == '0 || fall_reason > ReadyTrip) fall_reason = ReadyTrip;
    end
    if (invalid_i) begin
      ready_d     = 1'b0;
      count_d     = '0;
      if (fall_reason == '0 || fall_reason > ReadyInvalid) fall_reason = ReadyInvalid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      count_q        <= '0;
      cfg_equal_q    <= 1'b0;
    end else begin
      ready_q <= ready_d;
      count_q <= count_d;
      if (match) begin
        cfg_equal_q <= cfg_equal;
      end else if (!enabled_i) begin
        cfg_equal_q <= 1'b0;
      end
    end
  end

  assign ready_o         = ready_q;
  assign matched_count_o = count_q;
  assign cfg_equal_o     = cfg_equal_q;
  assign ready_event_o   = ready_d != ready_q;
  assign ready_reason_o  = ready_d ? ReadyBecame : fall_reason;

  assign match_o          = match;
  assign match_ready_o    = ready_d;
  assign match_announce_o = kept_q.announce;
  assign match_h_o        = kept_q.handover;

  assign matched_count_step_o = match && matched;
  assign unmatched_o          = match && !matched;
  assign alone_o              = go_alone;

  // loads at the match point

  assign health_load_o        = match;
  assign health_load_result_o = health_of(kept_q.health);
  assign analog_load_o        = match;
  assign analog_trip_o        = kept_q.analog;
  assign peer_mirror_load_o   = match;
  assign peer_mirror_o        = kept_q.mirror;

  // the primary's vote words, from the match point to the boundary

  logic                            primary_valid_q;
  logic [NumGroups-1:0]            group_trip_q;
  logic [PeerCrossWords-1:0][31:0] applied_q;
  pulse_cmd_t                      pulse_q;
  logic [NumCfgBanks-1:0][31:0]    vote_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primary_valid_q <= 1'b0;
      group_trip_q    <= '0;
      applied_q       <= '1;
      pulse_q         <= '0;
      vote_crc_q      <= '0;
    end else begin
      if (match) begin
        primary_valid_q <= 1'b1;
        group_trip_q    <= kept_q.group_trip;
        applied_q       <= kept_q.applied;
        pulse_q         <= kept_q.pulse;
        vote_crc_q      <= kept_q.crc;
      end else if (cfg_boundary_i || !standby_i) begin
        primary_valid_q <= 1'b0;
      end
    end
  end

  assign primary_valid_o      = primary_valid_q && standby_i;
  assign primary_group_trip_o = group_trip_q;
  assign primary_applied_o    = applied_q;
  assign primary_pulse_o      = pulse_q;

  // swaps of matched banks

  logic [NumCfgBanks-1:0]      armed_q;
  logic [NumCfgBanks-1:0][7:0] wait_q;
  logic [NumCfgBanks-1:0]      reject_q;
  logic [NumCfgBanks-1:0]      allow;
  logic [NumCfgBanks-1:0]      reject;

  for (genvar b = 0; b < NumCfgBanks; b++) begin : g_swap
    always_comb begin
      if (!enabled_i) begin
        allow[b]  = matched_i[b];
        reject[b] = 1'b0;
      end else if (primary_i) begin
        allow[b]  = matched_i[b] && armed_q[b];
        reject[b] = 1'b0;
      end else begin
        allow[b]  = matched_i[b] && primary_valid_q && crc_pending_i[b] == vote_crc_q[b];
        reject[b] = matched_i[b] && !allow[b] && inc8(wait_q[b]) >= cfg_i.commit_wait;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[b] <= 1'b0;
        wait_q[b]  <= '0;
      end else begin
        if (cfg_boundary_i) begin
          armed_q[b] <= 1'b0;
        end else if (vote_start_i) begin
          armed_q[b] <= matched_i[b];
        end else begin
          armed_q[b] <= armed_q[b] && matched_i[b];
        end
        if (!matched_i[b] || !standby_i || role_change_i) begin
          wait_q[b] <= '0;
        end else if (cfg_boundary_i) begin
          wait_q[b] <= (allow[b] || reject[b]) ? '0 : inc8(wait_q[b]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q <= '0;
    end else if (cfg_boundary_i && reject != '0) begin
      reject_q <= reject;
    end
  end

  logic [7:0] longest_wait;

  always_comb begin
    longest_wait = '0;
    for (int b = 0; b < NumCfgBanks; b++) begin
      if (wait_q[b] > longest_wait) longest_wait = wait_q[b];
    end
  end

  assign swap_allow_o    = allow;
  assign swap_reject_o   = reject;
  assign commit_status_o = {longest_wait, 1'b0, reject_q, 1'b0,
                            (enabled_i && standby_i) ? matched_i : 3'b000};

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.id, cfg_i.wdog, cfg_i.startup_count, cfg_i.enable,
                           limited[ErrorWidth-1:32]};

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {keep_i, invalid_i, tick_i, eval_start_i, vote_ready_i,
                                    vote_start_i, cfg_boundary_i}, clk_i, rst_ni)
  `ERY_ASSERT(GoOnlyWaiting_A, vote_go_o |-> vote_ready_i && waiting_q, clk_i, rst_ni)
  `ERY_ASSERT(MatchBeforeLimit_A, match |-> in_time && candidate, clk_i, rst_ni)
  `ERY_ASSERT(LoadOnlyStandby_A, health_load_o |-> standby_i, clk_i, rst_ni)
  `ERY_ASSERT(ReadyOnlyStandby_A, ready_o |-> standby_i, clk_i, rst_ni)
  `ERY_ASSERT(AdjustWithinSlew_A, tick_adjust_valid_o |->
                                  interval_sum_d <= slew && interval_sum_d >= -slew ||
                                  $changed(cfg_i.slew), clk_i, rst_ni)
  `ERY_ASSERT(AdjustFitsPort_A, correct || carry |->
                                adjust_new == error_t'(adjust_t'(adjust_new)) &&
                                adjust_rest == error_t'(adjust_t'(adjust_rest)), clk_i, rst_ni)
  `ERY_ASSERT(LoadPulse_A, cycle_load_valid_o |=> !cycle_load_valid_o, clk_i, rst_ni)
  `ERY_ASSERT(LoadWithAdjust_A, cycle_load_valid_o |-> tick_adjust_valid_o, clk_i, rst_ni)
  `ERY_ASSERT(SwapNeedsMatch_A, (swap_allow_o | swap_reject_o) == ((swap_allow_o |
                                swap_reject_o) & matched_i), clk_i, rst_ni)
  `ERY_ASSERT(SwapOrReject_A, (swap_allow_o & swap_reject_o) == '0, clk_i, rst_ni)
  `ERY_ASSERT(PassThroughAlone_A, !enabled_i |-> swap_allow_o == matched_i, clk_i, rst_ni)
  `ERY_COVER(Match_C, match, clk_i, rst_ni)
  `ERY_COVER(Alone_C, go_alone, clk_i, rst_ni)
  `ERY_COVER(Reject_C, swap_reject_o != '0 && cfg_boundary_i, clk_i, rst_ni)

endmodule
