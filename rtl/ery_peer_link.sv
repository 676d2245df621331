`include "ery_assert.svh"

module ery_peer_link
  import ery_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            s_tvalid_i,
    output logic                            s_tready_o,
    input  logic [WordWidth-1:0]            s_tdata_i,
    input  logic                            s_tlast_i,
    output logic                            m_tvalid_o,
    input  logic                            m_tready_i,
    output logic [WordWidth-1:0]            m_tdata_o,
    output logic                            m_tlast_o,
    input  peer_cfg_t                       cfg_i,
    input  logic                            cfg_boundary_i,
    input  logic                            us_tick_i,
    input  logic                            vote_start_i,
    input  logic [GroupWidth-1:0]           vote_group_i,
    output logic [WordWidth-1:0]            vote_peer_trip_o,
    input  logic                            local_valid_i,
    input  vote_out_t                       local_i,
    input  logic                            tripped_i,
    input  sys_mode_e                       mode_i,
    input  win_req_t                        win_req_i,
    output win_rsp_t                        win_rsp_o,
    output logic                            trip_o,
    output logic                            event_valid_o,
    output event_req_t                      event_o,
    output logic                            state_change_o,
    input  pair_role_e                      role_i,
    input  logic [PairEpochWidth-1:0]       epoch_i,
    input  logic                            mirror_load_i,
    input  peer_mirror_t                    mirror_i,
    output peer_mirror_t                    mirror_o,
    input  logic                            applied_override_valid_i,
    input  logic [PeerCrossWords-1:0][31:0] applied_override_i,
    output logic [PeerCrossWords-1:0][31:0] applied_o
);

  // window registers
  localparam int unsigned RegStatus = 0;
  localparam int unsigned RegCmd = 1;
  localparam int unsigned RegRxSeq = 2;
  localparam int unsigned RegTxSeq = 3;
  localparam int unsigned RegMark = 4;
  localparam int unsigned RegWdogCount = 5;
  localparam int unsigned RegHeld = 6;
  localparam int unsigned RegApplied = 8;
  localparam int unsigned RegValid = 10;
  localparam int unsigned RegErrLen = 11;
  localparam int unsigned RegErrCheck = 12;
  localparam int unsigned RegErrSeq = 13;
  localparam int unsigned RegTxCount = 14;
  localparam int unsigned RegTxReplaced = 15;
  localparam int unsigned RegEpoch = 16;

  // the group's word before the peer AND
  logic [WordWidth-1:0] local_word;
  assign local_word = local_i.local_energize;

  logic unused_inputs;
  assign unused_inputs = ^{local_i.energize, local_i.last, win_req_i.port, win_req_i.wdata[31:1],
                           win_req_i.strb[3:1], epoch_i[PairEpochWidth-1:8]};

  // pairing role
  logic standby;
  assign standby = role_i == ROLE_STANDBY;

  function automatic logic [7:0] inc8(logic [7:0] value, logic step);
    return (step && value != '1) ? value + 8'd1 : value;
  endfunction

  function automatic logic [15:0] inc16(logic [15:0] value, logic step);
    return (step && value != '1) ? value + 16'd1 : value;
  endfunction

  function automatic logic [31:0] inc32(logic [31:0] value, logic step);
    return (step && value != '1) ? value + 32'd1 : value;
  endfunction

  // configuration boundary

  logic boundary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= 1'b0;
    end else begin
      boundary_q <= cfg_boundary_i;
    end
  end

  // safety layer

  peer_state_e                        state;
  peer_state_e                        state_next;
  logic                               enable_event;
  logic                               disable_event;
  logic                               startup_entry;
  logic                               relink;
  logic                               command;
  logic                               take_valid;
  logic                               take_invalid;
  logic                               take_acting;
  peer_reason_e                       check_reason;
  peer_reason_e                       fault_reason;
  peer_reason_e                       last_reason;
  logic                               expiry;
  logic [31:0]                        seq;
  logic [31:0]                        echo;
  logic [7:0]                         run;
  logic                               refused;
  logic                               mark_valid;
  logic [31:0]                        mark_seq;
  logic [PeerWdogWidth-1:0]           wdog_count;
  logic                               rx_done;
  peer_reason_e                       rx_reason;
  logic [SafetyTypeWidth-1:0]         rx_type;
  logic [PeerTelegramWords-2:0][31:0] rx_words;
  logic                               tx_load;
  logic [31:0]                        tx_load_seq;
  logic                               mirror_take;

  ery_safety_rx #(
      .NumTypes (PeerTypes),
      .MaxWords (PeerTelegramWords),
      .TypeCodes(PeerTypeCodes),
      .TypeWords(PeerTypeWords)
  ) u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .s_tvalid_i(s_tvalid_i),
      .s_tready_o(s_tready_o),
      .s_tdata_i (s_tdata_i),
      .s_tlast_i (s_tlast_i),
      .enable_i  (cfg_i.enable),
      .rx_id_i   (cfg_i.rx_id),
      .relink_i  (relink),
      .done_o    (rx_done),
      .reason_o  (rx_reason),
      .type_o    (rx_type),
      .words_o   (rx_words)
  );

  logic [31:0]                     rx_header;
  logic [31:0]                     rx_seq;
  logic [31:0]                     rx_echo;
  logic [PeerCrossWords-1:0][31:0] rx_cross;

  assign rx_header = rx_words[0];
  assign rx_seq    = rx_words[1];
  assign rx_echo   = rx_words[2];
  assign rx_cross  = {rx_words[4], rx_words[3]};

  logic unused_header;
  assign unused_header = ^{rx_header[31:24], rx_header[11:10], rx_header[7:0], rx_type,
                           take_acting};

  // The load is dropped on the clocks where the link state unit drops it, so the held words
  // and the sequence number never come from a load that the state did not take.
  assign mirror_take = mirror_load_i && state != PEER_DISABLED && !disable_event &&
      !startup_entry;

  logic unused_gap;

  ery_safety_state #(
      .WdogWidth(PeerWdogWidth)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (cfg_i.enable),
      .tx_id_i        (cfg_i.tx_id),
      .rx_id_i        (cfg_i.rx_id),
      .auto_restart_i (cfg_i.auto_restart),
      .restart_point_i(boundary_q),
      .restart_i      (command),
      .startup_count_i(cfg_i.startup_count),
      .wdog_i         (cfg_i.wdog),
      .us_tick_i      (us_tick_i),
      .rx_done_i      (rx_done),
      .rx_reason_i    (rx_reason),
      .rx_seq_i       (rx_seq),
      .rx_echo_i      (rx_echo),
      .rx_epoch_i     (rx_header[23:16]),
      .tx_load_i      (tx_load),
      .tx_load_seq_i  (tx_load_seq),
      .mirror_load_i  (mirror_take),
      .mirror_i       (mirror_i),
      .state_o        (state),
      .state_next_o   (state_next),
      .enable_event_o (enable_event),
      .disable_event_o(disable_event),
      .startup_entry_o(startup_entry),
      .relink_o       (relink),
      .take_valid_o   (take_valid),
      .take_invalid_o (take_invalid),
      .take_acting_o  (take_acting),
      .gap_o          (unused_gap),
      .reason_o       (check_reason),
      .expiry_o       (expiry),
      .fault_reason_o (fault_reason),
      .seq_o          (seq),
      .echo_o         (echo),
      .run_o          (run),
      .refused_o      (refused),
      .last_reason_o  (last_reason),
      .mark_valid_o   (mark_valid),
      .mark_seq_o     (mark_seq),
      .wdog_count_o   (wdog_count)
  );

  // flags of the newest valid telegram

  logic [5:0] rx_flags_q;
  logic [7:0] rx_epoch_q;
  logic [7:0] epoch_step;
  logic       epoch_higher;
  logic       epoch_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_flags_q <= '0;
      rx_epoch_q <= '0;
    end else if (enable_event) begin
      rx_flags_q <= '0;
      rx_epoch_q <= '0;
    end else if (take_valid) begin
      rx_flags_q <= {rx_header[9:8], rx_header[14:12], rx_header[15]};
      rx_epoch_q <= rx_header[23:16];
    end
  end

  // A telegram that the state unit neither takes nor refuses was dropped for its epoch.
  assign epoch_step = rx_header[23:16] - rx_epoch_q;
  assign epoch_higher = epoch_step != '0 && !epoch_step[7];
  assign epoch_drop = rx_done && !relink && state != PEER_DISABLED && !take_valid && !take_invalid;

  // held and applied words

  logic [PeerCrossWords-1:0][31:0]           held_q;
  logic [PeerCrossWords-1:0][31:0]           held_next;
  logic [PeerCrossWords-1:0][31:0]           newest_q;
  logic [PeerCrossWords-1:0][31:0]           applied_q;
  logic [PeerCrossWords-1:0][31:0]           applied_next;
  logic [PeerCrossWords-1:0]                 effect_q;
  logic [PeerCrossWords-1:0][GroupWidth-1:0] target_q;
  logic                                      take_held;
  logic                                      sample;
  logic [PeerCrossWords-1:0]                 effect_next;

  assign take_held = take_valid && (state == PEER_STARTUP || state == PEER_OK);

  // A vote pass that starts on the primary's words follows a load of the held words, so it
  // neither samples nor restarts them.
  assign sample = vote_start_i && !applied_override_valid_i;

  logic [PeerCrossWords-1:0]                 map_action;
  logic [PeerCrossWords-1:0][GroupWidth-1:0] map_group;

  for (genvar k = 0; k < PeerCrossWords; k++) begin : g_map
    assign effect_next[k] = state != PEER_DISABLED && cfg_i.map[k].enable;
    assign map_action[k]  = cfg_i.map[k].action;
    assign map_group[k]   = cfg_i.map[k].group;
  end

  always_comb begin
    for (int k = 0; k < PeerCrossWords; k++) begin
      if (startup_entry) begin
        held_next[k] = '1;
      end else if (mirror_take) begin
        held_next[k] = mirror_i.held[k];
      end else begin
        held_next[k] = (sample ? newest_q[k] : held_q[k]) & (take_held ? rx_cross[k] : '1);
      end

      if (applied_override_valid_i) begin
        applied_next[k] = applied_override_i[k];
      end else if (!effect_next[k]) begin
        applied_next[k] = '1;
      end else if (state == PEER_OK) begin
        applied_next[k] = held_q[k];
      end else begin
        applied_next[k] = map_action[k] ? '0 : '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '1;
      newest_q  <= '1;
      applied_q <= '1;
      effect_q  <= '0;
      target_q  <= '0;
    end else begin
      held_q <= held_next;
      for (int k = 0; k < PeerCrossWords; k++) begin
        if (startup_entry) begin
          newest_q[k] <= '1;
        end else if (take_held) begin
          newest_q[k] <= rx_cross[k];
        end
      end
      if (vote_start_i) begin
        effect_q  <= effect_next;
        target_q  <= map_group;
        applied_q <= applied_next;
      end
    end
  end

  assign applied_o = vote_start_i ? applied_next : applied_q;

  always_comb begin
    vote_peer_trip_o = '0;
    for (int k = 0; k < PeerCrossWords; k++) begin
      if (effect_q[k] && target_q[k] == vote_group_i) begin
        vote_peer_trip_o = vote_peer_trip_o | ~applied_q[k];
      end
    end
  end

  assign trip_o = cfg_i.trip_on_loss && !standby && (state == PEER_STARTUP || state == PEER_FAILED);

  // transmit

  localparam int unsigned BodyIndexWidth = $clog2(PeerTelegramWords);

  logic [PeerCrossWords-1:0][31:0]      local_q;
  logic                                 build;
  logic                                 tx_discard;
  logic [23:0]                          built_header;
  logic [31:0]                          tx_seq;
  logic [31:0]                          tx_count;
  logic [31:0]                          tx_replaced;
  logic                                 build_slot;
  logic                                 body_slot;
  logic [BodyIndexWidth-1:0]            body_index;
  logic [31:0]                          body_word;
  logic [1:0][PeerCrossWords-1:0][31:0] body_q;

  for (genvar k = 0; k < PeerCrossWords; k++) begin : g_local
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        local_q[k] <= '0;
      end else if (local_valid_i && local_i.group == cfg_i.tx_group[k]) begin
        local_q[k] <= local_word;
      end
    end
  end

  // A STANDBY builds nothing and drops a telegram that waits, but one in flight goes out whole.
  assign build      = boundary_q && cfg_i.enable && !standby;
  assign tx_discard = disable_event || standby;

  // body of each transmit slot, written when a telegram is built into it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_q <= '0;
    end else if (build) begin
      body_q[build_slot] <= tripped_i ? '0 : local_q;
    end
  end

  always_comb begin
    body_word = '0;
    for (int k = 0; k < PeerCrossWords; k++) begin
      if (body_index == BodyIndexWidth'(k)) body_word = body_q[body_slot][k];
    end
  end

  always_comb begin
    built_header        = '0;
    built_header[15]    = tripped_i;
    built_header[14:12] = mode_i;
    built_header[23:16] = epoch_i[7:0];
    built_header[9:8]   = state_next;
  end

  ery_safety_tx #(
      .NumTypes (PeerTypes),
      .MaxWords (PeerTelegramWords),
      .TypeCodes(PeerTypeCodes),
      .TypeWords(PeerTypeWords)
  ) u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_tvalid_o     (m_tvalid_o),
      .m_tready_i     (m_tready_i),
      .m_tdata_o      (m_tdata_o),
      .m_tlast_o      (m_tlast_o),
      .tx_id_i        (cfg_i.tx_id),
      .enable_event_i (enable_event),
      .disable_event_i(tx_discard),
      .build_i        (build),
      .build_type_i   ('0),
      .header_i       (built_header),
      .echo_i         (echo),
      .build_slot_o   (build_slot),
      .body_slot_o    (body_slot),
      .body_index_o   (body_index),
      .body_word_i    (body_word),
      .mirror_load_i  (mirror_take),
      .mirror_i       (mirror_i),
      .load_o         (tx_load),
      .load_seq_o     (tx_load_seq),
      .next_seq_o     (tx_seq),
      .sent_o         (tx_count),
      .replaced_o     (tx_replaced)
  );

  // state for the decision telegram, the held words as this clock leaves them
  assign mirror_o.held     = held_next;
  assign mirror_o.mark_seq = mark_seq;
  assign mirror_o.next_seq = tx_seq;
  assign mirror_o.rt_count = wdog_count;
  assign mirror_o.marked   = mark_valid;
  assign mirror_o.state    = state;

  // counters

  logic [31:0] valid_count_q;
  logic [15:0] short_count_q;
  logic [15:0] long_count_q;
  logic [15:0] crc_count_q;
  logic [15:0] type_count_q;
  logic [15:0] seq_count_q;
  logic [15:0] expiry_count_q;
  logic [15:0] invalid_since_q;
  logic [15:0] invalid_since;
  logic [7:0]  relearn_count_q;
  logic [15:0] stale_count_q;

  assign invalid_since = inc16(invalid_since_q, take_invalid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_count_q   <= '0;
      short_count_q   <= '0;
      long_count_q    <= '0;
      crc_count_q     <= '0;
      type_count_q    <= '0;
      seq_count_q     <= '0;
      expiry_count_q  <= '0;
      invalid_since_q <= '0;
      relearn_count_q <= '0;
      stale_count_q   <= '0;
    end else begin
      valid_count_q   <= inc32(valid_count_q, take_valid);
      short_count_q   <= inc16(short_count_q, take_invalid && check_reason == PR_SHORT);
      long_count_q    <= inc16(long_count_q, take_invalid && check_reason == PR_LONG);
      crc_count_q     <= inc16(crc_count_q, take_invalid && check_reason == PR_CRC);
      type_count_q    <= inc16(type_count_q, take_invalid && check_reason == PR_TYPE);
      seq_count_q     <= inc16(seq_count_q, take_invalid && check_reason == PR_SEQUENCE);
      expiry_count_q  <= inc16(expiry_count_q, expiry);
      invalid_since_q <= state_next != state ? '0 : invalid_since;
      relearn_count_q <= inc8(relearn_count_q, take_valid && epoch_higher);
      stale_count_q   <= inc16(stale_count_q, epoch_drop);
    end
  end

  // state change record

  logic       event_valid_q;
  logic [31:0] event_data_q;
  logic [2:0] change_reason;

  assign change_reason = (state_next == PEER_FAILED && state != PEER_FAILED) ? fault_reason : PR_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_data_q  <= '0;
    end else begin
      event_valid_q <= state_next != state;
      if (state_next != state) begin
        event_data_q <= {invalid_since, 8'd0, state_next, state, 1'b0, change_reason};
      end
    end
  end

  assign event_valid_o  = event_valid_q;
  assign event_o.etype  = EV_PEER;
  assign event_o.aux    = '0;
  assign event_o.data   = event_data_q;
  assign state_change_o = event_valid_q;

  // window

  logic [5:0]  index;
  logic        mapped;
  logic        access_err;
  logic [31:0] reg_rdata;

  assign index      = win_req_i.index;
  assign mapped     = 32'(index) <= RegEpoch;
  assign access_err = !mapped || (win_req_i.write && 32'(index) != RegCmd) ||
      (win_req_i.write && !win_req_i.safety_ok);
  assign command    = win_req_i.valid && win_req_i.write && !access_err &&
      win_req_i.strb[0] && win_req_i.wdata[0];

  always_comb begin
    case (32'(index))
      RegStatus: begin
        reg_rdata        = '0;
        reg_rdata[1:0]   = state;
        reg_rdata[4:2]   = last_reason;
        reg_rdata[6]     = refused;
        reg_rdata[12:7]  = rx_flags_q;
        reg_rdata[23:16] = run;
        reg_rdata[24]    = mark_valid;
      end
      RegRxSeq:         reg_rdata = seq;
      RegTxSeq:         reg_rdata = tx_seq;
      RegMark:          reg_rdata = mark_seq;
      RegWdogCount:     reg_rdata = 32'(wdog_count);
      RegHeld:          reg_rdata = held_q[0];
      RegHeld + 1:      reg_rdata = held_q[1];
      RegApplied:       reg_rdata = applied_q[0];
      RegApplied + 1:   reg_rdata = applied_q[1];
      RegValid:         reg_rdata = valid_count_q;
      RegErrLen:        reg_rdata = {long_count_q, short_count_q};
      RegErrCheck:      reg_rdata = {type_count_q, crc_count_q};
      RegErrSeq:        reg_rdata = {expiry_count_q, seq_count_q};
      RegTxCount:       reg_rdata = tx_count;
      RegTxReplaced:    reg_rdata = tx_replaced;
      RegEpoch:         reg_rdata = {stale_count_q, relearn_count_q, rx_epoch_q};
      default:          reg_rdata = '0;
    endcase
  end

  assign win_rsp_o.ready = win_req_i.valid;
  assign win_rsp_o.rdata = (access_err || win_req_i.write) ? '0 : reg_rdata;
  assign win_rsp_o.err   = access_err;

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {s_tvalid_i, m_tready_i, cfg_boundary_i, us_tick_i,
                                    vote_start_i, local_valid_i, win_req_i.valid}, clk_i, rst_ni)
  `ERY_ASSERT(AppliedWhileOk_A, sample && state == PEER_OK |=>
                                applied_q[0] == ($past(cfg_i.map[0].enable) ? $past(held_q[0]) : '1)
                                && applied_q[1] == ($past(cfg_i.map[1].enable) ?
                                $past(held_q[1]) : '1), clk_i, rst_ni)
  `ERY_ASSERT(AppliedByAction_A, sample && state != PEER_OK |=>
                                 applied_q[0] == ($past(effect_next[0] && cfg_i.map[0].action) ?
                                 '0 : '1) && applied_q[1] == ($past(effect_next[1] &&
                                 cfg_i.map[1].action) ? '0 : '1), clk_i, rst_ni)
  `ERY_ASSERT(NoEffectWhenDisabled_A, vote_start_i && state == PEER_DISABLED |=> effect_q == '0,
              clk_i, rst_ni)
  `ERY_ASSERT(PeerTripNeedsEntry_A, vote_peer_trip_o != '0 |-> effect_q != '0, clk_i, rst_ni)
  `ERY_ASSERT(TripRule_A, trip_o == (cfg_i.trip_on_loss && !standby && state != PEER_DISABLED &&
                                     state != PEER_OK), clk_i, rst_ni)
  `ERY_ASSERT(StandbySilent_A, standby && !m_tvalid_o |=> !m_tvalid_o, clk_i, rst_ni)
  `ERY_ASSERT(OverrideApplied_A, vote_start_i && applied_override_valid_i |=>
                                 applied_q == $past(applied_override_i), clk_i, rst_ni)
  `ERY_ASSERT(EventOnChange_A, event_valid_o == $past(state_next != state), clk_i, rst_ni)
  `ERY_ASSERT(HeldOnesOnEntry_A, startup_entry |=> held_q == '1 && newest_q == '1, clk_i, rst_ni)
  `ERY_COVER(TripWord_C, vote_peer_trip_o != '0, clk_i, rst_ni)
  `ERY_COVER(MirrorTaken_C, mirror_take, clk_i, rst_ni)
  `ERY_COVER(EpochDrop_C, epoch_drop, clk_i, rst_ni)

endmodule
