// ---------------------------------------------------------------------------------------------
// reactions of the other hub to the unit's telegrams

bit          p_follow = 1'b1;
bit          p_align = 1'b1;
bit          p_auto_ack = 1'b1;
bit          p_auto_claim = 1'b1;
bit          p_auto_step_down = 1'b1;
bit          p_ignore_release = 1'b0;
longint unsigned p_seen[PairTypes];

task automatic partner_react();
  tg_t words;
  if (p_rx_count[PT_DECISION] != p_seen[PT_DECISION]) begin
    p_seen[PT_DECISION] = p_rx_count[PT_DECISION];
    words = p_got[PT_DECISION];
    if (p_role == ROLE_STANDBY && p_follow && words[0][23:8] >= p_epoch) begin
      if (words[0][23:8] > p_epoch) p_released = 1'b0;
      p_epoch = words[0][23:8];
      p_decision_seen_clock = clocks;
      p_status_at = clocks + longint'(VotePassClocks) + 2;
      if (p_align) begin
        p_cycle = words[3];
        p_since = words[4] + p_delay + 36;
        p_align = 1'b0;
      end
      if (p_auto_ack && words[5][0] && p_st_ready) begin
        p_st_ack = 1'b1;
        p_st_refused = 1'b0;
        p_st_h = words[6];
      end
    end else if (p_role == ROLE_PRIMARY && p_auto_step_down && words[0][23:8] > p_epoch) begin
      p_role = ROLE_STANDBY;
      p_epoch = words[0][23:8];
    end
  end
  if (p_rx_count[PT_RELEASE] != p_seen[PT_RELEASE]) begin
    p_seen[PT_RELEASE] = p_rx_count[PT_RELEASE];
    words = p_got[PT_RELEASE];
    if (!p_ignore_release && p_role == ROLE_STANDBY && p_auto_claim && p_st_ack &&
        words[3] == p_st_h && words[0][23:8] == p_epoch) begin
      p_role = ROLE_PRIMARY;
      p_epoch = next_epoch(!m_side, p_epoch);
      p_st_ack = 1'b0;
    end
  end
  if (p_rx_count[PT_STATUS] != p_seen[PT_STATUS]) p_seen[PT_STATUS] = p_rx_count[PT_STATUS];
  if (p_rx_count[PT_TRIP] != p_seen[PT_TRIP]) p_seen[PT_TRIP] = p_rx_count[PT_TRIP];
endtask

always @(negedge clk) if (rst_n) partner_react();

// ---------------------------------------------------------------------------------------------
// bench control

string test_name;
int unsigned seed;
int unsigned tests_run = 0;
string tests_done = "";

function automatic pair_cfg_t default_cfg(bit enable);
  /* verilator no_inline_task */
  pair_cfg_t value;
  value = '0;
  value.enable = enable;
  value.startup_count = 8'd2;
  value.ready_count = 8'd2;
  value.commit_wait = 8'd3;
  value.wdog = PairWdogWidth'(182);
  value.id = 32'h0000_CAFE;
  value.latency = 16'd8;
  value.slew = 16'd64;
  value.lock = 16'd256;
  value.decide_limit = PairLimitWidth'(512);
  return value;
endfunction

