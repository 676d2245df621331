`include "ery_assert.svh"

module ery_pair_regs
  import ery_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  win_req_t                        win_req_i,
    output win_rsp_t                        win_rsp_o,
    output logic                            command_o,
    // role and handover
    input  pair_role_e                      role_i,
    input  logic         [PairEpochWidth-1:0] epoch_i,
    input  logic                            side_i,
    input  logic                            released_i,
    input  logic                            settling_i,
    input  logic                            running_i,
    input  logic                            ack_i,
    input  logic                            command_refused_i,
    input  logic                            release_refused_i,
    input  logic                            other_tripped_i,
    input  logic                            wdog_expired_i,
    input  logic         [PairWdogWidth-1:0] wdog_count_i,
    input  logic                            partner_ready_i,
    input  logic         [31:0]             partner_word_i,
    input  logic         [31:0]             handover_h_i,
    // tracking
    input  logic                            ready_i,
    input  logic                            locked_i,
    input  logic                            cfg_equal_i,
    input  logic         [7:0]              matched_count_i,
    input  logic signed  [31:0]             tick_error_i,
    input  logic signed  [31:0]             tick_corr_i,
    input  logic         [15:0]             commit_status_i,
    // link
    input  peer_state_e                     link_state_i,
    input  peer_state_e                     link_state_next_i,
    input  logic                            take_valid_i,
    input  logic                            take_invalid_i,
    input  peer_reason_e                    check_reason_i,
    input  logic                            expiry_i,
    input  peer_reason_e                    fault_reason_i,
    input  peer_reason_e                    last_reason_i,
    input  logic         [7:0]              run_i,
    input  logic                            mark_valid_i,
    input  logic         [31:0]             mark_seq_i,
    input  logic         [PairWdogWidth-1:0] rt_count_i,
    input  logic         [31:0]             rx_seq_i,
    input  logic         [31:0]             tx_seq_i,
    input  logic         [31:0]             tx_count_i,
    input  logic         [31:0]             tx_replaced_i,
    input  logic                            valid_decision_i,
    input  logic         [31:0]             valid_decision_cycle_i,
    input  logic                            act_i,
    input  logic         [PairEpochWidth-1:0] act_epoch_i,
    // counted and recorded changes, on the clock of the change
    input  logic                            role_event_i,
    input  logic         [3:0]              role_reason_i,
    input  logic                            ready_event_i,
    input  logic         [3:0]              ready_reason_i,
    input  logic                            refuse_event_i,
    input  logic         [3:0]              refuse_reason_i,
    input  logic                            cancel_event_i,
    input  logic         [3:0]              cancel_reason_i,
    input  logic                            trip_event_i,
    input  logic         [3:0]              trip_reason_i,
    input  logic                            settled_i,
    input  logic                            release_count_i,
    input  logic                            claim_count_i,
    input  logic                            matched_i,
    input  logic                            unmatched_i,
    input  logic                            alone_i,
    input  logic                            skip_pulse_i,
    input  logic                            skip_loopback_i,
    output logic                            event_valid_o,
    output event_req_t                      event_o,
    output logic                            irq_o
);

  // window registers, word index
  localparam int unsigned RegStatus = 0;
  localparam int unsigned RegCmd = 1;
  localparam int unsigned RegEpoch = 2;
  localparam int unsigned RegHandover = 3;
  localparam int unsigned RegHandovers = 4;
  localparam int unsigned RegTakeovers = 5;
  localparam int unsigned RegTickError = 6;
  localparam int unsigned RegTickCorr = 7;
  localparam int unsigned RegCycle = 8;
  localparam int unsigned RegMatched = 9;
  localparam int unsigned RegUnmatched = 10;
  localparam int unsigned RegPartner = 11;
  localparam int unsigned RegCommit = 12;
  localparam int unsigned RegSkipped = 13;
  localparam int unsigned RegWdogCount = 14;
  localparam int unsigned RegRtCount = 15;
  localparam int unsigned RegRxSeq = 16;
  localparam int unsigned RegTxSeq = 17;
  localparam int unsigned RegMark = 18;
  localparam int unsigned RegValid = 19;
  localparam int unsigned RegErrLen = 20;
  localparam int unsigned RegErrCheck = 21;
  localparam int unsigned RegErrSeq = 22;
  localparam int unsigned RegTxCount = 23;
  localparam int unsigned RegTxReplaced = 24;
  localparam int unsigned RegLink = 25;

  // EV_PAIR kinds, in the aux field
  localparam int unsigned KindRole = 1;
  localparam int unsigned KindReady = 2;
  localparam int unsigned KindRefuse = 3;
  localparam int unsigned KindCancel = 4;
  localparam int unsigned KindTrip = 5;
  localparam int unsigned KindLink = 6;
  localparam int unsigned KindSettled = 7;
  localparam int unsigned NumKinds = 7;

  localparam logic [3:0] RoleTakeoverReady = 4'd3;
  localparam logic [3:0] RoleTakeoverNotReady = 4'd4;

  function automatic logic [7:0] inc8(logic [7:0] value, logic step);
    return (step && value != '1) ? value + 8'd1 : value;
  endfunction

  function automatic logic [15:0] inc16(logic [15:0] value, logic step);
    return (step && value != '1) ? value + 16'd1 : value;
  endfunction

  function automatic logic [31:0] inc32(logic [31:0] value, logic step);
    return (step && value != '1) ? value + 32'd1 : value;
  endfunction

  // counters

  logic [7:0]  releases_q;
  logic [7:0]  refused_q;
  logic [7:0]  cancelled_q;
  logic [7:0]  claims_q;
  logic [15:0] takeovers_ready_q;
  logic [15:0] takeovers_not_ready_q;
  logic [31:0] matched_q;
  logic [15:0] unmatched_q;
  logic [15:0] alone_q;
  logic [15:0] skip_pulse_q;
  logic [15:0] skip_loopback_q;
  logic [31:0] valid_count_q;
  logic [15:0] short_count_q;
  logic [15:0] long_count_q;
  logic [15:0] crc_count_q;
  logic [15:0] type_count_q;
  logic [15:0] seq_count_q;
  logic [15:0] expiry_count_q;
  logic [31:0] pair_cycle_q;
  logic [PairEpochWidth-1:0] act_epoch_q;

  logic takeover_ready;
  logic takeover_not_ready;

  assign takeover_ready     = role_event_i && role_reason_i == RoleTakeoverReady;
  assign takeover_not_ready = role_event_i && role_reason_i == RoleTakeoverNotReady;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releases_q            <= '0;
      refused_q             <= '0;
      cancelled_q           <= '0;
      claims_q              <= '0;
      takeovers_ready_q     <= '0;
      takeovers_not_ready_q <= '0;
      matched_q             <= '0;
      unmatched_q           <= '0;
      alone_q               <= '0;
      skip_pulse_q          <= '0;
      skip_loopback_q       <= '0;
      valid_count_q         <= '0;
      short_count_q         <= '0;
      long_count_q          <= '0;
      crc_count_q           <= '0;
      type_count_q          <= '0;
      seq_count_q           <= '0;
      expiry_count_q        <= '0;
      pair_cycle_q          <= '0;
      act_epoch_q           <= '0;
    end else begin
      releases_q            <= inc8(releases_q, release_count_i);
      refused_q             <= inc8(refused_q, refuse_event_i);
      cancelled_q           <= inc8(cancelled_q, cancel_event_i);
      claims_q              <= inc8(claims_q, claim_count_i);
      takeovers_ready_q     <= inc16(takeovers_ready_q, takeover_ready);
      takeovers_not_ready_q <= inc16(takeovers_not_ready_q, takeover_not_ready);
      matched_q             <= inc32(matched_q, matched_i);
      unmatched_q           <= inc16(unmatched_q, unmatched_i);
      alone_q               <= inc16(alone_q, alone_i);
      skip_pulse_q          <= inc16(skip_pulse_q, skip_pulse_i);
      skip_loopback_q       <= inc16(skip_loopback_q, skip_loopback_i);
      valid_count_q         <= inc32(valid_count_q, take_valid_i);
      short_count_q  <= inc16(short_count_q, take_invalid_i && check_reason_i == PR_SHORT);
      long_count_q   <= inc16(long_count_q, take_invalid_i && check_reason_i == PR_LONG);
      crc_count_q    <= inc16(crc_count_q, take_invalid_i && check_reason_i == PR_CRC);
      type_count_q   <= inc16(type_count_q, take_invalid_i && check_reason_i == PR_TYPE);
      seq_count_q    <= inc16(seq_count_q, take_invalid_i && check_reason_i == PR_SEQUENCE);
      expiry_count_q <= inc16(expiry_count_q, expiry_i);
      if (valid_decision_i) begin
        pair_cycle_q <= valid_decision_cycle_i;
      end
      if (act_i) begin
        act_epoch_q <= act_epoch_i;
      end
    end
  end

  // records

  logic [NumKinds-1:0]      new_q;
  logic [NumKinds-1:0][3:0] new_reason_q;
  pair_role_e               before_q;
  logic [NumKinds-1:0]      held_q;
  logic [NumKinds-1:0][31:0] held_data_q;
  logic [NumKinds-1:0]      change;
  logic [NumKinds-1:0][3:0] change_reason;

  // link state changes, counted as the peer link does
  logic [15:0] invalid_since_q;
  logic [15:0] invalid_since;
  logic [31:0] link_data_q;
  logic [2:0]  link_reason;

  assign invalid_since = inc16(invalid_since_q, take_invalid_i);
  assign link_reason   = (link_state_next_i == PEER_FAILED && link_state_i != PEER_FAILED) ?
      fault_reason_i : PR_NONE;

  always_comb begin
    change        = '0;
    change_reason = '0;
    change[KindRole-1]          = role_event_i;
    change_reason[KindRole-1]   = role_reason_i;
    change[KindReady-1]         = ready_event_i;
    change_reason[KindReady-1]  = ready_reason_i;
    change[KindRefuse-1]        = refuse_event_i;
    change_reason[KindRefuse-1] = refuse_reason_i;
    change[KindCancel-1]        = cancel_event_i;
    change_reason[KindCancel-1] = cancel_reason_i;
    change[KindTrip-1]          = trip_event_i;
    change_reason[KindTrip-1]   = trip_reason_i;
    change[KindLink-1]          = link_state_next_i != link_state_i;
    change[KindSettled-1]       = settled_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q           <= '0;
      new_reason_q    <= '0;
      before_q        <= ROLE_ALONE;
      invalid_since_q <= '0;
      link_data_q     <= '0;
    end else begin
      new_q        <= change;
      new_reason_q <= change_reason;
      before_q     <= role_i;
      invalid_since_q <= change[KindLink-1] ? '0 : invalid_since;
      if (change[KindLink-1]) begin
        link_data_q <= {invalid_since, 8'd0, link_state_next_i, link_state_i, 1'b0, link_reason};
      end
    end
  end

  // data of a record from the state after the change
  logic [NumKinds-1:0][31:0] fresh_data;

  for (genvar k = 0; k < NumKinds; k++) begin : g_fresh
    if (k == KindLink - 1) begin : g_link
      assign fresh_data[k] = link_data_q;
    end else begin : g_pair
      assign fresh_data[k] = {epoch_i, 4'd0, new_reason_q[k], link_state_i, side_i, ready_i,
                              before_q, role_i};
    end
  end

  // One record is offered per clock, the lowest kind first; the others wait with their data.
  logic [NumKinds-1:0] offer_set;
  logic [NumKinds-1:0] pick;
  logic [NumKinds-1:0][31:0] offer_data;

  assign offer_set = held_q | new_q;

  always_comb begin
    pick = '0;
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (offer_set[k]) pick = NumKinds'(1) << k;
    end
    for (int k = 0; k < NumKinds; k++) begin
      offer_data[k] = held_q[k] ? held_data_q[k] : fresh_data[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      held_data_q <= '0;
    end else begin
      for (int k = 0; k < NumKinds; k++) begin
        if (pick[k]) begin
          held_q[k] <= 1'b0;
        end else if (new_q[k] && !held_q[k]) begin
          held_q[k]      <= 1'b1;
          held_data_q[k] <= fresh_data[k];
        end
      end
    end
  end

  always_comb begin
    event_o.etype = EV_PAIR;
    event_o.aux   = '0;
    event_o.data  = '0;
    for (int k = 0; k < NumKinds; k++) begin
      if (pick[k]) begin
        event_o.aux  = 6'(k + 1);
        event_o.data = offer_data[k];
      end
    end
  end

  assign event_valid_o = offer_set != '0;
  assign irq_o         = event_valid_o;

  // window

  logic [5:0]  index;
  logic        mapped;
  logic        access_err;
  logic [31:0] reg_rdata;

  assign index      = win_req_i.index;
  assign mapped     = 32'(index) <= RegLink;
  assign access_err = !mapped || (win_req_i.write && 32'(index) != RegCmd) ||
      (win_req_i.write && !win_req_i.safety_ok);
  assign command_o  = win_req_i.valid && win_req_i.write && !access_err && win_req_i.strb[0] &&
      win_req_i.wdata[0];

  always_comb begin
    reg_rdata = '0;
    case (32'(index))
      RegStatus: begin
        reg_rdata[1:0]   = role_i;
        reg_rdata[2]     = side_i;
        reg_rdata[3]     = ready_i;
        reg_rdata[4]     = locked_i;
        reg_rdata[5]     = cfg_equal_i;
        reg_rdata[7:6]   = link_state_i;
        reg_rdata[8]     = running_i;
        reg_rdata[9]     = released_i;
        reg_rdata[10]    = ack_i;
        reg_rdata[11]    = command_refused_i;
        reg_rdata[12]    = other_tripped_i;
        reg_rdata[13]    = wdog_expired_i;
        reg_rdata[14]    = partner_ready_i;
        reg_rdata[15]    = settling_i;
        reg_rdata[23:16] = matched_count_i;
        reg_rdata[24]    = mark_valid_i;
        reg_rdata[25]    = release_refused_i;
      end
      RegEpoch:      reg_rdata = {act_epoch_q, epoch_i};
      RegHandover:   reg_rdata = handover_h_i;
      RegHandovers:  reg_rdata = {claims_q, cancelled_q, refused_q, releases_q};
      RegTakeovers:  reg_rdata = {takeovers_not_ready_q, takeovers_ready_q};
      RegTickError:  reg_rdata = tick_error_i;
      RegTickCorr:   reg_rdata = tick_corr_i;
      RegCycle:      reg_rdata = pair_cycle_q;
      RegMatched:    reg_rdata = matched_q;
      RegUnmatched:  reg_rdata = {alone_q, unmatched_q};
      RegPartner:    reg_rdata = partner_word_i;
      RegCommit:     reg_rdata = 32'(commit_status_i);
      RegSkipped:    reg_rdata = {skip_loopback_q, skip_pulse_q};
      RegWdogCount:  reg_rdata = 32'(wdog_count_i);
      RegRtCount:    reg_rdata = 32'(rt_count_i);
      RegRxSeq:      reg_rdata = rx_seq_i;
      RegTxSeq:      reg_rdata = tx_seq_i;
      RegMark:       reg_rdata = mark_seq_i;
      RegValid:      reg_rdata = valid_count_q;
      RegErrLen:     reg_rdata = {long_count_q, short_count_q};
      RegErrCheck:   reg_rdata = {type_count_q, crc_count_q};
      RegErrSeq:     reg_rdata = {expiry_count_q, seq_count_q};
      RegTxCount:    reg_rdata = tx_count_i;
      RegTxReplaced: reg_rdata = tx_replaced_i;
      RegLink: begin
        reg_rdata[2:0]   = last_reason_i;
        reg_rdata[23:16] = run_i;
      end
      default:       reg_rdata = '0;
    endcase
  end

  assign win_rsp_o.ready = win_req_i.valid;
  assign win_rsp_o.rdata = (access_err || win_req_i.write) ? '0 : reg_rdata;
  assign win_rsp_o.err   = access_err;

  logic unused_inputs;
  assign unused_inputs = ^{win_req_i.port, win_req_i.wdata[31:1], win_req_i.strb[3:1],
                           new_reason_q[KindLink-1]};

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {win_req_i.valid, role_event_i, ready_event_i,
                                    refuse_event_i, cancel_event_i, trip_event_i, settled_i},
                    clk_i, rst_ni)
  `ERY_ASSERT(OneOffer_A, $onehot0(pick), clk_i, rst_ni)
  `ERY_ASSERT(OfferOnChange_A, new_q != '0 |-> event_valid_o, clk_i, rst_ni)
  `ERY_ASSERT(CommandNeedsGate_A, command_o |-> win_req_i.safety_ok, clk_i, rst_ni)
  `ERY_COVER(TwoRecords_C, $countones(offer_set) > 1, clk_i, rst_ni)

endmodule
