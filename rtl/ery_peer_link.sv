`include "ery_assert.svh"

module ery_peer_link
  import ery_pkg::*;
  import ery_crc_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  s_tvalid_i,
    output logic                  s_tready_o,
    input  logic [WordWidth-1:0]  s_tdata_i,
    input  logic                  s_tlast_i,
    output logic                  m_tvalid_o,
    input  logic                  m_tready_i,
    output logic [WordWidth-1:0]  m_tdata_o,
    output logic                  m_tlast_o,
    input  peer_cfg_t             cfg_i,
    input  logic                  cfg_boundary_i,
    input  logic                  us_tick_i,
    input  logic                  vote_start_i,
    input  logic [GroupWidth-1:0] vote_group_i,
    output logic [WordWidth-1:0]  vote_peer_trip_o,
    input  logic                  local_valid_i,
    input  vote_out_t             local_i,
    input  logic                  tripped_i,
    input  sys_mode_e             mode_i,
    input  win_req_t              win_req_i,
    output win_rsp_t              win_rsp_o,
    output logic                  trip_o,
    output logic                  event_valid_o,
    output event_req_t            event_o,
    output logic                  state_change_o
);

  localparam int unsigned LastBeat = PeerTelegramWords - 1;
  localparam int unsigned BeatWidth = $clog2(PeerTelegramWords + 1);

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

  // The pre-peer word of the group, until vote_out_t carries local_energize.
  logic [WordWidth-1:0] local_word;
  assign local_word = local_i.energize;

  logic unused_inputs;
  assign unused_inputs = ^{local_i.last, win_req_i.port, win_req_i.wdata[31:1],
                           win_req_i.strb[3:1]};

  function automatic logic [15:0] inc16(logic [15:0] value, logic step);
    return (step && value != '1) ? value + 16'd1 : value;
  endfunction

  function automatic logic [31:0] inc32(logic [31:0] value, logic step);
    return (step && value != '1) ? value + 32'd1 : value;
  endfunction

  peer_state_e state_q, state_d;

  // configuration events

  logic        enabled_q;
  logic [31:0] tx_id_q;
  logic [31:0] rx_id_q;
  logic        boundary_q;
  logic        enable_event;
  logic        disable_event;
  logic        id_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q  <= 1'b0;
      tx_id_q    <= '0;
      rx_id_q    <= '0;
      boundary_q <= 1'b0;
    end else begin
      enabled_q  <= cfg_i.enable;
      tx_id_q    <= cfg_i.tx_id;
      rx_id_q    <= cfg_i.rx_id;
      boundary_q <= cfg_boundary_i;
    end
  end

  // The committed values show on the clock after cfg_boundary_i, which is where the unit
  // takes the boundary.
  assign enable_event  = cfg_i.enable && !enabled_q;
  assign disable_event = !cfg_i.enable && enabled_q;
  assign id_event      = cfg_i.enable && enabled_q &&
      (cfg_i.tx_id != tx_id_q || cfg_i.rx_id != rx_id_q);

  // restart command

  logic command;
  logic restart_taken;
  logic restart_refused;
  logic auto_restart;
  logic startup_entry;
  logic relink;

  assign restart_taken   = command && state_q == PEER_FAILED;
  assign restart_refused = command && state_q != PEER_FAILED;
  assign auto_restart    = boundary_q && cfg_i.auto_restart && state_q == PEER_FAILED;
  assign startup_entry   = !disable_event &&
      (enable_event || id_event || restart_taken || auto_restart);

  // telegrams that started before relink are dropped without a count
  assign relink = enable_event || disable_event || startup_entry;

  // receive framing

  logic                                 rx_ready_q;
  logic                                 rx_sync_q;
  logic                                 rx_beat;
  logic [BeatWidth-1:0]                 rx_count_q;
  logic                                 rx_drop_q;
  logic [PeerTelegramWords-2:0][31:0]   rx_words_q;
  logic [31:0]                          rx_crc_q;
  logic                                 rx_crc_ok_q;
  logic                                 rx_done_q;
  logic                                 rx_short_q;
  logic                                 rx_long_q;
  logic                                 rx_keep_q;

  assign rx_beat = s_tvalid_i && rx_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ready_q  <= 1'b0;
      rx_sync_q   <= 1'b0;
      rx_count_q  <= '0;
      rx_drop_q   <= 1'b0;
      rx_words_q  <= '0;
      rx_crc_q    <= '0;
      rx_crc_ok_q <= 1'b0;
      rx_done_q   <= 1'b0;
      rx_short_q  <= 1'b0;
      rx_long_q   <= 1'b0;
      rx_keep_q   <= 1'b0;
    end else begin
      rx_ready_q <= 1'b1;
      rx_done_q  <= 1'b0;
      if (relink && rx_count_q != '0) begin
        rx_drop_q <= 1'b1;
      end
      if (rx_beat && !rx_sync_q) begin
        rx_sync_q <= s_tlast_i;
      end else if (rx_beat) begin
        if (rx_count_q == '0) begin
          rx_drop_q <= !cfg_i.enable;
        end
        if (32'(rx_count_q) < LastBeat) begin
          rx_words_q[rx_count_q] <= s_tdata_i;
          rx_crc_q <= crc32p4_word(rx_count_q == '0 ? cfg_i.rx_id : rx_crc_q, s_tdata_i);
        end
        if (32'(rx_count_q) == LastBeat) begin
          rx_crc_ok_q <= s_tdata_i == ~rx_crc_q;
        end
        if (s_tlast_i) begin
          rx_done_q  <= 1'b1;
          rx_short_q <= 32'(rx_count_q) < LastBeat;
          rx_long_q  <= 32'(rx_count_q) > LastBeat;
          rx_keep_q  <= !(rx_count_q == '0 ? !cfg_i.enable : rx_drop_q || relink);
          rx_count_q <= '0;
        end else if (32'(rx_count_q) <= LastBeat) begin
          rx_count_q <= rx_count_q + 1'b1;
        end
      end
    end
  end

  assign s_tready_o = rx_ready_q;

  // receive checks

  logic [31:0]   rx_header;
  logic [31:0]   rx_seq;
  logic [31:0]   rx_echo;
  logic [PeerCrossWords-1:0][31:0] rx_cross;
  logic          relearn_q;
  logic [31:0]   seq_q;
  peer_reason_e  check_reason;
  logic          decided;
  logic          take_valid;
  logic          take_invalid;

  assign rx_header = rx_words_q[0];
  assign rx_seq    = rx_words_q[1];
  assign rx_echo   = rx_words_q[2];
  assign rx_cross  = {rx_words_q[4], rx_words_q[3]};

  logic unused_header;
  assign unused_header = ^{rx_header[23:16], rx_header[11:10], rx_header[7:0]};

  always_comb begin
    if (rx_short_q) begin
      check_reason = PR_SHORT;
    end else if (rx_long_q) begin
      check_reason = PR_LONG;
    end else if (!rx_crc_ok_q) begin
      check_reason = PR_CRC;
    end else if (rx_header[31:24] != PeerTelegramType) begin
      check_reason = PR_TYPE;
    end else if (!relearn_q && rx_seq != seq_q + 32'd1) begin
      check_reason = PR_SEQUENCE;
    end else begin
      check_reason = PR_NONE;
    end
  end

  assign decided      = rx_done_q && rx_keep_q && !relink && state_q != PEER_DISABLED;
  assign take_valid   = decided && check_reason == PR_NONE;
  assign take_invalid = decided && check_reason != PR_NONE;

  // round-trip watchdog

  logic [PeerWdogWidth-1:0] wdog_count_q;
  logic                     mark_valid_q;
  logic [31:0]              mark_seq_q;
  logic                     echo_seen_q;
  logic                     expiry;
  logic                     echo_restart;
  logic                     wdog_restart;
  logic                     tx_load;
  logic [31:0]              tx_load_seq;

  assign expiry = state_q != PEER_DISABLED && !disable_event && !startup_entry && us_tick_i &&
      {1'b0, wdog_count_q} + 1'b1 >= {1'b0, cfg_i.wdog};
  assign echo_restart = take_valid && mark_valid_q && rx_echo - mark_seq_q < 32'h8000_0000;
  assign wdog_restart = startup_entry || expiry || echo_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_count_q <= '0;
      mark_valid_q <= 1'b0;
      mark_seq_q   <= '0;
      echo_seen_q  <= 1'b0;
    end else begin
      if (disable_event || (state_q == PEER_DISABLED && !startup_entry)) begin
        wdog_count_q <= '0;
        mark_valid_q <= 1'b0;
      end else if (wdog_restart) begin
        wdog_count_q <= '0;
        mark_valid_q <= tx_load;
        if (tx_load) mark_seq_q <= tx_load_seq;
      end else begin
        if (us_tick_i) wdog_count_q <= wdog_count_q + 1'b1;
        if (!mark_valid_q && tx_load) begin
          mark_valid_q <= 1'b1;
          mark_seq_q   <= tx_load_seq;
        end
      end
      if (startup_entry) begin
        echo_seen_q <= 1'b0;
      end else if (echo_restart) begin
        echo_seen_q <= 1'b1;
      end
    end
  end

  // link state

  logic [7:0] run_q;
  logic [7:0] run_next;
  logic       to_ok;
  logic       fault;
  logic [2:0] fault_reason;

  assign run_next     = (run_q != '1) ? run_q + 8'd1 : run_q;
  assign fault        = expiry || take_invalid;
  assign fault_reason = expiry ? PR_WATCHDOG : check_reason;
  assign to_ok = take_valid && run_next >= cfg_i.startup_count && (echo_seen_q || echo_restart);

  always_comb begin
    state_d = state_q;
    if (disable_event) begin
      state_d = PEER_DISABLED;
    end else if (startup_entry) begin
      state_d = PEER_STARTUP;
    end else if (state_q == PEER_STARTUP || state_q == PEER_OK) begin
      if (fault) begin
        state_d = PEER_FAILED;
      end else if (state_q == PEER_STARTUP && to_ok) begin
        state_d = PEER_OK;
      end
    end
  end

  logic        refused_q;
  logic [2:0]  last_reason_q;
  logic [5:0]  rx_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PEER_DISABLED;
      relearn_q     <= 1'b1;
      seq_q         <= '0;
      run_q         <= '0;
      refused_q     <= 1'b0;
      last_reason_q <= '0;
      rx_flags_q    <= '0;
    end else begin
      state_q <= state_d;
      if (state_d == PEER_STARTUP && state_q != PEER_STARTUP ||
          state_d == PEER_FAILED && state_q != PEER_FAILED) begin
        relearn_q <= 1'b1;
      end else if (take_valid && state_q == PEER_STARTUP) begin
        relearn_q <= 1'b0;
      end
      if (enable_event) begin
        seq_q      <= '0;
        rx_flags_q <= '0;
      end else if (take_valid) begin
        seq_q      <= rx_seq;
        rx_flags_q <= {rx_header[9:8], rx_header[14:12], rx_header[15]};
      end
      if (startup_entry || disable_event) begin
        run_q <= '0;
      end else if (take_valid && state_q != PEER_FAILED) begin
        run_q <= run_next;
      end
      if (restart_taken) begin
        refused_q <= 1'b0;
      end else if (restart_refused) begin
        refused_q <= 1'b1;
      end
      if (fault) begin
        last_reason_q <= fault_reason;
      end
    end
  end

  // held and applied words

  logic [PeerCrossWords-1:0][31:0]             held_q;
  logic [PeerCrossWords-1:0][31:0]             newest_q;
  logic [PeerCrossWords-1:0][31:0]             applied_q;
  logic [PeerCrossWords-1:0]                   effect_q;
  logic [PeerCrossWords-1:0][GroupWidth-1:0]   target_q;
  logic                                        take_held;
  logic [PeerCrossWords-1:0]                   effect_next;

  assign take_held = take_valid && (state_q == PEER_STARTUP || state_q == PEER_OK);

  logic [PeerCrossWords-1:0]                 map_action;
  logic [PeerCrossWords-1:0][GroupWidth-1:0] map_group;

  for (genvar k = 0; k < PeerCrossWords; k++) begin : g_map
    assign effect_next[k] = state_q != PEER_DISABLED && cfg_i.map[k].enable;
    assign map_action[k]  = cfg_i.map[k].action;
    assign map_group[k]   = cfg_i.map[k].group;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '1;
      newest_q  <= '1;
      applied_q <= '1;
      effect_q  <= '0;
      target_q  <= '0;
    end else begin
      for (int k = 0; k < PeerCrossWords; k++) begin
        if (startup_entry) begin
          held_q[k]   <= '1;
          newest_q[k] <= '1;
        end else begin
          held_q[k] <= (vote_start_i ? newest_q[k] : held_q[k]) & (take_held ? rx_cross[k] : '1);
          if (take_held) newest_q[k] <= rx_cross[k];
        end
        if (vote_start_i) begin
          effect_q[k] <= effect_next[k];
          target_q[k] <= map_group[k];
          if (!effect_next[k]) begin
            applied_q[k] <= '1;
          end else if (state_q == PEER_OK) begin
            applied_q[k] <= held_q[k];
          end else begin
            applied_q[k] <= map_action[k] ? '0 : '1;
          end
        end
      end
    end
  end

  always_comb begin
    vote_peer_trip_o = '0;
    for (int k = 0; k < PeerCrossWords; k++) begin
      if (effect_q[k] && target_q[k] == vote_group_i) begin
        vote_peer_trip_o = vote_peer_trip_o | ~applied_q[k];
      end
    end
  end

  assign trip_o = cfg_i.trip_on_loss && (state_q == PEER_STARTUP || state_q == PEER_FAILED);

  // transmit

  logic [PeerCrossWords-1:0][31:0] local_q;
  logic                            build;
  logic [31:0]                     built_header;
  logic [31:0]                     tx_seq_q;
  logic [31:0]                     tx_count_q;
  logic [31:0]                     tx_replaced_q;

  for (genvar k = 0; k < PeerCrossWords; k++) begin : g_local
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        local_q[k] <= '0;
      end else if (local_valid_i && local_i.group == cfg_i.tx_group[k]) begin
        local_q[k] <= local_word;
      end
    end
  end

  assign build = boundary_q && cfg_i.enable;

  always_comb begin
    built_header        = '0;
    built_header[31:24] = PeerTelegramType;
    built_header[15]    = tripped_i;
    built_header[14:12] = mode_i;
    built_header[9:8]   = state_d;
  end

  ery_peer_tx u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_tvalid_o     (m_tvalid_o),
      .m_tready_i     (m_tready_i),
      .m_tdata_o      (m_tdata_o),
      .m_tlast_o      (m_tlast_o),
      .tx_id_i        (cfg_i.tx_id),
      .enable_event_i (enable_event),
      .disable_event_i(disable_event),
      .build_i        (build),
      .header_i       (built_header),
      .echo_i         (enable_event ? '0 : seq_q),
      .words_i        (tripped_i ? '0 : local_q),
      .load_o         (tx_load),
      .load_seq_o     (tx_load_seq),
      .next_seq_o     (tx_seq_q),
      .sent_o         (tx_count_q),
      .replaced_o     (tx_replaced_q)
  );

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
    end else begin
      valid_count_q   <= inc32(valid_count_q, take_valid);
      short_count_q   <= inc16(short_count_q, take_invalid && check_reason == PR_SHORT);
      long_count_q    <= inc16(long_count_q, take_invalid && check_reason == PR_LONG);
      crc_count_q     <= inc16(crc_count_q, take_invalid && check_reason == PR_CRC);
      type_count_q    <= inc16(type_count_q, take_invalid && check_reason == PR_TYPE);
      seq_count_q     <= inc16(seq_count_q, take_invalid && check_reason == PR_SEQUENCE);
      expiry_count_q  <= inc16(expiry_count_q, expiry);
      invalid_since_q <= state_d != state_q ? '0 : invalid_since;
    end
  end

  // state change record

  logic       event_valid_q;
  logic [31:0] event_data_q;
  logic [2:0] change_reason;

  assign change_reason = (state_d == PEER_FAILED && state_q != PEER_FAILED) ? fault_reason : PR_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_data_q  <= '0;
    end else begin
      event_valid_q <= state_d != state_q;
      if (state_d != state_q) begin
        event_data_q <= {invalid_since, 8'd0, state_d, state_q, 1'b0, change_reason};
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
  assign mapped     = 32'(index) <= RegTxReplaced;
  assign access_err = !mapped || (win_req_i.write && 32'(index) != RegCmd) ||
      (win_req_i.write && !win_req_i.safety_ok);
  assign command    = win_req_i.valid && win_req_i.write && !access_err &&
      win_req_i.strb[0] && win_req_i.wdata[0];

  always_comb begin
    case (32'(index))
      RegStatus: begin
        reg_rdata        = '0;
        reg_rdata[1:0]   = state_q;
        reg_rdata[4:2]   = last_reason_q;
        reg_rdata[6]     = refused_q;
        reg_rdata[12:7]  = rx_flags_q;
        reg_rdata[23:16] = run_q;
        reg_rdata[24]    = mark_valid_q;
      end
      RegRxSeq:         reg_rdata = seq_q;
      RegTxSeq:         reg_rdata = tx_seq_q;
      RegMark:          reg_rdata = mark_seq_q;
      RegWdogCount:     reg_rdata = 32'(wdog_count_q);
      RegHeld:          reg_rdata = held_q[0];
      RegHeld + 1:      reg_rdata = held_q[1];
      RegApplied:       reg_rdata = applied_q[0];
      RegApplied + 1:   reg_rdata = applied_q[1];
      RegValid:         reg_rdata = valid_count_q;
      RegErrLen:        reg_rdata = {long_count_q, short_count_q};
      RegErrCheck:      reg_rdata = {type_count_q, crc_count_q};
      RegErrSeq:        reg_rdata = {expiry_count_q, seq_count_q};
      RegTxCount:       reg_rdata = tx_count_q;
      RegTxReplaced:    reg_rdata = tx_replaced_q;
      default:          reg_rdata = '0;
    endcase
  end

  assign win_rsp_o.ready = win_req_i.valid;
  assign win_rsp_o.rdata = (access_err || win_req_i.write) ? '0 : reg_rdata;
  assign win_rsp_o.err   = access_err;

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {s_tvalid_i, m_tready_i, cfg_boundary_i, us_tick_i,
                                    vote_start_i, local_valid_i, win_req_i.valid}, clk_i, rst_ni)
  `ERY_ASSERT(TxHeld_A, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(m_tdata_o) &&
                        $stable(m_tlast_o), clk_i, rst_ni)
  `ERY_ASSERT(TxWhole_A, m_tvalid_o && !(m_tready_i && m_tlast_o) |=> m_tvalid_o, clk_i, rst_ni)
  `ERY_ASSERT(RxCountInRange_A, 32'(rx_count_q) <= PeerTelegramWords, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)
  `ERY_ASSERT(StateDisabledWhenOff_A, (state_q == PEER_DISABLED) == !enabled_q, clk_i, rst_ni)
  `ERY_ASSERT(OkNeedsEcho_A, state_q == PEER_STARTUP && state_d == PEER_OK |->
                             echo_seen_q || echo_restart, clk_i, rst_ni)
  `ERY_ASSERT(OkOnlyFromStartup_A, state_d == PEER_OK |-> state_q inside {PEER_STARTUP, PEER_OK},
              clk_i, rst_ni)
  `ERY_ASSERT(AppliedWhileOk_A, vote_start_i && state_q == PEER_OK |=>
                                applied_q[0] == ($past(cfg_i.map[0].enable) ? $past(held_q[0]) : '1)
                                && applied_q[1] == ($past(cfg_i.map[1].enable) ?
                                $past(held_q[1]) : '1), clk_i, rst_ni)
  `ERY_ASSERT(AppliedByAction_A, vote_start_i && state_q != PEER_OK |=>
                                 applied_q[0] == ($past(effect_next[0] && cfg_i.map[0].action) ?
                                 '0 : '1) && applied_q[1] == ($past(effect_next[1] &&
                                 cfg_i.map[1].action) ? '0 : '1), clk_i, rst_ni)
  `ERY_ASSERT(NoEffectWhenDisabled_A, vote_start_i && state_q == PEER_DISABLED |=> effect_q == '0,
              clk_i, rst_ni)
  `ERY_ASSERT(PeerTripNeedsEntry_A, vote_peer_trip_o != '0 |-> effect_q != '0, clk_i, rst_ni)
  `ERY_ASSERT(TripRule_A, trip_o == (cfg_i.trip_on_loss && state_q != PEER_DISABLED &&
                                     state_q != PEER_OK), clk_i, rst_ni)
  `ERY_ASSERT(EventOnChange_A, event_valid_o == $past(state_d != state_q), clk_i, rst_ni)
  `ERY_ASSERT(HeldOnesOnEntry_A, startup_entry |=> held_q == '1 && newest_q == '1, clk_i, rst_ni)
  `ERY_COVER(EchoRestart_C, echo_restart, clk_i, rst_ni)
  `ERY_COVER(Expiry_C, expiry, clk_i, rst_ni)

endmodule