task automatic bench_reset(bit hub_side);
  rst_n = 1'b0;
  side = hub_side;
  cfg = default_cfg(1'b0);
  cfg_next = cfg;
  cfg_pending = 1'b0;
  s_run = 1'b0;
  s_first = FirstTick;
  s_since = 0;
  s_cycle = '0;
  s_interval = Period;
  s_load_valid = 1'b0;
  s_phase = 0;
  s_health_flip = '0;
  s_flip_cycle = 32'hFFFF_FFFF;
  s_payload_cycle = 32'hFFFF_FFFF;
  s_readback_fault_next = 1'b0;
  s_rb_pending = 1'b0;
  ss_latched = '0;
  vote_ready = 1'b0;
  for (int b = 0; b < NumCfgBanks; b++) begin
    bank_active[b] = 32'hC0DE_0000 + 32'(b);
    bank_pending[b] = '0;
    p_bank_crc[b] = bank_active[b];
  end
  bank_matched = '0;
  for (int b = 0; b < NumCfgBanks; b++) begin
    bank_swaps[b] = 0;
    bank_rejects[b] = 0;
  end
  tp_head = 0;
  tp_tail = 0;
  tp_cut = 1'b0;
  p_enabled = 1'b0;
  p_run = 1'b0;
  p_role = ROLE_STANDBY;
  p_epoch = '0;
  p_tripped = 1'b0;
  p_released = 1'b0;
  p_announce = 1'b0;
  p_st_ready = 1'b0;
  p_st_locked = 1'b0;
  p_st_ack = 1'b0;
  p_st_refused = 1'b0;
  p_st_h = '0;
  p_fault = FaultNone;
  p_random_fault_percent = 0;
  p_send_decision = 1'b1;
  p_send_status = 1'b1;
  p_send_trip = 1'b1;
  p_repeat_last = 1'b0;
  p_decision_delay = 0;
  p_flip_cycle = 32'hFFFF_FFFF;
  p_period = Period;
  p_follow = 1'b1;
  p_align = 1'b1;
  p_auto_ack = 1'b1;
  p_auto_claim = 1'b1;
  p_auto_step_down = 1'b1;
  p_ignore_release = 1'b0;
  p_have_last = 1'b0;
  p_ho_request = 1'b0;
  p_ho_pending = 1'b0;
  p_ho_release = 1'b1;
  p_status_at = 0;
  p_decision_seen_clock = 0;
  for (int t = 0; t < PairTypes; t++) begin
    p_rx_count[t] = 0;
    p_seen[t] = 0;
    p_got[t] = '0;
  end
  partner_reset_link();
  tx_stall_percent = 0;
  tx_hold = 1'b0;
  win_req = '0;
  repeat (3) @(negedge clk);
  match_events(1'b1);
  #1 rst_n = 1'b1;
  s_run = 1'b1;
  idle(4);
endtask

// the configuration takes effect on the clock after the next boundary
task automatic commit_cfg(pair_cfg_t value);
  cfg_next = value;
  cfg_pending = 1'b1;
  if (s_first != 0) begin
    cfg = value;
    cfg_pending = 1'b0;
    return;
  end
  while (cfg_pending) next_clock();
endtask

task automatic wait_ticks(int unsigned count);
  longint unsigned target;
  target = s_ticks + longint'(count);
  while (s_ticks < target) next_clock();
endtask

task automatic wait_announced(int unsigned max_ticks);
  longint unsigned target;
  target = s_ticks + longint'(max_ticks);
  while (!p_got[PT_DECISION][5][0] && s_ticks < target) next_clock();
  expect_true("handover announced", p_got[PT_DECISION][5][0]);
endtask

task automatic wait_since(int unsigned value);
  while (s_since != value) next_clock();
endtask

// both hubs enabled; the partner starts its cycle offset clocks after the unit's tick
task automatic start_pair(int signed offset, logic [31:0] partner_cycle);
  pair_cfg_t value;
  value = cfg;
  value.enable = 1'b1;
  wait_since(EvalOffset + AgreedClocks + VotePassClocks + 10);
  p_enabled = 1'b1;
  partner_reset_link();
  p_cycle = partner_cycle;
  p_since = (Period + s_since - offset) % Period;
  p_run = 1'b1;
  commit_cfg(value);
  idle(Tolerance + 2);
endtask

task automatic trip_unit(int unsigned cause);
  ss_trip_cause = cause;
  ss_trip_request = 1'b1;
  next_clock();
endtask

task automatic acknowledge();
  ss_ack_request = 1'b1;
  next_clock();
endtask

task automatic expect_role(string what, pair_role_e role, logic [15:0] epoch);
  check32({what, ": role"}, 32'(unit_role()), 32'(role));
  check32({what, ": epoch"}, 32'(unit_epoch()), 32'(epoch));
endtask

task automatic wait_role(pair_role_e role, int unsigned max_ticks);
  longint unsigned target;
  target = s_ticks + longint'(max_ticks);
  while (unit_role() != role && s_ticks < target) next_clock();
  idle(Tolerance + 2);
endtask

function automatic logic [31:0] status_now();
  return model_status();
endfunction

// unit as a ready standby of a running primary on the other side
task automatic standby_tracking(bit hub_side, int signed offset);
  bench_reset(hub_side);
  p_role = ROLE_PRIMARY;
  p_epoch = next_epoch(!hub_side, 16'd0);
  p_align = 1'b0;
  start_pair(offset, 32'd100);
  wait_ticks(8);
endtask

// unit as the settled primary with a ready standby on the other side
task automatic primary_with_standby();
  bench_reset(1'b0);
  start_pair(40, 32'd0);
  wait_role(ROLE_PRIMARY, 8);
  p_st_ready = 1'b1;
  p_st_locked = 1'b1;
  p_st_count = 8'd5;
  wait_ticks(4);
  acknowledge();
  wait_ticks(1);
endtask

task automatic settle_check(string what);
  idle(2 * Tolerance + 2);
  match_events(1'b1);
  check_window();
endtask

// ---------------------------------------------------------------------------------------------
// tests

task automatic test_pairing_off();
  bench_reset(1'b0);
  p_enabled = 1'b1;
  partner_reset_link();
  p_role = ROLE_PRIMARY;
  p_epoch = 16'd3;
  p_run = 1'b1;
  wait_ticks(2);
  bank_pending[0] = 32'h1111_0000;
  bank_matched[0] = 1'b1;
  s_readback_fault_next = 1'b1;
  wait_ticks(3);
  expect_role("pairing off", ROLE_ALONE, 16'd0);
  expect_true("bank swapped without pairing", bank_swaps[0] == 1);
  check32("no telegram sent", 32'(p_rx_valid), 32'd0);
  settle_check("pairing off");
endtask

task automatic test_cold_start_a();
  bench_reset(1'b0);
  start_pair(60, 32'd0);
  expect_role("after enable", ROLE_STANDBY, 16'd0);
  wait_role(ROLE_PRIMARY, 8);
  expect_role("side A claims", ROLE_PRIMARY, 16'd1);
  expect_true("takeover while not ready latches TC_PAIR", ss_latched[CausePair]);
  expect_true("one takeover", m_take_unready == 1 && m_take_ready == 0);
  p_st_ready = 1'b1;
  wait_ticks(4);
  expect_true("decision telegrams received", p_rx_count[PT_DECISION] >= 3);
  expect_true("partner took epoch 1", p_epoch == 16'd1);
  settle_check("cold start A");
endtask

task automatic test_cold_start_b();
  bench_reset(1'b1);
  start_pair(-150, 32'd500);
  wait_ticks(3);
  expect_role("side B waits", ROLE_STANDBY, 16'd0);
  p_role = ROLE_PRIMARY;
  p_epoch = 16'd1;
  wait_ticks(8);
  expect_role("side B follows", ROLE_STANDBY, 16'd1);
  expect_true("cycle number taken", s_cycle >= 500 && s_cycle < 520);
  expect_true("locked and ready", m_locked && m_ready);
  expect_true("no takeover", m_take_unready == 0 && m_take_ready == 0);
  expect_true("status telegrams received", p_rx_count[PT_STATUS] >= 8);
  settle_check("cold start B");
endtask

task automatic test_takeover(bit ready);
  standby_tracking(1'b1, 30);
  if (!ready) begin
    s_flip_cycle = s_cycle + 1;
    s_health_flip = 32'h0000_0100;
    wait_ticks(2);
  end
  expect_true(ready ? "ready before the loss" : "not ready before the loss", m_ready == ready);
  p_run = 1'b0;
  wait_role(ROLE_PRIMARY, 8);
  expect_role("takeover", ROLE_PRIMARY, 16'd2);
  expect_true("TC_PAIR only when not ready", ss_latched[CausePair] == !ready);
  wait_ticks(3);
  expect_true("claim settled", !m_settling);
  settle_check("takeover");
endtask

task automatic test_handover_accepted();
  primary_with_standby();
  handover_command();
  expect_true("request accepted", m_ho == 1);
  wait_role(ROLE_STANDBY, 4);
  expect_true("released", m_released || m_epoch == 16'd2);
  wait_ticks(3);
  expect_role("after the handover", ROLE_STANDBY, 16'd2);
  expect_true("partner claimed", p_role == ROLE_PRIMARY && p_epoch == 16'd2);
  expect_true("one release", m_releases == 1);
  expect_true("release telegram sent", p_rx_count[PT_RELEASE] >= 1);
  settle_check("handover accepted");
endtask

task automatic test_handover_refused();
  // not PRIMARY
  standby_tracking(1'b1, 20);
  handover_command();
  expect_true("refused on a standby", m_ho_refused && m_refusals == 1);
  settle_check("refused as standby");

  // standby not ready
  primary_with_standby();
  p_st_ready = 1'b0;
  wait_ticks(2);
  handover_command();
  expect_true("refused, standby not ready", m_ho_refused && m_ho == 0);
  settle_check("refused, standby not ready");

  // running
  p_st_ready = 1'b1;
  p_auto_ack = 1'b0;
  wait_ticks(2);
  handover_command();
  handover_command();
  expect_true("second request refused", m_ho_refused && m_ho != 0);
  wait_ticks(2);
  expect_true("not acknowledged, cancelled", m_ho == 0 && unit_role() == ROLE_PRIMARY);
  settle_check("refused, running");

  // tripped
  trip_unit(7);
  handover_command();
  expect_true("refused, tripped", m_ho_refused && m_ho == 0);
  acknowledge();
  settle_check("refused, tripped");

  // claim not settled
  standby_tracking(1'b1, 20);
  p_run = 1'b0;
  wait_role(ROLE_PRIMARY, 8);
  handover_command();
  expect_true("refused, claim not settled", m_ho_refused);
  settle_check("refused, not settled");
endtask

task automatic test_handover_trip_tick();
  for (int d = -3; d <= 2; d++) begin
    primary_with_standby();
    handover_command();
    wait_announced(3);
    wait_since(Period - 4);
    idle(3 + d);
    trip_unit(7);
    wait_ticks(2);
    expect_true($sformatf("trip at %0d: cancelled or released, never both", d),
                (m_cancels == 1) != (m_releases == 1));
    if (d < 0) expect_true($sformatf("trip at %0d cancels", d), m_cancels == 1 && unit_role() == ROLE_PRIMARY);
    settle_check("trip around tick h");
  end
endtask

task automatic test_release_lost();
  primary_with_standby();
  p_ignore_release = 1'b1;
  handover_command();
  wait_role(ROLE_STANDBY, 4);
  expect_true("released", m_released);
  wait_ticks(2);
  p_st_ack = 1'b0;
  p_st_refused = 1'b1;
  wait_role(ROLE_PRIMARY, 4);
  expect_role("claims again at its epoch", ROLE_PRIMARY, 16'd1);
  expect_true("no pair trip on a claim again", !ss_latched[CausePair]);
  settle_check("release lost");

  // nobody answers: the released hub claims again when its watchdog expires
  primary_with_standby();
  handover_command();
  p_ignore_release = 1'b1;
  wait_role(ROLE_STANDBY, 4);
  p_run = 1'b0;
  wait_role(ROLE_PRIMARY, 8);
  expect_role("claims again on its watchdog", ROLE_PRIMARY, 16'd1);
  settle_check("release unanswered");
endtask

task automatic test_ack_lost();
  primary_with_standby();
  p_random_fault_percent = 0;
  handover_command();
  while (p_st_ack == 1'b0) next_clock();
  p_fault = FaultLoss;
  wait_ticks(2);
  expect_true("cancelled without the acknowledgement", m_cancels >= 1 && unit_role() == ROLE_PRIMARY);
  settle_check("acknowledgement lost");
endtask

task automatic test_standby_claim();
  standby_tracking(1'b1, 20);
  expect_true("ready", m_ready);
  p_ho_request = 1'b1;
  wait_role(ROLE_PRIMARY, 3);
  expect_role("claimed on the release", ROLE_PRIMARY, 16'd2);
  expect_true("no pair trip on a clean release", !ss_latched[CausePair]);
  p_released = 1'b0;
  settle_check("standby claim");

  // release past the window is refused as late
  standby_tracking(1'b1, 20);
  p_ho_request = 1'b1;
  p_ho_release = 1'b0;
  while (p_ho_request || p_ho_pending) next_clock();
  wait_ticks(2);
  p_role = ROLE_STANDBY;
  p_released = 1'b1;
  p_release_h = p_ho_h;
  wait_ticks(2);
  expect_true("late release refused", unit_role() == ROLE_STANDBY && m_refused);
  settle_check("release late");
endtask

task automatic test_split();
  bench_reset(1'b0);
  tp_cut = 1'b1;
  p_role = ROLE_PRIMARY;
  p_epoch = 16'd2;
  start_pair(50, 32'd0);
  wait_role(ROLE_PRIMARY, 8);
  expect_role("split, side A claims", ROLE_PRIMARY, 16'd1);
  tp_cut = 1'b0;
  p_auto_step_down = 1'b0;
  wait_role(ROLE_STANDBY, 8);
  expect_role("split ends, steps down", ROLE_STANDBY, 16'd2);
  settle_check("split");
endtask

task automatic test_decision_timing();
  logic [15:0] unmatched_before;
  // late, after L
  standby_tracking(1'b1, 20);
  p_decision_delay = 1200;
  wait_ticks(3);
  expect_true("voted alone", m_alone >= 2);
  expect_true("not ready after a late telegram", !m_ready);
  p_decision_delay = 0;
  wait_ticks(4);
  expect_true("ready again", m_ready);
  settle_check("decision late");

  // telegram of cycle k+1 before the vote pass of cycle k
  wait_since(EvalOffset + 10);
  partner_send(PT_DECISION, partner_decision(p_cycle + 1), 0);
  wait_ticks(1);
  expect_true("cycle voted alone", m_alone >= 3);
  settle_check("decision of the next cycle");

  // first beat on the unit's tick
  while (s_since < Period - 200) next_clock();
  partner_send(PT_DECISION, partner_decision(p_cycle), s_interval - s_since - p_delay - 1);
  wait_ticks(2);
  settle_check("decision on the tick clock");
endtask

task automatic test_tick_error();
  // wrap both ways, slew limit and lock
  standby_tracking(1'b1, Period / 2 + 300);
  wait_ticks(6);
  expect_true("locked after the wrap", m_locked);
  settle_check("wrap up");
  standby_tracking(1'b1, -(Period / 2 + 300));
  wait_ticks(6);
  expect_true("locked after the wrap down", m_locked);
  settle_check("wrap down");

  // unlock: the primary's tick jumps
  while (p_since != EvalOffset + AgreedClocks + 100) next_clock();
  p_since = p_since + 600;
  wait_ticks(2);
  expect_true("unlocked", !m_locked);
  wait_ticks(12);
  expect_true("locked again", m_locked);
  settle_check("unlock");
endtask

task automatic test_first_decision();
  longint unsigned target;
  logic [31:0] adjusts;
  bench_reset(1'b1);
  p_role = ROLE_PRIMARY;
  p_epoch = next_epoch(1'b0, 16'd0);
  p_align = 1'b0;
  adjusts = s_adjusts;
  start_pair(Period / 3, 32'd100);
  target = s_ticks + 12;
  while (s_adjusts == adjusts && s_ticks < target) next_clock();
  expect_true("a correction from the first decision telegram", s_adjusts != adjusts);
  idle(Tolerance + 2);
  check_register(RegTickError);
  settle_check("first decision");
endtask

task automatic test_commit();
  // primary: before, with and after the vote pass start
  primary_with_standby();
  wait_since(EvalOffset + 50);
  bank_pending[0] = 32'hAAAA_0000;
  bank_matched[0] = 1'b1;
  wait_ticks(1);
  expect_true("primary swaps a bank matched before the vote pass", bank_swaps[0] == 1);
  while (!vote_start) next_clock();
  bank_pending[1] = 32'hBBBB_0000;
  bank_matched[1] = 1'b1;
  wait_ticks(1);
  expect_true("bank matched at the vote pass waits a cycle", bank_swaps[1] == 0);
  wait_ticks(1);
  expect_true("then swaps", bank_swaps[1] == 1);
  settle_check("commit as primary");

  // standby: swap at a match, reject without the primary's
  standby_tracking(1'b1, 20);
  wait_since(EvalOffset + 50);
  p_bank_crc[2] = 32'hCCCC_0000;
  bank_pending[2] = 32'hCCCC_0000;
  bank_matched[2] = 1'b1;
  wait_ticks(2);
  expect_true("standby swaps on the primary's CRC", bank_swaps[2] == 1);
  bank_pending[0] = 32'hDDDD_0000;
  bank_matched[0] = 1'b1;
  wait_ticks(5);
  expect_true("standby rejects without a match", bank_rejects[0] == 1 && bank_swaps[0] == 0);
  settle_check("commit as standby, reject");

  // standby requests after the primary's swap
  p_bank_crc[1] = 32'hEEEE_0000;
  wait_ticks(2);
  bank_pending[1] = 32'hEEEE_0000;
  bank_matched[1] = 1'b1;
  wait_ticks(2);
  expect_true("late standby commit swaps", bank_swaps[1] == 1);
  settle_check("commit after the primary's");
endtask

// PAIR_COMMIT read on the clock after each boundary, where a bank that just swapped or was
// rejected no longer waits
task automatic check_after_boundary(int unsigned index);
  while (cfg_boundary !== 1'b1) next_clock();
  check_register(index);
endtask

task automatic test_commit_wait();
  int unsigned boundaries;

  // standby swap on the primary's CRC
  standby_tracking(1'b1, 20);
  wait_since(EvalOffset + 50);
  p_bank_crc[1] = 32'h5A5A_0000;
  bank_pending[1] = 32'h5A5A_0000;
  bank_matched[1] = 1'b1;
  boundaries = 0;
  while (bank_swaps[1] == 0 && boundaries < 4) begin
    check_after_boundary(RegCommit);
    boundaries++;
  end
  expect_true("standby swaps on the primary's CRC", bank_swaps[1] == 1);
  expect_true("no wait shown after the swap", win_rdata[15:8] == 8'd0 && win_rdata[2:0] == 3'b000);

  // standby reject after the commit wait
  bank_pending[0] = 32'h6B6B_0000;
  bank_matched[0] = 1'b1;
  boundaries = 0;
  while (bank_rejects[0] == 0 && boundaries < 32'(cfg.commit_wait) + 2) begin
    check_after_boundary(RegCommit);
    boundaries++;
  end
  expect_true("standby rejects after the commit wait", bank_rejects[0] == 1 && bank_swaps[0] == 0);
  expect_true("no wait shown after the reject", win_rdata[15:8] == 8'd0 && win_rdata[4]);
  settle_check("commit wait");
endtask

task automatic test_readback_trip();
  standby_tracking(1'b1, 20);
  s_readback_fault_next = 1'b1;
  wait_ticks(2);
  expect_true("readback check trips", ss_latched[CausePair]);
  settle_check("readback trip");
endtask

task automatic test_primary_trip();
  standby_tracking(1'b1, 20);
  p_tripped = 1'b1;
  p_causes = 12'h080;
  wait_ticks(2);
  expect_true("TC_PAIR_PRIMARY follows the primary", ss_latched[CausePairPrimary] && m_other_tripped);
  p_run = 1'b0;
  wait_role(ROLE_PRIMARY, 8);
  expect_true("cause gone after the takeover", !m_other_tripped);
  acknowledge();
  settle_check("primary trip");
endtask

// cases of the protocol model
task automatic test_relearn_stale();
  standby_tracking(1'b1, 20);
  p_run = 1'b0;
  p_enabled = 1'b1;
  p_repeat_last = 1'b1;
  p_run = 1'b1;
  p_send_decision = 1'b0;
  wait_role(ROLE_PRIMARY, 10);
  expect_role("takeover despite repeated copies", ROLE_PRIMARY, 16'd2);
  p_run = 1'b0;
  settle_check("relearn stale");
endtask

// repeated copies of the last decision telegram of a stopped primary, taken in OK
task automatic test_repeat_in_ok();
  standby_tracking(1'b1, 20);
  p_send_decision = 1'b0;
  p_repeat_last = 1'b1;
  wait_role(ROLE_PRIMARY, 10);
  expect_role("takeover despite copies taken in OK", ROLE_PRIMARY, 16'd2);
  p_run = 1'b0;
  settle_check("repeat in OK");
endtask

// one decision telegram lost, then one corrupted, under a ready standby
task automatic test_decision_fault();
  longint unsigned target, takeovers;
  logic [15:0] epoch;
  int unsigned fault;
  bit link_left;
  pair_cfg_t value;

  // A start-up count longer than the pair watchdog makes a failed link end in a takeover.
  standby_tracking(1'b1, 20);
  value = cfg;
  value.startup_count = 8'd8;
  commit_cfg(value);
  wait_ticks(4);
  expect_true("ready before the faults", m_ready && m_link == PEER_OK);
  epoch = unit_epoch();
  takeovers = stat_takeovers;

  link_left = 1'b0;
  for (int k = 0; k < 2; k++) begin
    fault = k == 0 ? FaultLoss : FaultCrc;
    p_fault = fault;
    target = s_ticks + 6;
    while (m_ready && s_ticks < target) begin
      next_clock();
      link_left |= m_link != PEER_OK;
    end
    expect_true($sformatf("fault %0d clears readiness", fault), !m_ready);
    while (!m_ready && s_ticks < target) begin
      next_clock();
      link_left |= m_link != PEER_OK;
    end
    expect_true($sformatf("fault %0d: readiness regained", fault), m_ready);
    expect_role($sformatf("fault %0d: still standby", fault), ROLE_STANDBY, epoch);
  end
  wait_ticks(10);
  expect_true("link stays OK", !link_left && m_link == PEER_OK);
  expect_role("no takeover", ROLE_STANDBY, epoch);
  expect_true("no takeover in the model", stat_takeovers == takeovers);
  expect_true("no TC_PAIR", !ss_latched[CausePair]);
  expect_true("both gaps counted", m_seq_err == 16'd2);
  settle_check("decision fault");
endtask

task automatic test_watchdog_phase();
  standby_tracking(1'b1, 200);
  p_send_trip = 1'b0;
  p_tripped = 1'b1;
  wait_ticks(6);
  expect_true("no takeover while the primary runs", unit_role() == ROLE_STANDBY);
  expect_true("standby follows the trip at the next decision", m_other_tripped);
  settle_check("watchdog phase");
endtask

task automatic test_takeover_readback();
  standby_tracking(1'b1, 20);
  p_run = 1'b0;
  s_readback_fault_next = 1'b0;
  wait_role(ROLE_PRIMARY, 8);
  s_readback_fault_next = 1'b1;
  wait_ticks(3);
  expect_true("new primary trips from the readback of its settling frame", ss_latched[CausePair]);
  settle_check("takeover readback");
endtask

task automatic test_return_of_primary();
  bench_reset(1'b0);
  p_role = ROLE_PRIMARY;
  p_epoch = 16'd6;
  p_align = 1'b0;
  start_pair(30, 32'd40);
  wait_ticks(8);
  expect_role("returning side A follows", ROLE_STANDBY, 16'd6);
  expect_true("no claim", m_take_ready == 0 && m_take_unready == 0);
  settle_check("return of primary");
endtask

task automatic test_random_faults(int unsigned cycles);
  standby_tracking(1'b1, 20);
  p_random_fault_percent = 8;
  p_delay_extra = 500;
  tx_stall_percent = 20;
  wait_ticks(cycles);
  p_random_fault_percent = 0;
  tx_stall_percent = 0;
  wait_ticks(4);
  settle_check("random faults");
endtask

// ---------------------------------------------------------------------------------------------
// main

bit epoch_seen = 1'b0;
logic [15:0] epoch_last = '0;

// invariants of the unit's role and epoch
always @(posedge clk) begin
  if (rst_n && !model_only && dut_role !== ROLE_ALONE) begin
    checks++;
    if (dut_role !== ROLE_PRIMARY && dut_role !== ROLE_STANDBY) fail($sformatf("role_o is %b", dut_role));
    if (epoch_seen && dut_epoch < epoch_last) fail($sformatf("epoch fell from %0d to %0d", epoch_last, dut_epoch));
    if (dut_role === ROLE_PRIMARY && !epoch_of_side(m_side, dut_epoch)) begin
      fail($sformatf("PRIMARY at epoch %0d of the other side", dut_epoch));
    end
    if (dut_out_role === ROLE_PRIMARY && dut_role !== ROLE_PRIMARY) fail("frames marked PRIMARY on a standby");
    epoch_seen = 1'b1;
    epoch_last = dut_epoch;
  end else begin
    epoch_seen = 1'b0;
  end
  if (rst_n && p_role == ROLE_PRIMARY && unit_role() == ROLE_PRIMARY && p_epoch == unit_epoch()) begin
    fail("both hubs PRIMARY at one epoch");
  end
end

function automatic bit selected(string name);
  return test_name == "pair_ctrl" || test_name == "all" || test_name == name;
endfunction

task automatic run(string name);
  tests_run++;
  tests_done = {tests_done, " ", name};
  $display("[%0d] test %s", clocks, name);
endtask

initial begin
  int unsigned random_cycles;
  if (!$value$plusargs("test=%s", test_name)) test_name = "all";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 40;
  if ($test$plusargs("model_only")) model_only = 1'b1;
  if ($test$plusargs("trace")) trace = 1'b1;
  if ($test$plusargs("no_status_on_enable")) status_on_enable = 1'b0;
  void'($urandom(seed));
  plant_salt = mix32(32'h5EED_0001, seed);
  for (int f = 0; f < NumFaults; f++) faults_sent[f] = 0;
  for (int k = 0; k < NumEvents; k++) ev_count[k] = 0;
  for (int k = 0; k < NumLevels; k++) lv_checks[k] = 0;
  for (int b = 0; b < NumCfgBanks; b++) begin
    bank_swaps[b] = 0;
    bank_rejects[b] = 0;
  end
  model_reset();
  #1;

  if (selected("pairing_off")) begin run("pairing_off"); test_pairing_off(); end
  if (selected("cold_start_a")) begin run("cold_start_a"); test_cold_start_a(); end
  if (selected("cold_start_b")) begin run("cold_start_b"); test_cold_start_b(); end
  if (selected("takeover_ready")) begin run("takeover_ready"); test_takeover(1'b1); end
  if (selected("takeover_not_ready")) begin run("takeover_not_ready"); test_takeover(1'b0); end
  if (selected("handover_accepted")) begin run("handover_accepted"); test_handover_accepted(); end
  if (selected("handover_refused")) begin run("handover_refused"); test_handover_refused(); end
  if (selected("handover_trip_tick")) begin run("handover_trip_tick"); test_handover_trip_tick(); end
  if (selected("release_lost")) begin run("release_lost"); test_release_lost(); end
  if (selected("ack_lost")) begin run("ack_lost"); test_ack_lost(); end
  if (selected("standby_claim")) begin run("standby_claim"); test_standby_claim(); end
  if (selected("split")) begin run("split"); test_split(); end
  if (selected("decision_timing")) begin run("decision_timing"); test_decision_timing(); end
  if (selected("tick_error")) begin run("tick_error"); test_tick_error(); end
  if (selected("first_decision")) begin run("first_decision"); test_first_decision(); end
  if (selected("commit")) begin run("commit"); test_commit(); end
  if (selected("readback_trip")) begin run("readback_trip"); test_readback_trip(); end
  if (selected("primary_trip")) begin run("primary_trip"); test_primary_trip(); end
  if (selected("relearn_stale")) begin run("relearn_stale"); test_relearn_stale(); end
  if (selected("decision_fault")) begin run("decision_fault"); test_decision_fault(); end
  if (selected("repeat_in_ok")) begin run("repeat_in_ok"); test_repeat_in_ok(); end
  if (selected("watchdog_phase")) begin run("watchdog_phase"); test_watchdog_phase(); end
  if (selected("takeover_readback")) begin run("takeover_readback"); test_takeover_readback(); end
  if (selected("return_of_primary")) begin run("return_of_primary"); test_return_of_primary(); end
  if (selected("random_faults")) begin run("random_faults"); test_random_faults(random_cycles); end
  if (selected("commit_wait")) begin run("commit_wait"); test_commit_wait(); end

  match_events(1'b1);
  $display("%0d checks, %0d errors, %0d clocks, tests:%s", checks, errors, clocks, tests_done);
  $display("model: %0d acting telegrams, %0d takeovers, %0d matches, %0d voted alone, %0d records, %0d sent",
           stat_acting, stat_takeovers, stat_matches, stat_alone, stat_records, stat_sent);
  for (int k = 0; k < NumEvents; k++) $display("  %s: %0d matched", event_name(k), ev_count[k]);
  for (int k = 0; k < NumLevels; k++) $display("  %s: %0d checked", level_name(k), lv_checks[k]);
  if (tests_run == 0) fail($sformatf("no test named %s", test_name));
  if (checks < (tests_run > 1 ? MinChecks : MinChecks / 20)) fail($sformatf("only %0d checks", checks));
  print_verdict();
  $finish;
end
