module ery_health_props
  import ery_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input health_in_t     in_i,
    input logic           test_en_i,
    input logic           test_xchg_i,
    input health_in_t     test_in_i,
    input health_cfg_t    test_cfg_i,
    input health_state_t  test_state_i,
    input health_out_t    health_o,
    input logic           decide_done_o,
    input health_result_t live_q,
    input health_events_t events_q,
    input logic           events_valid,
    input logic           events_pending
);

  localparam int unsigned CountWidth = $clog2(NumChan + 1);
  localparam int unsigned Spacing = 16;

  rx_status_t     [NumChan-1:0] rx_status;
  logic           [NumChan-1:0] lost;
  chan_state_e    [NumChan-1:0] start_state_q;
  sys_mode_e                    start_mode_q;
  logic           [NumChan-1:0] lost_q;
  logic                         restart_q;
  logic                         pending_q;
  logic           [NumChan-1:0] rise_ok;
  logic                         two_lost;
  logic                         mode_ok;

  // The live registers as stored when the job opened, where they are now, and the test port
  // of the last three clocks. Every exchange moves the saved state between the live registers
  // and the bank, and the held clock of a pair keeps it in the live registers.
  health_result_t               saved_live_q;
  health_events_t               saved_events_q;
  logic           [        2:0] test_q;
  logic                         in_bank_q;
  logic                         exchange_q;
  logic                         held_q;
  logic                         exchange;
  logic                         opening;
  logic                         restored;
  logic                         passing;
  logic                         held;

  assign exchange = test_en_i && test_xchg_i;
  assign opening = test_en_i && !test_q[0];
  assign restored = !test_en_i && test_q[0];
  assign passing = test_en_i && test_q[0] && !in_bank_q;
  assign held = passing && !exchange;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_live_q   <= '0;
      saved_events_q <= '0;
      test_q         <= '0;
      in_bank_q      <= 1'b0;
      exchange_q     <= 1'b0;
      held_q         <= 1'b0;
    end else begin
      if (opening) begin
        saved_live_q   <= live_q;
        saved_events_q <= events_q;
      end
      test_q     <= {test_q[1:0], test_en_i};
      in_bank_q  <= in_bank_q ^ exchange;
      exchange_q <= exchange;
      held_q     <= held;
    end
  end

  function automatic logic [CountWidth-1:0] count_chan(logic [NumChan-1:0] mask);
    logic [CountWidth-1:0] count;
    count = '0;
    for (int c = 0; c < NumChan; c++) begin
      count = count + CountWidth'(mask[c]);
    end
    return count;
  endfunction

  // a result that a decision can leave, as a primary loads it
  function automatic logic loadable(health_result_t value);
    logic [NumChan-1:0] voting;
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      voting[c] = value.health.state[c] inside {CH_ACTIVE, CH_SUSPECT};
      ok &= value.health.state[c] inside {CH_ACTIVE, CH_SUSPECT, CH_ISOLATED, CH_RESYNC,
                                          CH_PROBATION};
      ok &= value.probation[c] <= 5'(ProbationCycles);
      ok &= (value.health.state[c] == CH_SUSPECT) || (value.persist[c] == '0);
    end
    ok &= value.health.voting == voting;
    case (count_chan(voting))
      CountWidth'(4): ok &= value.health.mode == MODE_2OO4;
      CountWidth'(3): ok &= value.health.mode == MODE_2OO3;
      CountWidth'(2): ok &= value.health.mode == MODE_1OO2;
      CountWidth'(1): ok &= value.health.mode == MODE_1OO1;
      default:        ok &= value.health.mode == MODE_NONE;
    endcase
    ok &= value.health.startup == (voting == '0);
    ok &= value.health.trip_no_voter == (voting == '0);
    ok &= (value.health.mode == MODE_1OO1) || (value.remaining == '0);
    ok &= value.health.trip_degraded ==
        ((value.health.mode == MODE_1OO1) && (value.remaining == '0));
    return ok;
  endfunction

  // a channel leaves the vote only for a fault, a disagreement or a command
  for (genvar c = 0; c < NumChan; c++) begin : g_lost
    assign rx_status[c] = rx_status_t'(in_i.rx_status[c]);
    assign lost[c] = !rx_status[c].frame_ok || in_i.cmp.hash_attr[c] || in_i.cmp.demand_attr[c] ||
        in_i.cmp.input_attr[c] || in_i.cmp.analog_attr[c] || in_i.cmd.isolate[c] ||
        in_i.cmd.resync[c];
  end

  // state and inputs of the decision in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_state_q <= {NumChan{CH_PROBATION}};
      start_mode_q  <= MODE_NONE;
      lost_q        <= '0;
      restart_q     <= 1'b0;
      pending_q     <= 1'b0;
    end else if (in_i.decide && !test_en_i) begin
      start_state_q <= health_o.state;
      start_mode_q  <= health_o.mode;
      lost_q        <= lost;
      restart_q     <= in_i.cmd.restart && in_i.tripped;
      // a decision that meets a load does not start from the outputs, so it is left out
      pending_q     <= !in_i.load;
    end else if (decide_done_o || in_i.load) begin
      pending_q <= 1'b0;
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_rise
    chan_state_e from;
    chan_state_e to;
    assign from = start_state_q[c];
    assign to = health_o.state[c];
    assign rise_ok[c] = (to == from) || (to == CH_ISOLATED) ||
        (to == CH_RESYNC && (from == CH_ISOLATED || from == CH_SUSPECT)) ||
        (to == CH_PROBATION && (from == CH_RESYNC || restart_q)) ||
        (to == CH_ACTIVE && from == CH_PROBATION) || (to == CH_SUSPECT && from == CH_ACTIVE);
  end

  assign two_lost = start_mode_q == MODE_2OO4 && count_chan(lost_q) <= CountWidth'(2) && !restart_q;
  assign mode_ok = health_o.mode inside {MODE_1OO2, MODE_2OO3, MODE_2OO4};

`ifdef FORMAL
  logic started_q = 1'b0;
  logic [4:0] quiet_q = '0;
  logic [1:0] step_q = '0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (in_i.decide) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
    if (test_in_i.decide) begin
      step_q <= '0;
    end else if (step_q != '1) begin
      step_q <= step_q + 1'b1;
    end
  end

  // One live decision per safety cycle, and self-test jobs in the idle time between them, with
  // the patterns, spacing and exchanges of the self-test unit: the saved state waits in the
  // live registers only for the held clock of a pair, which carries no pattern, no exchange
  // meets a decision in flight, and the job ends with the saved state out of the bank. The
  // patterns are otherwise free.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (!test_en_i) begin
      assume (test_in_i == '0 && test_cfg_i == '0 && test_state_i == '0 && !test_xchg_i);
      assume (!in_bank_q);
    end
    if (test_en_i && !in_bank_q && !test_xchg_i) begin
      assume (test_q[0] && exchange_q && !held_q);
      assume (test_in_i == '0 && test_cfg_i == '0 && test_state_i == '0);
    end
    if (held_q) begin
      assume (test_en_i && test_xchg_i);
    end
    if (test_xchg_i) begin
      assume (!test_in_i.decide && step_q >= 2'd2);
    end
    if (test_in_i.decide) begin
      assume (started_q && step_q == '1 && in_bank_q);
    end
    if (opening) begin
      assume (quiet_q >= 5'(Spacing) && test_q == '0);
    end
    if (in_i.decide) begin
      assume (started_q && quiet_q >= 5'(Spacing) && !test_en_i && test_q == '0);
    end
    if (in_i.load) begin
      assume (!test_en_i && test_q == '0 && loadable(in_i.load_result));
    end
    if (test_in_i.load) begin
      assume (test_in_i.decide);
    end
    if (rst_ni && decide_done_o && pending_q) begin
      RiseInOrder : assert (rise_ok == '1);
      TwoFailuresKeep1oo2 : assert (!two_lost || mode_ok);
    end
    if (rst_ni && opening) begin
      NoRecordAtOpen : assert (!events_valid && !events_pending);
    end
    if (rst_ni && passing) begin
      SavedThroughPair : assert (live_q == saved_live_q && events_q == saved_events_q);
    end
    if (rst_ni && restored) begin
      RestoredExactly : assert (live_q == saved_live_q && events_q == saved_events_q);
    end
  end
`else
  RiseInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_done_o && pending_q |-> rise_ok == '1)
  else $error("%m: RiseInOrder_A failed");

  TwoFailuresKeep1oo2_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_done_o && pending_q && two_lost |-> mode_ok)
  else $error("%m: TwoFailuresKeep1oo2_A failed");

  NoRecordAtOpen_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      opening |-> !events_valid && !events_pending)
  else $error("%m: NoRecordAtOpen_A failed");

  SavedThroughPair_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      passing |-> live_q == saved_live_q && events_q == saved_events_q)
  else $error("%m: SavedThroughPair_A failed");

  RestoredExactly_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restored |-> live_q == saved_live_q && events_q == saved_events_q)
  else $error("%m: RestoredExactly_A failed");
`endif

endmodule

bind ery_health ery_health_props u_health_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_i          (in_i),
    .test_en_i     (test_en_i),
    .test_xchg_i   (test_xchg_i),
    .test_in_i     (test_in_i),
    .test_cfg_i    (test_cfg_i),
    .test_state_i  (test_state_i),
    .health_o      (health_o),
    .decide_done_o (decide_done_o),
    .live_q        (live_q),
    .events_q      (events_q),
    .events_valid  (events.valid),
    .events_pending(events.pending != '0)
);
