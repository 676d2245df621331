`include "ery_assert.svh"

module ery_pair_ctrl
  import ery_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // pair link
    input  logic                                      s_tvalid_i,
    output logic                                      s_tready_o,
    input  logic            [WordWidth-1:0]           s_tdata_i,
    input  logic                                      s_tlast_i,
    output logic                                      m_tvalid_o,
    input  logic                                      m_tready_i,
    output logic            [WordWidth-1:0]           m_tdata_o,
    output logic                                      m_tlast_o,
    input  logic                                      side_i,
    // configuration
    input  pair_cfg_t                                 cfg_i,
    input  logic            [31:0]                    period_i,
    input  logic                                      cfg_boundary_i,
    input  logic                                      us_tick_i,
    // sequencer
    input  logic                                      tick_i,
    input  logic            [31:0]                    cycle_i,
    input  logic            [31:0]                    since_tick_i,
    input  logic                                      eval_start_i,
    input  logic            [31:0]                    eval_cycle_i,
    input  logic                                      vote_ready_i,
    input  logic                                      vote_start_i,
    output logic                                      vote_wait_o,
    output logic                                      vote_go_o,
    output logic                                      tick_adjust_valid_o,
    output logic signed     [PairAdjustWidth-1:0]     tick_adjust_o,
    output logic                                      cycle_load_valid_o,
    output logic            [31:0]                    cycle_load_o,
    // health decision
    input  health_result_t                            health_i,
    output logic                                      health_load_o,
    output health_result_t                            health_load_result_o,
    // analog selection
    input  logic            [NumAnalog-1:0]           analog_trip_i,
    input  logic            [NumGroups-1:0]           analog_group_trip_i,
    output logic                                      analog_load_o,
    output logic            [NumAnalog-1:0]           analog_trip_o,
    // words of the primary for this vote pass
    output logic                                      primary_valid_o,
    output logic            [NumGroups-1:0]           primary_group_trip_o,
    output logic            [PeerCrossWords-1:0][31:0] primary_applied_o,
    output pulse_cmd_t                                primary_pulse_o,
    // peer link
    input  peer_mirror_t                              peer_mirror_i,
    input  logic            [PeerCrossWords-1:0][31:0] peer_applied_i,
    output logic                                      peer_mirror_load_o,
    output peer_mirror_t                              peer_mirror_o,
    // output frames and their readback
    input  logic            [31:0]                    payload_crc_i,
    input  pulse_cmd_t                                pulse_i,
    input  logic                                      readback_good_i,
    input  logic            [31:0]                    readback_cycle_i,
    input  logic                                      readback_checked_i,
    input  logic                                      readback_fault_i,
    // safe state
    input  logic                                      tripped_i,
    input  logic                                      trip_new_i,
    input  logic            [NumTripCauses-1:0]       trip_latched_i,
    // configuration banks: core, analog points, jobs
    input  logic            [NumCfgBanks-1:0][31:0]   crc_active_i,
    input  logic            [NumCfgBanks-1:0][31:0]   crc_pending_i,
    input  logic            [NumCfgBanks-1:0]         matched_i,
    output logic            [NumCfgBanks-1:0]         swap_allow_o,
    output logic            [NumCfgBanks-1:0]         swap_reject_o,
    // scheduler jobs reported as not run while STANDBY
    input  logic                                      skip_pulse_i,
    input  logic                                      skip_loopback_i,
    // role
    output pair_role_e                                role_o,
    output logic            [PairEpochWidth-1:0]      epoch_o,
    output logic                                      side_o,
    output pair_role_e                                out_role_o,
    output logic                                      standby_o,
    output logic                                      leave_primary_o,
    output logic                                      isolate_resync_o,
    output logic                                      trip_primary_o,
    output logic                                      trip_pair_o,
    // register window and records
    input  win_req_t                                  win_req_i,
    output win_rsp_t                                  win_rsp_o,
    output logic                                      event_valid_o,
    output event_req_t                                event_o,
    output logic                                      irq_o
);

  localparam int unsigned BodyWords = PairTelegramWords - SafetyMinWords;
  localparam int unsigned BeatWidth = $clog2(PairTelegramWords);

  // body word indexes, telegram word 3 is index 0
  localparam int unsigned BodyCycle = 0;
  localparam int unsigned BodySince = 1;

  // The committed values show on the clock after the boundary, which is where the link restarts
  // and the status telegram is built.

  logic boundary_q;
  logic tripped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= 1'b0;
      tripped_q  <= 1'b0;
    end else begin
      boundary_q <= cfg_boundary_i;
      tripped_q  <= tripped_i;
    end
  end

  // telegram builds

  logic       decision_build;
  logic       trip_build;
  logic       status_build;
  logic       release_build;
  logic       build;
  pair_type_e build_type;

  // role

  pair_role_e                role;
  pair_role_e                role_next;
  logic [PairEpochWidth-1:0] epoch;
  logic [PairEpochWidth-1:0] epoch_next;
  logic                      side;
  logic                      released;
  logic                      released_next;
  logic                      settling;
  logic                      role_change;
  logic                      keep;
  logic                      other_tripped;
  logic [PairWdogWidth-1:0]  wdog_count;
  logic                      wdog_expired;
  logic                      running;
  logic                      announce;
  logic [31:0]               announce_h;
  logic [31:0]               handover_h;
  logic                      ack;
  logic                      refused;
  logic [31:0]               status_h;
  logic                      command_refused;
  logic                      release_refused;
  logic                      partner_ready;
  logic [31:0]               partner_word;
  logic [31:0]               release_h;
  logic                      release_trip;
  logic                      role_event;
  logic [3:0]                role_reason;
  logic                      refuse_event;
  logic [3:0]                refuse_reason;
  logic                      cancel_event;
  logic [3:0]                cancel_reason;
  logic                      trip_event;
  logic [3:0]                trip_reason;
  logic                      settled;
  logic                      release_count;
  logic                      claim_count;
  logic                      command;

  // tracking

  logic                      ready;
  logic                      locked;
  logic                      cfg_equal;
  logic [7:0]                matched_count;
  logic                      match;
  logic                      match_ready;
  logic                      match_announce;
  logic [31:0]               match_h;
  logic signed [31:0]        tick_error;
  logic signed [31:0]        tick_corr;
  logic [15:0]               commit_status;
  logic                      ready_event;
  logic [3:0]                ready_reason;
  logic                      matched_step;
  logic                      unmatched;
  logic                      alone;

  // safety layer of the pair link

  logic [31:0]                       tx_id;
  logic [31:0]                       rx_id;
  peer_state_e                       link_state;
  peer_state_e                       link_state_next;
  logic                              enable_event;
  logic                              disable_event;
  logic                              startup_entry;
  logic                              relink;
  logic                              take_valid;
  logic                              take_invalid;
  logic                              take_acting;
  logic                              take_gap;
  logic                              take_error;
  peer_reason_e                      check_reason;
  peer_reason_e                      fault_reason;
  peer_reason_e                      last_reason;
  logic                              expiry;
  logic [31:0]                       rx_seq;
  logic [31:0]                       echo;
  logic [7:0]                        run;
  logic                              link_refused;
  logic                              mark_valid;
  logic [31:0]                       mark_seq;
  logic [PairWdogWidth-1:0]          rt_count;
  logic                              rx_done;
  peer_reason_e                      rx_reason;
  logic [SafetyTypeWidth-1:0]        rx_type;
  logic [PairTelegramWords-2:0][31:0] rx_words;
  logic                              tx_load;
  logic [31:0]                       tx_load_seq;
  logic [31:0]                       tx_seq;
  logic [31:0]                       tx_count;
  logic [31:0]                       tx_replaced;
  logic                              link_ok;

  // side A sends under PAIR_ID and side B under PAIR_ID XOR 1
  assign tx_id   = cfg_i.id ^ 32'(side);
  assign rx_id   = cfg_i.id ^ 32'(!side);
  assign link_ok = link_state == PEER_OK;

  ery_safety_rx #(
      .NumTypes (PairTypes),
      .MaxWords (PairTelegramWords),
      .TypeCodes(PairTypeCodes),
      .TypeWords(PairTypeWords)
  ) u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .s_tvalid_i(s_tvalid_i),
      .s_tready_o(s_tready_o),
      .s_tdata_i (s_tdata_i),
      .s_tlast_i (s_tlast_i),
      .enable_i  (cfg_i.enable),
      .rx_id_i   (rx_id),
      .relink_i  (relink),
      .done_o    (rx_done),
      .reason_o  (rx_reason),
      .type_o    (rx_type),
      .words_o   (rx_words)
  );

  logic         [31:0] rx_header;
  logic         [31:0] rx_echo;
  pair_type_e          act_type;
  logic [PairEpochWidth-1:0] act_epoch;
  logic                act_tripped;

  assign rx_header   = rx_words[0];
  assign rx_echo     = rx_words[2];
  assign act_type    = pair_type_e'(rx_type);
  assign act_epoch   = rx_header[23:8];
  assign act_tripped = rx_header[4];

  logic unused_header;
  assign unused_header = ^{rx_header[31:24], rx_header[7:5], rx_header[3:0]};

  ery_safety_state #(
      .WdogWidth(PairWdogWidth),
      .Tolerant (1'b1)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (cfg_i.enable),
      .tx_id_i        (tx_id),
      .rx_id_i        (rx_id),
      .auto_restart_i (1'b1),
      .restart_point_i(boundary_q),
      .restart_i      (1'b0),
      .startup_count_i(cfg_i.startup_count),
      .wdog_i         (cfg_i.wdog),
      .us_tick_i      (us_tick_i),
      .rx_done_i      (rx_done),
      .rx_reason_i    (rx_reason),
      .rx_seq_i       (rx_words[1]),
      .rx_echo_i      (rx_echo),
      .rx_epoch_i     ('0),
      .tx_load_i      (tx_load),
      .tx_load_seq_i  (tx_load_seq),
      .mirror_load_i  (1'b0),
      .mirror_i       ('0),
      .state_o        (link_state),
      .state_next_o   (link_state_next),
      .enable_event_o (enable_event),
      .disable_event_o(disable_event),
      .startup_entry_o(startup_entry),
      .relink_o       (relink),
      .take_valid_o   (take_valid),
      .take_invalid_o (take_invalid),
      .take_acting_o  (take_acting),
      .gap_o          (take_gap),
      .reason_o       (check_reason),
      .expiry_o       (expiry),
      .fault_reason_o (fault_reason),
      .seq_o          (rx_seq),
      .echo_o         (echo),
      .run_o          (run),
      .refused_o      (link_refused),
      .last_reason_o  (last_reason),
      .mark_valid_o   (mark_valid),
      .mark_seq_o     (mark_seq),
      .wdog_count_o   (rt_count)
  );

  logic unused_link;
  assign unused_link = ^{startup_entry, link_refused};

  // an invalid telegram and a gap are counted alike, and both clear readiness
  assign take_error = take_invalid || take_gap;

  // clocks from the latest tick to the first beat of the telegram being received

  // The receiver discards every beat up to the first tlast after reset and frames its telegrams
  // by tlast alone, so its header beats are exactly the beats that follow a tlast.
  logic        rx_first_q;
  logic [31:0] since_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_first_q   <= 1'b0;
      since_beat_q <= '0;
    end else if (s_tvalid_i && s_tready_o) begin
      rx_first_q <= s_tlast_i;
      if (rx_first_q) begin
        since_beat_q <= since_tick_i;
      end
    end
  end

  ery_pair_role u_role (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .side_i           (side_i),
      .enable_i         (cfg_i.enable),
      .wdog_i           (cfg_i.wdog),
      .us_tick_i        (us_tick_i),
      .tick_i           (tick_i),
      .cycle_i          (cycle_i),
      .eval_start_i     (eval_start_i),
      .eval_cycle_i     (eval_cycle_i),
      .vote_start_i     (vote_start_i),
      .link_ok_i        (link_ok),
      .act_i            (take_acting),
      .act_type_i       (act_type),
      .act_epoch_i      (act_epoch),
      .act_tripped_i    (act_tripped),
      .act_cycle_i      (rx_words[3]),
      .act_word4_i      (rx_words[4]),
      .act_word5_i      (rx_words[5]),
      .ready_i          (ready),
      .match_i          (match),
      .match_ready_i    (match_ready),
      .match_announce_i (match_announce),
      .match_h_i        (match_h),
      .decision_build_i (decision_build),
      .tripped_i        (tripped_i),
      .trip_new_i       (trip_new_i),
      .readback_good_i  (readback_good_i || readback_checked_i),
      .readback_cycle_i (readback_cycle_i),
      .readback_fault_i (readback_fault_i),
      .command_i        (command),
      .role_o           (role),
      .role_next_o      (role_next),
      .epoch_o          (epoch),
      .epoch_next_o     (epoch_next),
      .side_o           (side),
      .released_o       (released),
      .released_next_o  (released_next),
      .settling_o       (settling),
      .role_change_o    (role_change),
      .keep_o           (keep),
      .leave_primary_o  (leave_primary_o),
      .isolate_resync_o (isolate_resync_o),
      .trip_primary_o   (trip_primary_o),
      .trip_pair_o      (trip_pair_o),
      .other_tripped_o  (other_tripped),
      .wdog_count_o     (wdog_count),
      .wdog_expired_o   (wdog_expired),
      .running_o        (running),
      .announce_o       (announce),
      .announce_h_o     (announce_h),
      .handover_h_o     (handover_h),
      .ack_o            (ack),
      .refused_o        (refused),
      .status_h_o       (status_h),
      .command_refused_o(command_refused),
      .release_refused_o(release_refused),
      .partner_ready_o  (partner_ready),
      .partner_word_o   (partner_word),
      .release_build_o  (release_build),
      .release_h_o      (release_h),
      .release_trip_o   (release_trip),
      .role_event_o     (role_event),
      .role_reason_o    (role_reason),
      .refuse_event_o   (refuse_event),
      .refuse_reason_o  (refuse_reason),
      .cancel_event_o   (cancel_event),
      .cancel_reason_o  (cancel_reason),
      .trip_event_o     (trip_event),
      .trip_reason_o    (trip_reason),
      .settled_o        (settled),
      .release_count_o  (release_count),
      .claim_count_o    (claim_count)
  );

  // Icarus 13 takes a package name in a port expression for an implicit net
  logic paired;
  logic is_standby;
  logic is_primary;
  logic valid_decision;

  assign paired         = cfg_i.enable && role != ROLE_ALONE;
  assign is_standby     = role == ROLE_STANDBY;
  assign is_primary     = role == ROLE_PRIMARY;
  assign valid_decision = take_valid && act_type == PT_DECISION;

  ery_pair_track u_track (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .period_i            (period_i),
      .cfg_boundary_i      (cfg_boundary_i),
      .enabled_i           (paired),
      .standby_i           (is_standby),
      .primary_i           (is_primary),
      .role_change_i       (role_change),
      .link_ok_i           (link_ok),
      .keep_i              (keep),
      .words_i             (rx_words),
      .since_beat_i        (since_beat_q),
      .since_tick_i        (since_tick_i),
      .invalid_i           (take_error),
      .tick_i              (tick_i),
      .cycle_i             (cycle_i),
      .eval_start_i        (eval_start_i),
      .eval_cycle_i        (eval_cycle_i),
      .vote_ready_i        (vote_ready_i),
      .vote_start_i        (vote_start_i),
      .vote_wait_o         (vote_wait_o),
      .vote_go_o           (vote_go_o),
      .tick_adjust_valid_o (tick_adjust_valid_o),
      .tick_adjust_o       (tick_adjust_o),
      .cycle_load_valid_o  (cycle_load_valid_o),
      .cycle_load_o        (cycle_load_o),
      .health_i            (health_i),
      .analog_trip_i       (analog_trip_i),
      .payload_crc_i       (payload_crc_i),
      .tripped_i           (tripped_i),
      .trip_new_i          (trip_new_i),
      .health_load_o       (health_load_o),
      .health_load_result_o(health_load_result_o),
      .analog_load_o       (analog_load_o),
      .analog_trip_o       (analog_trip_o),
      .primary_valid_o     (primary_valid_o),
      .primary_group_trip_o(primary_group_trip_o),
      .primary_applied_o   (primary_applied_o),
      .primary_pulse_o     (primary_pulse_o),
      .peer_mirror_load_o  (peer_mirror_load_o),
      .peer_mirror_o       (peer_mirror_o),
      .crc_active_i        (crc_active_i),
      .crc_pending_i       (crc_pending_i),
      .matched_i           (matched_i),
      .swap_allow_o        (swap_allow_o),
      .swap_reject_o       (swap_reject_o),
      .commit_status_o     (commit_status),
      .ready_o             (ready),
      .locked_o            (locked),
      .cfg_equal_o         (cfg_equal),
      .matched_count_o     (matched_count),
      .match_o             (match),
      .match_ready_o       (match_ready),
      .match_announce_o    (match_announce),
      .match_h_o           (match_h),
      .tick_error_o        (tick_error),
      .tick_corr_o         (tick_corr),
      .ready_event_o       (ready_event),
      .ready_reason_o      (ready_reason),
      .matched_count_step_o(matched_step),
      .unmatched_o         (unmatched),
      .alone_o             (alone)
  );

  // one build per clock; a decision shows a trip of the same clock in its header

  assign decision_build = cfg_i.enable && vote_start_i && role_next == ROLE_PRIMARY;
  assign trip_build     = cfg_i.enable && tripped_i && !tripped_q && role_next == ROLE_PRIMARY &&
      !decision_build && !release_build;
  assign status_build   = cfg_i.enable && boundary_q && role_next == ROLE_STANDBY &&
      !released_next && !release_build;
  assign build          = decision_build || trip_build || status_build || release_build;

  always_comb begin
    if (decision_build) begin
      build_type = PT_DECISION;
    end else if (trip_build) begin
      build_type = PT_TRIP;
    end else if (release_build) begin
      build_type = PT_RELEASE;
    end else begin
      build_type = PT_STATUS;
    end
  end

  logic [23:0] built_header;

  always_comb begin
    built_header        = '0;
    built_header[23:8]  = epoch_next;
    built_header[7:6]   = role_next;
    built_header[5]     = side;
    built_header[4]     = tripped_i;
    built_header[3:2]   = link_state_next;
  end

  // body of the telegram built on this clock

  chan_state_e [NumChan-1:0]       own_state;
  logic [NumChan-1:0][4:0]         own_probation;
  logic [NumChan-1:0][7:0]         own_persist;
  logic [PeerCrossWords-1:0][31:0] own_held;

  assign own_state     = health_i.health.state;
  assign own_probation = health_i.probation;
  assign own_persist   = health_i.persist;
  assign own_held      = peer_mirror_i.held;

  logic [BodyWords-1:0][31:0] body;

  always_comb begin
    body = '0;
    case (build_type)
      PT_DECISION: begin
        body[BodyCycle]  = eval_cycle_i;
        body[2][0]       = announce;
        body[3]          = announce ? announce_h : '0;
        for (int b = 0; b < NumCfgBanks; b++) begin
          body[4+b] = matched_i[b] ? crc_pending_i[b] : crc_active_i[b];
        end
        for (int c = 0; c < NumChan; c++) begin
          body[7][4*c+:3] = own_state[c];
          body[8][5*c+:5] = own_probation[c];
          body[9][8*c+:8] = own_persist[c];
        end
        body[7][19:16] = health_i.health.voting;
        body[7][22:20] = health_i.health.mode;
        body[7][24]    = health_i.health.startup;
        body[7][25]    = health_i.health.trip_no_voter;
        body[7][26]    = health_i.health.trip_degraded;
        body[7][27]    = health_i.health.trip_hash_split;
        body[10]       = health_i.remaining;
        for (int w = 0; w < NumAnalog / 32; w++) begin
          body[11+w] = analog_trip_i[32*w+:32];
        end
        body[19] = 32'(analog_group_trip_i);
        body[20] = peer_applied_i[0];
        body[21] = peer_applied_i[1];
        body[22] = payload_crc_i;
        body[23][GroupWidth-1:0] = pulse_i.group;
        body[23][31]             = pulse_i.valid;
        body[24]                 = pulse_i.mask;
        body[25][1:0]            = peer_mirror_i.state;
        body[25][2]              = peer_mirror_i.marked;
        body[25][4+:PeerWdogWidth] = peer_mirror_i.rt_count;
        body[26] = peer_mirror_i.next_seq;
        body[27] = peer_mirror_i.mark_seq;
        body[28] = own_held[0];
        body[29] = own_held[1];
      end
      PT_TRIP: begin
        body[BodyCycle] = cycle_i;
        body[1]         = 32'(trip_latched_i);
      end
      PT_STATUS: begin
        body[BodyCycle]  = eval_cycle_i;
        body[1][0]       = ready;
        body[1][1]       = locked;
        body[1][2]       = cfg_equal;
        body[1][3]       = ack;
        body[1][4]       = refused;
        body[1][15:8]    = matched_count;
        body[2]          = status_h;
        for (int b = 0; b < NumCfgBanks; b++) begin
          body[3+b] = crc_active_i[b];
        end
        body[6] = tick_error;
      end
      default: begin
        body[BodyCycle] = release_h;
        body[1][0]      = release_trip;
      end
    endcase
  end

  // Each transmitter slot holds the body of its telegram from the build until it has been
  // sent. Word 4 of a decision telegram is only known at its first beat, so the slot keeps
  // the tick offset of the build and the word is formed when the telegram starts.

  logic                            build_slot;
  logic                            body_slot;
  logic [BeatWidth-1:0]            body_index;
  logic [31:0]                     body_word;
  logic [1:0][BodyWords-1:0][31:0] slot_q;
  logic [1:0]                      slot_decision_q;
  logic [1:0][31:0]                slot_base_q;
  logic [31:0]                     now_q;
  logic                            tx_first_q;
  logic [31:0]                     since_send_q;
  logic [BodyWords-1:0][31:0]      read_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q          <= '0;
      slot_decision_q <= '0;
      slot_base_q     <= '0;
      now_q           <= '0;
      tx_first_q      <= 1'b1;
      since_send_q    <= '0;
    end else begin
      now_q <= now_q + 32'd1;
      if (build) begin
        slot_q[build_slot]          <= body;
        slot_decision_q[build_slot] <= build_type == PT_DECISION;
        slot_base_q[build_slot]     <= since_tick_i - now_q;
      end
      if (m_tvalid_o && m_tready_i) begin
        tx_first_q <= m_tlast_o;
        if (tx_first_q) begin
          since_send_q <= slot_base_q[!build_slot] + now_q;
        end
      end
    end
  end

  assign read_slot = slot_q[body_slot];

  always_comb begin
    body_word = '0;
    for (int k = 0; k < BodyWords; k++) begin
      if (body_index == BeatWidth'(k)) body_word = read_slot[k];
    end
    if (slot_decision_q[body_slot] && body_index == BeatWidth'(BodySince)) begin
      body_word = since_send_q;
    end
  end

  ery_safety_tx #(
      .NumTypes (PairTypes),
      .MaxWords (PairTelegramWords),
      .TypeCodes(PairTypeCodes),
      .TypeWords(PairTypeWords)
  ) u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_tvalid_o     (m_tvalid_o),
      .m_tready_i     (m_tready_i),
      .m_tdata_o      (m_tdata_o),
      .m_tlast_o      (m_tlast_o),
      .tx_id_i        (tx_id),
      .enable_event_i (enable_event),
      .disable_event_i(disable_event),
      .build_i        (build),
      .build_type_i   (build_type),
      .header_i       (built_header),
      .echo_i         (echo),
      .build_slot_o   (build_slot),
      .body_slot_o    (body_slot),
      .body_index_o   (body_index),
      .body_word_i    (body_word),
      .mirror_load_i  (1'b0),
      .mirror_i       ('0),
      .load_o         (tx_load),
      .load_seq_o     (tx_load_seq),
      .next_seq_o     (tx_seq),
      .sent_o         (tx_count),
      .replaced_o     (tx_replaced)
  );

  // register window and records

  ery_pair_regs u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .win_req_i             (win_req_i),
      .win_rsp_o             (win_rsp_o),
      .command_o             (command),
      .role_i                (role),
      .epoch_i               (epoch),
      .side_i                (side),
      .released_i            (released),
      .settling_i            (settling),
      .running_i             (running),
      .ack_i                 (ack),
      .command_refused_i     (command_refused),
      .release_refused_i     (release_refused),
      .other_tripped_i       (other_tripped),
      .wdog_expired_i        (wdog_expired),
      .wdog_count_i          (wdog_count),
      .partner_ready_i       (partner_ready),
      .partner_word_i        (partner_word),
      .handover_h_i          (handover_h),
      .ready_i               (ready),
      .locked_i              (locked),
      .cfg_equal_i           (cfg_equal),
      .matched_count_i       (matched_count),
      .tick_error_i          (tick_error),
      .tick_corr_i           (tick_corr),
      .commit_status_i       (commit_status),
      .link_state_i          (link_state),
      .link_state_next_i     (link_state_next),
      .take_valid_i          (take_valid),
      .take_invalid_i        (take_error),
      .check_reason_i        (check_reason),
      .expiry_i              (expiry),
      .fault_reason_i        (fault_reason),
      .last_reason_i         (last_reason),
      .run_i                 (run),
      .mark_valid_i          (mark_valid),
      .mark_seq_i            (mark_seq),
      .rt_count_i            (rt_count),
      .rx_seq_i              (rx_seq),
      .tx_seq_i              (tx_seq),
      .tx_count_i            (tx_count),
      .tx_replaced_i         (tx_replaced),
      .valid_decision_i      (valid_decision),
      .valid_decision_cycle_i(rx_words[3]),
      .act_i                 (take_acting),
      .act_epoch_i           (act_epoch),
      .role_event_i          (role_event),
      .role_reason_i         (role_reason),
      .ready_event_i         (ready_event),
      .ready_reason_i        (ready_reason),
      .refuse_event_i        (refuse_event),
      .refuse_reason_i       (refuse_reason),
      .cancel_event_i        (cancel_event),
      .cancel_reason_i       (cancel_reason),
      .trip_event_i          (trip_event),
      .trip_reason_i         (trip_reason),
      .settled_i             (settled),
      .release_count_i       (release_count),
      .claim_count_i         (claim_count),
      .matched_i             (matched_step),
      .unmatched_i           (unmatched),
      .alone_i               (alone),
      .skip_pulse_i          (skip_pulse_i),
      .skip_loopback_i       (skip_loopback_i),
      .event_valid_o         (event_valid_o),
      .event_o               (event_o),
      .irq_o                 (irq_o)
  );

  // header fields of frames and telegrams

  assign role_o     = role;
  assign epoch_o    = epoch;
  assign side_o     = side;
  assign out_role_o = pair_role_e'((role == ROLE_PRIMARY && settling) ? ROLE_STANDBY : role);
  assign standby_o  = role == ROLE_STANDBY;

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {s_tvalid_i, m_tready_i, cfg_boundary_i, us_tick_i, tick_i,
                                    eval_start_i, vote_ready_i, vote_start_i, win_req_i.valid},
                    clk_i, rst_ni)
  `ERY_ASSERT(AloneWhenDisabled_A, !cfg_i.enable && !$past(cfg_i.enable) |->
                                   role_o == ROLE_ALONE && epoch_o == '0 && !vote_wait_o &&
                                   !tick_adjust_valid_o && !cycle_load_valid_o &&
                                   !health_load_o && !analog_load_o && !primary_valid_o &&
                                   !standby_o && !trip_primary_o && !trip_pair_o &&
                                   swap_allow_o == matched_i, clk_i, rst_ni)
  `ERY_ASSERT(NoSendWhenDisabled_A, !cfg_i.enable && !$past(cfg_i.enable) && !m_tvalid_o |=>
                                    !m_tvalid_o, clk_i, rst_ni)
  `ERY_ASSERT(OneBuild_A, $onehot0({decision_build, trip_build, status_build, release_build}),
              clk_i, rst_ni)
  `ERY_ASSERT(OutRoleSettling_A, out_role_o == ROLE_PRIMARY |-> role_o == ROLE_PRIMARY &&
                                 !settling, clk_i, rst_ni)
  `ERY_ASSERT(VoteWaitStandby_A, vote_wait_o == standby_o, clk_i, rst_ni)
  `ERY_COVER(DecisionBuilt_C, decision_build, clk_i, rst_ni)
  `ERY_COVER(StatusBuilt_C, status_build, clk_i, rst_ni)
  `ERY_COVER(ReleaseBuilt_C, release_build, clk_i, rst_ni)

endmodule
