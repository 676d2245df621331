// model telegrams by sequence number, for the comparison of what the unit sent
tg_t             mt_words[64];
longint unsigned mt_clock[64];
bit              mt_valid[64];
int unsigned     mt_next = 0;

// pulses and levels of the model in place of the unit's, for +model_only
bit              trace = 1'b0;
peer_state_e     m_link_after;
pair_role_e      m_role_start;
bit              status_on_enable = 1'b1;
bit              m_adjust_pending;
bit              m_adjust_pulse;
logic signed [31:0] m_adjust_value;
logic signed [31:0] m_interval_c;
logic signed [31:0] m_interval_sum;
bit              m_load_pulse;
logic [31:0]     m_load_value;
longint unsigned m_last_tick;
bit              m_have_tick;
bit              mo_go;
bit              mo_adjust_valid;
logic signed [PairAdjustWidth-1:0] mo_adjust;
bit              mo_cycle_load_valid;
logic [31:0]     mo_cycle_load;
bit              mo_trip_pair;
logic [NumCfgBanks-1:0] mo_allow;
logic [NumCfgBanks-1:0] mo_reject;


// ---------------------------------------------------------------------------------------------
// event and record matching between the unit and the model

int unsigned      ev_kind[2][EventSlots];
logic [63:0]      ev_value[2][EventSlots];
longint unsigned  ev_clock[2][EventSlots];
bit               ev_used[2][EventSlots];
int unsigned      ev_pending[2] = '{0, 0};
int unsigned      ev_next[2] = '{0, 0};
longint unsigned  ev_count[NumEvents];

function automatic string event_name(int unsigned kind);
  /* verilator no_inline_task */
  case (kind)
    EvGo: return "vote go";
    EvHealthLoad: return "health load";
    EvAnalogLoad: return "analog load";
    EvMirrorLoad: return "peer mirror load";
    EvPrimary: return "primary words";
    EvTickAdjust: return "tick adjust";
    EvCycleLoad: return "cycle load";
    EvTripPair: return "TC_PAIR";
    EvLeave: return "leave primary";
    EvIsolate: return "isolate resync";
    EvSwap: return "swap allow/reject";
    EvRecord: return "EV_PAIR record";
    EvTelegram: return "telegram start";
    default: return "event";
  endcase
endfunction

// side 0 is the model, side 1 the unit
task automatic post_event(int unsigned who, int unsigned kind, logic [63:0] value);
  int unsigned slot;
  if (trace) $display("[%0d] %s %s 0x%0h", clocks, who == 0 ? "model" : "unit", event_name(kind), value);
  slot = ev_next[who];
  ev_next[who] = (slot + 1) % EventSlots;
  if (ev_used[who][slot]) begin
    fail("event slots full");
    return;
  end
  ev_used[who][slot] = 1'b1;
  ev_pending[who]++;
  ev_kind[who][slot] = kind;
  ev_value[who][slot] = value;
  ev_clock[who][slot] = clocks;
endtask

task automatic expect_event(int unsigned kind, logic [63:0] value);
  if (kind == EvGo) mo_go = 1'b1;
  if (kind == EvTickAdjust) begin
    mo_adjust_valid = 1'b1;
    mo_adjust = value[PairAdjustWidth-1:0];
  end
  if (kind == EvCycleLoad) begin
    mo_cycle_load_valid = 1'b1;
    mo_cycle_load = value[31:0];
  end
  if (kind == EvTripPair) mo_trip_pair = 1'b1;
  post_event(0, kind, value);
  if (model_only) post_event(1, kind, value);
endtask

task automatic observe_event(int unsigned kind, logic [63:0] value);
  if (!model_only) post_event(1, kind, value);
endtask

// pairs every event of the unit with one of the model of the same kind and value within the
// tolerance, oldest first; whatever is left after the tolerance is an error
task automatic match_events(bit flush);
  bit found;
  if (ev_pending[0] == 0 && ev_pending[1] == 0) return;
  // the simulator of the CI set would unroll these loops in every caller, past 9 GB
  /* verilator unroll_disable */
  for (int o = 0; o < EventSlots; o++) begin
    if (ev_used[1][o]) begin
      found = 1'b0;
      /* verilator unroll_disable */
      for (int e = 0; e < EventSlots; e++) begin
        if (!found && ev_used[0][e] && ev_kind[0][e] == ev_kind[1][o] &&
            ev_value[0][e] == ev_value[1][o] &&
            ev_clock[0][e] + longint'(Tolerance) >= ev_clock[1][o] &&
            ev_clock[1][o] + longint'(Tolerance) >= ev_clock[0][e]) begin
          found = 1'b1;
          ev_used[0][e] = 1'b0;
          ev_used[1][o] = 1'b0;
          ev_pending[0]--;
          ev_pending[1]--;
          checks++;
          ev_count[ev_kind[1][o]]++;
        end
      end
    end
  end
  for (int who = 0; who < 2; who++) begin
    /* verilator unroll_disable */
    for (int s = 0; s < EventSlots; s++) begin
      if (ev_used[who][s] && (flush || ev_clock[who][s] + 2 * Tolerance < clocks)) begin
        ev_used[who][s] = 1'b0;
        ev_pending[who]--;
        checks++;
        fail($sformatf("%s of clock %0d %s: value 0x%016h", event_name(ev_kind[who][s]),
                       ev_clock[who][s], who == 0 ? "expected, not seen" : "seen, not expected",
                       ev_value[who][s]));
      end
    end
  end
endtask

// level outputs: a value is checked only where the model held it for the tolerance on both
// sides, so that the unit may move it up to that many clocks early or late
logic [31:0] lv_model[NumLevels][LevelHistory];
logic [31:0] lv_unit[NumLevels][LevelHistory];
bit          lv_enable[NumLevels];
longint unsigned lv_checks[NumLevels];

function automatic string level_name(int unsigned kind);
  /* verilator no_inline_task */
  case (kind)
    LvRole: return "role_o";
    LvEpoch: return "epoch_o";
    LvOutRole: return "out_role_o";
    LvStandby: return "standby_o";
    LvTripPrimary: return "trip_primary_o";
    LvPrimaryValid: return "primary_valid_o";
    LvSide: return "side_o";
    LvTxIdle: return "m_tvalid_o idle";
    default: return "level";
  endcase
endfunction

task automatic check_level(int unsigned kind, logic [31:0] model_value, logic [31:0] unit_value,
                           bit enable);
  bit steady;
  for (int h = LevelHistory - 1; h > 0; h--) begin
    lv_model[kind][h] = lv_model[kind][h-1];
    lv_unit[kind][h] = lv_unit[kind][h-1];
  end
  lv_model[kind][0] = enable ? model_value : 32'hDEAD_BEEF;
  lv_unit[kind][0] = model_only ? model_value : unit_value;
  steady = 1'b1;
  for (int h = 1; h < LevelHistory; h++) begin
    if (lv_model[kind][h] !== lv_model[kind][0]) steady = 1'b0;
  end
  if (steady && lv_model[kind][Tolerance] !== 32'hDEAD_BEEF) begin
    checks++;
    lv_checks[kind]++;
    if (lv_unit[kind][Tolerance] !== lv_model[kind][Tolerance]) begin
      fail($sformatf("%s is 0x%0h, model 0x%0h", level_name(kind), lv_unit[kind][Tolerance],
                     lv_model[kind][Tolerance]));
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// model of the unit, stepped on every clock edge

// link layer, receive
peer_state_e     m_link;
bit              m_enabled;
logic [31:0]     m_id;
bit              m_boundary;
bit              m_sync;
int unsigned     m_beats;
tg_t             m_words;
logic [31:0]     m_rx_id;
bit              m_keep;
logic [31:0]     m_crc_run;
logic [31:0]     m_crc_before;
int unsigned     m_first_since;
bit              m_pending;
int unsigned     m_pending_beats;
tg_t             m_pending_words;
logic [31:0]     m_pending_last;
logic [31:0]     m_pending_crc;
logic [31:0]     m_pending_id;
bit              m_pending_keep;
int unsigned     m_pending_since;
bit              m_relearn;
logic [31:0]     m_rx_seq;
int unsigned     m_rt;
bit              m_mark_valid;
logic [31:0]     m_mark;
bit              m_echo_seen;
logic [7:0]      m_run;
logic [2:0]      m_reason;
logic [31:0]     m_valid_count;
logic [15:0]     m_short;
logic [15:0]     m_long;
logic [15:0]     m_crc_err;
logic [15:0]     m_type_err;
logic [15:0]     m_seq_err;
logic [15:0]     m_expiry;
logic [15:0]     m_invalid_since;

// link layer, transmit
bit              m_send_valid;
tg_t             m_send;
int unsigned     m_send_len;
int unsigned     m_send_beat;
bit              m_queue_valid;
tg_t             m_queue;
int unsigned     m_queue_len;
logic [31:0]     m_tx_seq;
logic [31:0]     m_sent;
logic [31:0]     m_replaced;
logic [31:0]     m_tx_id_before;

// role and epoch
bit              m_side;
bit              m_side_taken;
pair_role_e      m_role;
logic [15:0]     m_epoch;
logic [15:0]     m_newest_epoch;
bit              m_ready;
logic [7:0]      m_count;
bit              m_locked;
bit              m_cfg_equal;
int unsigned     m_wdog;
bit              m_wdog_expired;
bit              m_released;
logic [31:0]     m_release_h;
bit              m_release_trip;
bit              m_claim_again;
bit              m_settling;
bit              m_settle_cycle_valid;
logic [31:0]     m_settle_cycle;
bit              m_other_tripped;
bit              m_shown_tripped;
bit              m_tick_before;
bit              m_status_ready;
logic [31:0]     m_partner;
bit              m_tripped_before;

// handover at the primary
int unsigned     m_ho;              // 0 none, 1 accepted, 2 announced
logic [31:0]     m_ho_h;
bit              m_ho_announce_started;
bit              m_ho_status_ok;
bit              m_ho_refused;
logic [31:0]     m_ho_latest_h;

// handover at the standby
bit              m_ack;
logic [31:0]     m_ack_h;
int unsigned     m_ack_ticks;
bit              m_ack_window;
bit              m_refused;
logic [31:0]     m_refused_h;

// tracking
bit              m_kept_valid;
tg_t             m_kept;
longint unsigned m_kept_clock;
bit              m_corrected;
logic signed [31:0] m_tick_error;
logic signed [31:0] m_tick_corr;
logic [31:0]     m_pair_cycle;
bit              m_waiting;
logic [31:0]     m_wait_cycle;
longint unsigned m_limit_clock;
bit              m_go_done;
bit              m_voted_alone;
bit              m_cycle_matchpoint;
bit              m_primary_valid;
tg_t             m_primary_words;
bit              m_first_after_claim;
logic [31:0]     m_matched_total;
logic [15:0]     m_unmatched;
logic [15:0]     m_alone;
logic [15:0]     m_skip_pulse;
logic [15:0]     m_skip_loop;
logic [15:0]     m_take_ready;
logic [15:0]     m_take_unready;
logic [7:0]      m_releases;
logic [7:0]      m_refusals;
logic [7:0]      m_cancels;
logic [7:0]      m_claims;

// configuration banks
logic [NumCfgBanks-1:0] m_plan;
logic [NumCfgBanks-1:0] m_matched_before;
logic [7:0]      m_bank_wait[NumCfgBanks];
logic [2:0]      m_rejected;
bit              m_primary_this_cycle;

// records of this clock, lowest reason first
logic [3:0]      m_ready_reason;

// what the tests look at
longint unsigned stat_acting = 0;
longint unsigned stat_takeovers = 0;
longint unsigned stat_matches = 0;
longint unsigned stat_alone = 0;
longint unsigned stat_records = 0;
longint unsigned stat_sent = 0;
longint unsigned last_role_change = 0;

task automatic model_reset();
  m_link = PEER_DISABLED;
  m_enabled = 1'b0;
  m_id = '0;
  m_boundary = 1'b0;
  m_sync = 1'b0;
  m_beats = 0;
  m_words = '0;
  m_rx_id = '0;
  m_keep = 1'b0;
  m_crc_run = '0;
  m_crc_before = '0;
  m_first_since = 0;
  m_pending = 1'b0;
  m_pending_beats = 0;
  m_pending_words = '0;
  m_pending_last = '0;
  m_pending_crc = '0;
  m_pending_id = '0;
  m_pending_keep = 1'b0;
  m_pending_since = 0;
  m_relearn = 1'b1;
  m_rx_seq = '0;
  m_rt = 0;
  m_mark_valid = 1'b0;
  m_mark = '0;
  m_echo_seen = 1'b0;
  m_run = '0;
  m_reason = '0;
  m_valid_count = '0;
  m_short = '0;
  m_long = '0;
  m_crc_err = '0;
  m_type_err = '0;
  m_seq_err = '0;
  m_expiry = '0;
  m_invalid_since = '0;
  m_send_valid = 1'b0;
  m_send = '0;
  m_send_len = 0;
  m_send_beat = 0;
  m_queue_valid = 1'b0;
  m_queue = '0;
  m_queue_len = 0;
  m_tx_seq = '0;
  m_sent = '0;
  m_replaced = '0;
  m_tx_id_before = '0;
  m_side_taken = 1'b0;
  m_role = ROLE_ALONE;
  m_epoch = '0;
  m_newest_epoch = '0;
  m_ready = 1'b0;
  m_count = '0;
  m_locked = 1'b0;
  m_cfg_equal = 1'b0;
  m_wdog = 0;
  m_wdog_expired = 1'b0;
  m_released = 1'b0;
  m_release_h = '0;
  m_release_trip = 1'b0;
  m_claim_again = 1'b0;
  m_settling = 1'b0;
  m_settle_cycle_valid = 1'b0;
  m_settle_cycle = '0;
  m_other_tripped = 1'b0;
  m_shown_tripped = 1'b0;
  m_tick_before = 1'b0;
  m_status_ready = 1'b0;
  m_partner = '0;
  m_tripped_before = 1'b0;
  m_ho = 0;
  m_ho_h = '0;
  m_ho_announce_started = 1'b0;
  m_ho_status_ok = 1'b0;
  m_ho_refused = 1'b0;
  m_ho_latest_h = '0;
  m_ack = 1'b0;
  m_ack_h = '0;
  m_ack_ticks = 0;
  m_ack_window = 1'b0;
  m_refused = 1'b0;
  m_refused_h = '0;
  m_kept_valid = 1'b0;
  m_kept = '0;
  m_kept_clock = 0;
  m_corrected = 1'b0;
  m_tick_error = '0;
  m_tick_corr = '0;
  m_pair_cycle = '0;
  m_waiting = 1'b0;
  m_wait_cycle = '0;
  m_limit_clock = 0;
  m_go_done = 1'b1;
  m_voted_alone = 1'b0;
  m_cycle_matchpoint = 1'b0;
  m_primary_valid = 1'b0;
  m_primary_words = '0;
  m_first_after_claim = 1'b0;
  m_matched_total = '0;
  m_unmatched = '0;
  m_alone = '0;
  m_skip_pulse = '0;
  m_skip_loop = '0;
  m_take_ready = '0;
  m_take_unready = '0;
  m_releases = '0;
  m_refusals = '0;
  m_cancels = '0;
  m_claims = '0;
  m_plan = '0;
  m_matched_before = '0;
  for (int b = 0; b < NumCfgBanks; b++) m_bank_wait[b] = '0;
  m_rejected = '0;
  m_primary_this_cycle = 1'b0;
  m_ready_reason = '0;
  m_adjust_pending = 1'b0;
  m_adjust_pulse = 1'b0;
  m_adjust_value = '0;
  m_interval_c = '0;
  m_interval_sum = '0;
  m_load_pulse = 1'b0;
  m_load_value = '0;
  m_last_tick = 0;
  m_have_tick = 1'b0;
endtask

function automatic logic [31:0] model_status();
  logic [31:0] value;
  value = '0;
  value[1:0] = m_role;
  value[2] = m_side;
  value[3] = m_ready;
  value[4] = m_locked;
  value[5] = m_cfg_equal;
  value[7:6] = m_link;
  value[8] = m_ho != 0;
  value[9] = m_released;
  value[10] = m_ack;
  value[11] = m_ho_refused;
  value[12] = m_shown_tripped;
  value[13] = m_wdog_expired;
  value[14] = m_status_ready;
  value[15] = m_settling;
  value[23:16] = m_count;
  value[24] = m_mark_valid;
  value[25] = m_refused;
  return value;
endfunction

function automatic logic [31:0] model_commit();
  logic [31:0] value;
  logic [7:0] longest;
  value = '0;
  longest = '0;
  for (int b = 0; b < NumCfgBanks; b++) begin
    if (m_role == ROLE_STANDBY && matched[b]) value[b] = 1'b1;
    if (m_bank_wait[b] > longest) longest = m_bank_wait[b];
  end
  value[6:4] = m_rejected;
  value[15:8] = longest;
  return value;
endfunction

function automatic logic [31:0] model_register(int unsigned index);
  case (index)
    RegStatus: return model_status();
    RegEpoch: return {m_newest_epoch, m_epoch};
    RegHandover: return m_ho_latest_h;
    RegHandovers: return {m_claims, m_cancels, m_refusals, m_releases};
    RegTakeovers: return {m_take_unready, m_take_ready};
    RegTickError: return m_tick_error;
    RegTickCorr: return m_tick_corr;
    RegCycle: return m_pair_cycle;
    RegMatched: return m_matched_total;
    RegUnmatched: return {m_alone, m_unmatched};
    RegPartner: return m_partner;
    RegCommit: return model_commit();
    RegSkipped: return {m_skip_loop, m_skip_pulse};
    RegWdogCount: return 32'(m_wdog);
    RegRtCount: return 32'(m_rt);
    RegRxSeq: return m_rx_seq;
    RegTxSeq: return m_tx_seq;
    RegMark: return m_mark;
    RegValid: return m_valid_count;
    RegErrLen: return {m_long, m_short};
    RegErrCheck: return {m_type_err, m_crc_err};
    RegErrSeq: return {m_expiry, m_seq_err};
    RegTxCount: return m_sent;
    RegTxReplaced: return m_replaced;
    RegLink: return {8'd0, m_run, 13'd0, m_reason};
    default: return '0;
  endcase
endfunction

function automatic logic [31:0] record_data(pair_role_e prior, logic [3:0] reason);
  logic [31:0] value;
  value = '0;
  value[1:0] = m_role;
  value[3:2] = prior;
  value[4] = m_ready;
  value[5] = m_side;
  value[7:6] = m_link_after;
  value[11:8] = reason;
  value[31:16] = m_epoch;
  return value;
endfunction

task automatic model_record(logic [5:0] aux, logic [31:0] data);
  stat_records++;
  if (trace) $display("[%0d] model record aux %0d data 0x%08h", clocks, aux, data);
  expect_event(EvRecord, {26'd0, aux, data});
endtask

// readiness lost at once, lowest reason of the clock kept
task automatic clear_ready(logic [3:0] reason);
  if (m_ready && (m_ready_reason == 0 || reason < m_ready_reason)) m_ready_reason = reason;
  m_ready = 1'b0;
  m_count = '0;
endtask

task automatic change_role(pair_role_e role, logic [15:0] epoch, logic [3:0] reason);
  pair_role_e prior;
  prior = m_role;
  if (prior == ROLE_PRIMARY && role != ROLE_PRIMARY) begin
    expect_event(EvLeave, 64'd1);
    if (m_ho != 0) begin
      m_ho = 0;
      m_cancels = sat8(m_cancels, 1'b1);
      model_record(6'd4, record_data(prior, 4'd3));
    end
  end
  m_role = role;
  m_epoch = epoch;
  clear_ready(4'd9);
  m_locked = 1'b0;
  m_other_tripped = 1'b0;
  m_ack = 1'b0;
  m_kept_valid = 1'b0;
  m_wdog = 0;
  m_wdog_expired = 1'b0;
  if (role != ROLE_PRIMARY) m_settling = 1'b0;
  if (role == ROLE_PRIMARY && prior == ROLE_STANDBY) begin
    m_settling = 1'b1;
    m_settle_cycle_valid = 1'b0;
    expect_event(EvIsolate, 64'd1);
  end
  if (role != ROLE_STANDBY || prior != ROLE_STANDBY) m_released = 1'b0;
  m_claim_again = 1'b0;
  last_role_change = clocks;
  model_record(6'd1, record_data(prior, reason));
endtask

// decision telegram of this vote pass
function automatic tg_t build_decision();
  tg_t words;
  logic [3:0][31:0] hw;
  words = '0;
  words[3] = eval_cycle;
  words[5][0] = m_ho == 1;
  words[6] = m_ho == 1 ? eval_cycle + 32'd1 : '0;
  for (int b = 0; b < NumCfgBanks; b++) words[7+b] = m_matched_before[b] ? crc_pending[b] : crc_active[b];
  hw = health_words(health);
  for (int w = 0; w < 4; w++) words[10+w] = hw[w];
  for (int w = 0; w < 8; w++) words[14+w] = analog_trip[32*w+:32];
  words[22] = analog_group_trip;
  words[23] = peer_applied[0];
  words[24] = peer_applied[1];
  words[25] = payload_crc;
  words[26] = {pulse.valid, 26'd0, pulse.group};
  words[27] = pulse.mask;
  words[28] = {8'd0, peer_mirror.rt_count, 1'b0, peer_mirror.marked, peer_mirror.state};
  words[29] = peer_mirror.next_seq;
  words[30] = peer_mirror.mark_seq;
  words[31] = peer_mirror.held[0];
  words[32] = peer_mirror.held[1];
  return words;
endfunction

function automatic tg_t build_status();
  tg_t words;
  words = '0;
  words[3] = m_wait_cycle;
  words[4][0] = m_ready;
  words[4][1] = m_locked;
  words[4][2] = m_cfg_equal;
  words[4][3] = m_ack;
  words[4][4] = m_refused;
  words[4][15:8] = m_count;
  words[5] = m_ack ? m_ack_h : (m_refused ? m_refused_h : '0);
  for (int b = 0; b < NumCfgBanks; b++) words[6+b] = crc_active[b];
  words[9] = m_tick_error;
  return words;
endfunction

function automatic tg_t build_trip();
  tg_t words;
  words = '0;
  words[3] = cycle;
  words[4] = 32'(trip_latched);
  return words;
endfunction

function automatic tg_t build_release();
  tg_t words;
  words = '0;
  words[3] = m_release_h;
  words[4][0] = m_release_trip;
  return words;
endfunction

function automatic logic [31:0] primary_fold(logic [31:0] group_trip, logic [1:0][31:0] applied,
                                             pulse_cmd_t cmd);
  /* verilator no_inline_task */
  tg_t words;
  words = '0;
  words[0] = group_trip;
  words[1] = applied[0];
  words[2] = applied[1];
  words[3] = {cmd.valid, 26'd0, cmd.group};
  words[4] = cmd.mask;
  return fold(1088'(words[4:0]), 5 * 32);
endfunction

task automatic model_step();
  bit commit, enable_event, disable_event, id_event, auto_restart, startup_entry, relink;
  bit valid, invalid, gap, expiry, echo_restart, fault, to_ok, acting, restart_wdog, tick_restart;
  bit build, send_last, slot_free, queue_load, load, beat, known, take_over, claim_again;
  bit trip_rise, go, match, any_match, ready_now, cfg_eq, trip_eq;
  logic [2:0] reason, fault_reason;
  logic [7:0] run_next;
  logic [31:0] seq_base, own_cycle;
  logic [15:0] tg_epoch;
  logic [3:0] not_ready_reason;
  peer_state_e next_state;
  pair_role_e role_before;
  pair_type_e tg_type;
  tg_t built;
  int unsigned built_len, build_type;
  int unsigned tg_index;
  logic signed [31:0] e, c, half;
  bit pending;
  logic [3:0][31:0] hw;
  logic [NumCfgBanks-1:0] allow, reject;
  bit ready_before;

  ready_before = m_ready;
  m_role_start = m_role;
  m_ready_reason = '0;
  mo_go = 1'b0;
  mo_adjust_valid = 1'b0;
  mo_cycle_load_valid = 1'b0;
  mo_trip_pair = 1'b0;
  role_before = m_role;

  if (!m_side_taken) begin
    m_side = side;
    m_side_taken = 1'b1;
  end

  // configuration events
  commit        = m_boundary;
  enable_event  = cfg.enable && !m_enabled;
  disable_event = !cfg.enable && m_enabled;
  id_event      = cfg.enable && m_enabled && cfg.id != m_id;
  auto_restart  = commit && m_link == PEER_FAILED && cfg.enable;
  startup_entry = !disable_event && (enable_event || id_event || auto_restart);
  relink        = enable_event || disable_event || startup_entry;

  // outcome of the telegram that ended on the clock before
  valid = 1'b0;
  invalid = 1'b0;
  gap = 1'b0;
  reason = PR_NONE;
  tg_index = PairTypes;
  if (m_pending && m_pending_keep && !relink && m_link != PEER_DISABLED) begin
    tg_index = type_index(m_pending_words[0][31:24]);
    known = tg_index < PairTypes;
    if (known && m_pending_beats < type_words(pair_type_e'(tg_index))) reason = PR_SHORT;
    else if (known && m_pending_beats > type_words(pair_type_e'(tg_index))) reason = PR_LONG;
    else if (crc32p4_final(m_pending_crc) != m_pending_last) reason = PR_CRC;
    else if (!known) reason = PR_TYPE;
    else if (!m_relearn && m_pending_words[1] != m_rx_seq + 32'd1) reason = PR_SEQUENCE;
    // the pair link takes a telegram after a gap, relearns from it and counts the gap
    gap = reason == PR_SEQUENCE;
    valid = reason == PR_NONE || gap;
    invalid = reason != PR_NONE;
  end

  expiry = m_link != PEER_DISABLED && !disable_event && !startup_entry && us_tick &&
      m_rt + 1 >= 32'(cfg.wdog);
  echo_restart = valid && m_mark_valid && (m_pending_words[2] - m_mark) < 32'h8000_0000;
  fault = expiry;
  fault_reason = PR_WATCHDOG;
  if (gap) run_next = 8'd1;
  else run_next = m_run == 8'hFF ? m_run : m_run + 8'd1;
  to_ok = valid && m_link == PEER_STARTUP && run_next >= cfg.startup_count &&
      (m_echo_seen || echo_restart) && !expiry;
  acting = valid && (m_link == PEER_OK || to_ok);

  next_state = m_link;
  if (disable_event) next_state = PEER_DISABLED;
  else if (startup_entry) next_state = PEER_STARTUP;
  else if (m_link == PEER_STARTUP || m_link == PEER_OK) begin
    if (fault) next_state = PEER_FAILED;
    else if (m_link == PEER_STARTUP && to_ok) next_state = PEER_OK;
  end
  m_link_after = next_state;
  if (disable_event) next_state = PEER_DISABLED;
  else if (startup_entry) next_state = PEER_STARTUP;
  else if (m_link == PEER_STARTUP || m_link == PEER_OK) begin
    if (fault) next_state = PEER_FAILED;
    else if (m_link == PEER_STARTUP && to_ok) next_state = PEER_OK;
  end

  // role at the boundary that enables or disables pairing
  if (disable_event && m_role != ROLE_ALONE) begin
    change_role(ROLE_ALONE, '0, 4'd2);
  end else if (enable_event) begin
    change_role(ROLE_STANDBY, '0, 4'd1);
  end

  // trips seen by a standby
  trip_rise = tripped && !m_tripped_before;
  if (trip_new && m_role == ROLE_STANDBY) clear_ready(4'd4);
  if (invalid && m_role != ROLE_ALONE) clear_ready(4'd3);

  // pair watchdog of a standby, before any restart of this clock
  take_over = m_role == ROLE_STANDBY && !m_released && tick && m_wdog_expired;
  claim_again = m_role == ROLE_STANDBY && m_released && tick && (m_wdog_expired || m_claim_again);

  // acting telegram
  restart_wdog = 1'b0;
  if (acting) begin
    stat_acting++;
    tg_type = pair_type_e'(tg_index);
    tg_epoch = m_pending_words[0][23:8];
    m_newest_epoch = tg_epoch;
    if (tg_type == PT_DECISION) m_pair_cycle = m_pending_words[3];
    if (tg_type == PT_STATUS) begin
      m_partner = m_pending_words[4];
      m_status_ready = m_pending_words[4][0];
    end
    case (m_role)
      ROLE_PRIMARY: begin
        if (tg_type == PT_DECISION && tg_epoch > m_epoch) begin
          change_role(ROLE_STANDBY, tg_epoch, 4'd7);
          m_kept_valid = 1'b1;
          m_kept = m_pending_words;
          m_kept_clock = clocks;
          m_other_tripped = m_pending_words[0][4];
          m_shown_tripped = m_pending_words[0][4];
          m_corrected = 1'b1;
        end else if (tg_type == PT_STATUS && m_ho == 2 && m_ho_announce_started) begin
          m_ho_status_ok = m_pending_words[4][0] && m_pending_words[4][3] &&
              m_pending_words[5] == m_ho_h;
        end
      end
      ROLE_STANDBY: begin
        if (tg_type == PT_DECISION && tg_epoch >= m_epoch) begin
          restart_wdog = 1'b1;
          if (m_released && tg_epoch > m_epoch) m_released = 1'b0;
          m_epoch = tg_epoch;
          m_other_tripped = m_pending_words[0][4];
          m_shown_tripped = m_pending_words[0][4];
          if (m_voted_alone) begin
            clear_ready(4'd5);
            m_voted_alone = 1'b0;
          end
          m_kept_valid = 1'b1;
          m_kept = m_pending_words;
          m_kept_clock = clocks;
          if (m_pending_words[5][0]) begin
            m_ack_h = m_pending_words[6];
            m_ack_ticks = 0;
            m_ack_window = 1'b1;
          end else if (m_ack) begin
            m_ack = 1'b0;
          end
          if (!m_corrected) begin
            m_corrected = 1'b1;
            e = $signed(m_pending_since) - $signed(m_pending_words[4]) - $signed({16'd0, cfg.latency});
            half = $signed(period / 2);
            own_cycle = m_pending_words[3];
            if (e >= half) begin
              e = e - $signed(period);
              own_cycle = own_cycle - 32'd1;
            end else if (e < -half) begin
              e = e + $signed(period);
              own_cycle = own_cycle + 32'd1;
            end
            c = e;
            if (c > $signed({16'd0, cfg.slew})) c = $signed({16'd0, cfg.slew});
            if (c < -$signed({16'd0, cfg.slew})) c = -$signed({16'd0, cfg.slew});
            m_tick_error = e;
            m_tick_corr = c;
            m_locked = e <= $signed({16'd0, cfg.lock}) && e >= -$signed({16'd0, cfg.lock});
            // the sequencer adds up the pulses of an interval, so a pulse gives what is still missing
            m_adjust_value = c - m_interval_sum;
            expect_event(EvTickAdjust, 64'(m_adjust_value));
            m_interval_c = c;
            m_interval_sum = c;
            m_adjust_pending = 1'b1;
            m_adjust_pulse = 1'b1;
            if (trace) $display("[%0d] model tick error %0d correction %0d cycle %0d own %0d", clocks, e, c,
                                own_cycle, cycle);
            if (!m_ready && own_cycle != cycle) begin
              expect_event(EvCycleLoad, {32'd0, own_cycle + 32'd1});
              m_load_pulse = 1'b1;
              m_load_value = own_cycle + 32'd1;
            end
          end else begin
            e = $signed(m_pending_since) - $signed(m_pending_words[4]) - $signed({16'd0, cfg.latency});
            half = $signed(period / 2);
            if (e >= half) e = e - $signed(period);
            else if (e < -half) e = e + $signed(period);
            m_tick_error = e;
          end
        end else if (tg_type == PT_TRIP && tg_epoch >= m_epoch) begin
          m_other_tripped = m_pending_words[0][4];
          m_shown_tripped = m_pending_words[0][4];
        end else if (tg_type == PT_RELEASE && tg_epoch == m_epoch) begin
          restart_wdog = 1'b1;
          m_other_tripped = m_pending_words[0][4];
          m_shown_tripped = m_pending_words[0][4];
          if (m_ack && m_pending_words[3] == m_ack_h && cycle == m_ack_h && m_ack_window &&
              m_ready) begin
            change_role(ROLE_PRIMARY, next_epoch(m_side, tg_epoch), 4'd6);
            m_claims = sat8(m_claims, 1'b1);
            if (m_pending_words[0][4] || m_pending_words[4][0]) begin
              expect_event(EvTripPair, 64'd1);
              model_record(6'd5, record_data(m_role_start, 4'd2));
            end
          end else begin
            m_refused = 1'b1;
            m_cancels = sat8(m_cancels, 1'b1);
            m_refused_h = m_pending_words[3];
            m_ack = 1'b0;
            model_record(6'd4, record_data(m_role_start, (m_ack_window && m_ack_h == m_pending_words[3]) ?
                                                     4'd4 : 4'd5));
          end
        end else if (tg_type == PT_STATUS && epoch_of_side(m_side, tg_epoch) && tg_epoch >= m_epoch) begin
          restart_wdog = 1'b1;
        end
        if (tg_type == PT_STATUS && m_released && m_pending_words[4][4] &&
            m_pending_words[5] == m_release_h) begin
          m_claim_again = 1'b1;
          m_refused = 1'b1;
          m_refused_h = m_release_h;
        end
      end
      default: ;
    endcase
  end

  // ticks: takeover, claim again, release of a handover
  if (tick) begin
    pending = m_adjust_pending;
    m_corrected = 1'b0;
    m_adjust_pending = 1'b0;
    if (m_have_tick && m_role == ROLE_STANDBY && pending &&
        longint'(clocks - m_last_tick) > longint'(period) + longint'(m_interval_sum)) begin
      m_interval_c = $signed(32'(period)) + m_interval_sum - $signed(32'(clocks - m_last_tick));
      if (m_interval_c < -$signed({16'd0, cfg.slew})) m_interval_c = -$signed({16'd0, cfg.slew});
      m_interval_sum = m_interval_c;
      m_tick_corr = m_interval_c;
      m_adjust_pending = 1'b1;
      m_adjust_pulse = 1'b1;
      m_adjust_value = m_interval_c;
      expect_event(EvTickAdjust, 64'(m_interval_c));
    end else begin
      m_interval_c = '0;
      m_interval_sum = '0;
    end
    if (trace) $display("[%0d] model tick, interval %0d, carry %0d", clocks, clocks - m_last_tick, m_interval_c);
    m_last_tick = clocks;
    m_have_tick = 1'b1;
    if (m_ack_window) begin
      m_ack_ticks++;
      if (m_ack_ticks >= 2) begin
        m_ack_window = 1'b0;
        m_ack = 1'b0;
      end
    end
  end
  if (m_role == ROLE_STANDBY && take_over && !restart_wdog) begin
    stat_takeovers++;
    if (ready_before) m_take_ready = sat16(m_take_ready, 1'b1);
    else m_take_unready = sat16(m_take_unready, 1'b1);
    change_role(ROLE_PRIMARY, next_epoch(m_side, m_epoch), ready_before ? 4'd3 : 4'd4);
    if (!ready_before) begin
      expect_event(EvTripPair, 64'd1);
      model_record(6'd5, record_data(m_role_start, 4'd1));
    end
  end else if (m_role == ROLE_STANDBY && claim_again && !(restart_wdog && !m_claim_again)) begin
    change_role(ROLE_PRIMARY, m_epoch, 4'd8);
  end else if (m_role == ROLE_PRIMARY && tick && m_ho == 2) begin
    if (!tripped && !trip_new && m_link == PEER_OK && m_ho_status_ok) begin
      m_releases = sat8(m_releases, 1'b1);
      m_ho = 0;
      change_role(ROLE_STANDBY, m_epoch, 4'd5);
      m_released = 1'b1;
      m_release_h = m_ho_h;
      m_release_trip = 1'b0;
    end else begin
      m_ho = 0;
      m_cancels = sat8(m_cancels, 1'b1);
      model_record(6'd4, record_data(m_role_start, trip_new ? 4'd1 : 4'd2));
    end
  end
  if (m_role == ROLE_PRIMARY && m_ho != 0 && trip_new) begin
    m_ho = 0;
    m_cancels = sat8(m_cancels, 1'b1);
    model_record(6'd4, record_data(m_role_start, 4'd1));
  end
  if (m_released && tripped) m_release_trip = 1'b1;

  // pair watchdog
  if (m_role != ROLE_STANDBY || restart_wdog) begin
    m_wdog = 0;
    m_wdog_expired = 1'b0;
  end else if (us_tick && !m_wdog_expired) begin
    m_wdog++;
    if (m_wdog >= 32'(cfg.wdog)) m_wdog_expired = 1'b1;
  end

  // handover command
  if (win_req.valid && win_req.write && 32'(win_req.index) == RegCmd && win_req.safety_ok &&
      win_req.strb[0] && win_req.wdata[0] && m_role != ROLE_ALONE) begin
    not_ready_reason = '0;
    if (m_role != ROLE_PRIMARY || m_settling) not_ready_reason = 4'd1;
    else if (!m_status_ready || m_link != PEER_OK) not_ready_reason = 4'd2;
    else if (m_ho != 0) not_ready_reason = 4'd3;
    else if (tripped || trip_new) not_ready_reason = 4'd4;
    m_ho_refused = not_ready_reason != 0;
    if (m_ho_refused) begin
      m_refusals = sat8(m_refusals, 1'b1);
      model_record(6'd3, record_data(m_role_start, not_ready_reason));
    end else begin
      m_ho = 1;
      m_refused = 1'b0;
    end
  end

  // vote wait and match point
  if (eval_start) begin
    m_waiting = m_role == ROLE_STANDBY;
    m_wait_cycle = eval_cycle;
    m_limit_clock = clocks + longint'(cfg.decide_limit);
    m_go_done = 1'b0;
    m_cycle_matchpoint = 1'b0;
  end
  go = 1'b0;
  match = 1'b0;
  if (vote_ready && !m_go_done) begin
    if (m_role != ROLE_STANDBY) begin
      go = 1'b1;
    end else if (m_kept_valid && m_kept[3] == m_wait_cycle && m_kept_clock < clocks &&
                 clocks < m_limit_clock) begin
      go = 1'b1;
      match = 1'b1;
    end else if (clocks + 1 >= m_limit_clock) begin
      go = 1'b1;
    end
  end

  // a vote pass that the unit started before the model went: taken as the model's own go when
  // the model would have gone within the tolerance, and otherwise shown as a mismatch
  if (vote_start && !m_go_done && !go) begin
    go = 1'b1;
    if (m_role == ROLE_STANDBY && m_kept_valid && m_kept[3] == m_wait_cycle && m_kept_clock < clocks &&
        clocks < m_limit_clock + longint'(Tolerance)) begin
      match = 1'b1;
    end else if (!(m_role != ROLE_STANDBY || clocks + 1 + longint'(Tolerance) >= m_limit_clock)) begin
      fail($sformatf("vote pass started on clock %0d, the model waits up to clock %0d", clocks, m_limit_clock - 1));
    end
  end
  if (go) begin
    m_go_done = 1'b1;
    expect_event(EvGo, 64'd1);
    if (m_role == ROLE_STANDBY && !match) begin
      stat_alone++;
      m_alone = sat16(m_alone, 1'b1);
      m_voted_alone = 1'b1;
    end
  end
  if (match) begin
    stat_matches++;
    m_cycle_matchpoint = 1'b1;
    hw = health_words(health);
    any_match = m_kept[10] == hw[0] && m_kept[11] == hw[1] && m_kept[12] == hw[2] &&
        m_kept[13] == hw[3] && m_kept[25] == payload_crc;
    for (int w = 0; w < 8; w++) if (m_kept[14+w] != analog_trip[32*w+:32]) any_match = 1'b0;
    trip_eq = m_kept[0][4] == tripped;
    cfg_eq = 1'b1;
    for (int b = 0; b < NumCfgBanks; b++) begin
      if (!(crc_active[b] == m_kept[7+b] || (matched[b] && crc_pending[b] == m_kept[7+b]))) cfg_eq = 1'b0;
    end
    m_cfg_equal = cfg_eq;
    if (any_match) begin
      m_matched_total = sat32(m_matched_total, 1'b1);
      m_count = sat8(m_count, 1'b1);
    end else begin
      m_unmatched = sat16(m_unmatched, 1'b1);
      clear_ready(4'd2);
    end
    if (!trip_eq) clear_ready(4'd4);
    not_ready_reason = '0;
    if (!any_match) not_ready_reason = 4'd2;
    else if (!trip_eq) not_ready_reason = 4'd4;
    else if (!m_locked) not_ready_reason = 4'd6;
    else if (!cfg_eq) not_ready_reason = 4'd7;
    else if (m_link != PEER_OK) not_ready_reason = 4'd8;
    ready_now = not_ready_reason == 0 && m_count >= cfg.ready_count;
    if (m_ready && !ready_now && (m_ready_reason == 0 || not_ready_reason < m_ready_reason)) begin
      m_ready_reason = not_ready_reason;
    end
    if (!m_ready && ready_now) m_ready_reason = 4'd1;
    m_ready = ready_now;

    // loads
    expect_event(EvHealthLoad, {32'd0, fold(1088'(health_of_words(m_kept[13:10])), $bits(health_result_t))});
    expect_event(EvAnalogLoad, {32'd0, fold(1088'(m_kept[21:14]), NumAnalog)});
    expect_event(EvMirrorLoad, {32'd0, fold(1088'(mirror_of_words(m_kept)), $bits(peer_mirror_t))});
    m_primary_valid = 1'b1;
    m_primary_words = m_kept;
    expect_event(EvPrimary, {32'd0, primary_fold(m_kept[22], {m_kept[24], m_kept[23]},
                                                  pulse_cmd_t'({m_kept[26][31], m_kept[26][4:0], m_kept[27]}))});

    // acknowledgement of an announced handover
    if (m_kept[5][0] && m_kept[6] == m_ack_h && m_ack_window && m_ready && !tripped) begin
      m_ack = 1'b1;
      m_ho_latest_h = m_ack_h;
      m_refused = 1'b0;
    end
  end
  if (m_ack && (!m_ready || tripped)) m_ack = 1'b0;
  if (m_role == ROLE_STANDBY && m_waiting && go) m_waiting = 1'b0;

  // configuration boundary: swaps and rejects
  allow = '0;
  reject = '0;
  if (vote_start) begin
    m_matched_before = matched & m_plan;
    if (m_role == ROLE_PRIMARY) begin
      m_primary_this_cycle = 1'b1;
      if (m_settling && !m_settle_cycle_valid) begin
        m_settle_cycle_valid = 1'b1;
        m_settle_cycle = eval_cycle;
      end
    end
  end
  if (cfg_boundary) begin
    case (m_role)
      ROLE_ALONE: allow = matched;
      ROLE_PRIMARY: allow = matched & m_matched_before;
      default: begin
        for (int b = 0; b < NumCfgBanks; b++) begin
          if (matched[b] && m_cycle_matchpoint && crc_pending[b] == m_primary_words[7+b]) allow[b] = 1'b1;
          if (matched[b] && !allow[b]) begin
            m_bank_wait[b] = sat8(m_bank_wait[b], 1'b1);
            if (m_bank_wait[b] >= cfg.commit_wait) begin
              reject[b] = 1'b1;
              m_rejected[b] = 1'b1;
            end
          end
        end
      end
    endcase
    for (int b = 0; b < NumCfgBanks; b++) if (allow[b] || reject[b] || !matched[b]) m_bank_wait[b] = '0;
    m_matched_before = '0;
    m_primary_valid = 1'b0;
    m_cycle_matchpoint = 1'b0;
    if (matched != '0 || allow != '0 || reject != '0) expect_event(EvSwap, {58'd0, reject, allow});
  end
  mo_allow = allow;
  mo_reject = reject;
  m_plan = matched;

  // settling of a claim
  if (m_settling && m_settle_cycle_valid && (readback_good || readback_checked) &&
      readback_cycle >= m_settle_cycle) begin
    m_settling = 1'b0;
    model_record(6'd7, record_data(m_role_start, 4'd0));
  end

  // readback check
  if (readback_checked && readback_fault && m_role != ROLE_ALONE) begin
    expect_event(EvTripPair, 64'd1);
    model_record(6'd5, record_data(m_role_start, 4'd3));
  end

  // jobs not run while standing by
  if (m_role != ROLE_ALONE) begin
    m_skip_pulse = sat16(m_skip_pulse, skip_pulse);
    m_skip_loop = sat16(m_skip_loop, skip_loopback);
  end

  // round-trip watchdog and mark, with the telegram that starts on this clock
  send_last = m_send_valid && m_tready && m_send_beat == m_send_len - 1;
  slot_free = !m_send_valid || send_last;

  // telegram built on this clock, with the role of the clock after
  build = 1'b0;
  built = '0;
  built_len = 0;
  build_type = 0;
  if (cfg.enable && !disable_event) begin
    if (m_role == ROLE_PRIMARY && trip_rise && !vote_start) begin
      build = 1'b1;
      build_type = 32'(PT_TRIP);
      built = build_trip();
    end else if (m_role == ROLE_PRIMARY && vote_start) begin
      build = 1'b1;
      build_type = 32'(PT_DECISION);
      built = build_decision();
      if (m_ho == 1) begin
        m_ho = 2;
        m_ho_h = eval_cycle + 32'd1;
        m_ho_latest_h = m_ho_h;
        m_ho_announce_started = 1'b0;
        m_ho_status_ok = 1'b0;
      end
    end else if (m_role == ROLE_STANDBY && m_released && m_tick_before) begin
      build = 1'b1;
      build_type = 32'(PT_RELEASE);
      built = build_release();
    end else if (m_role == ROLE_STANDBY && !m_released && commit && (status_on_enable || !enable_event)) begin
      build = 1'b1;
      build_type = 32'(PT_STATUS);
      built = build_status();
    end
  end
  if (build) begin
    built_len = type_words(pair_type_e'(build_type));
    built[0][31:24] = type_code(pair_type_e'(build_type));
    built[0][23:8] = m_epoch;
    built[0][7:6] = m_role;
    built[0][5] = m_side;
    built[0][4] = tripped;
    built[0][3:2] = next_state;
    built[2] = enable_event ? '0 : m_rx_seq;
  end
  queue_load = m_queue_valid && !disable_event;
  seq_base = enable_event ? '0 : m_tx_seq;
  load = slot_free && (queue_load || build);

  if (disable_event || (m_link == PEER_DISABLED && !startup_entry)) begin
    m_rt = 0;
    m_mark_valid = 1'b0;
  end else if (startup_entry || expiry || echo_restart) begin
    m_rt = 0;
    m_mark_valid = load;
    if (load) m_mark = seq_base;
  end else begin
    if (us_tick) m_rt++;
    if (!m_mark_valid && load) begin
      m_mark_valid = 1'b1;
      m_mark = seq_base;
    end
  end
  if (startup_entry) m_echo_seen = 1'b0;
  else if (echo_restart) m_echo_seen = 1'b1;

  // link registers
  if ((next_state == PEER_STARTUP && m_link != PEER_STARTUP) ||
      (next_state == PEER_FAILED && m_link != PEER_FAILED)) begin
    m_relearn = 1'b1;
  end else if (valid && m_link == PEER_STARTUP) begin
    m_relearn = 1'b0;
  end
  if (startup_entry || disable_event || (invalid && !gap)) m_run = '0;
  else if (valid && m_link != PEER_FAILED) m_run = run_next;
  if (fault) m_reason = fault_reason;
  m_valid_count = sat32(m_valid_count, valid);
  m_short = sat16(m_short, invalid && reason == PR_SHORT);
  m_long = sat16(m_long, invalid && reason == PR_LONG);
  m_crc_err = sat16(m_crc_err, invalid && reason == PR_CRC);
  m_type_err = sat16(m_type_err, invalid && reason == PR_TYPE);
  m_seq_err = sat16(m_seq_err, invalid && reason == PR_SEQUENCE);
  m_expiry = sat16(m_expiry, expiry);
  if (next_state != m_link) begin
    model_record(6'd6, {sat16(m_invalid_since, invalid), 8'd0, 2'(next_state), 2'(m_link), 1'b0,
                        (next_state == PEER_FAILED && m_link != PEER_FAILED) ? fault_reason : 3'(PR_NONE)});
    m_invalid_since = '0;
  end else begin
    m_invalid_since = sat16(m_invalid_since, invalid);
  end
  if (enable_event) m_rx_seq = '0;
  else if (valid) m_rx_seq = m_pending_words[1];

  // transmitter
  if (m_send_valid && m_tready) begin
    if (m_send_beat == 0 && m_send[0][31:24] == type_code(PT_DECISION)) begin
      m_send[4] = since_tick;
      m_send[m_send_len-1] = telegram_crc(m_tx_id_before, m_send, m_send_len);
    end
    m_send_beat++;
  end
  if (send_last) begin
    m_send_valid = 1'b0;
    m_sent = sat32(m_sent, 1'b1);
  end
  if (load) begin
    if (queue_load) begin
      m_send = m_queue;
      m_send_len = m_queue_len;
    end else begin
      m_send = built;
      m_send_len = built_len;
    end
    m_send[1] = seq_base;
    m_send[m_send_len-1] = telegram_crc(tx_id_of(cfg, m_side), m_send, m_send_len);
    m_tx_id_before = tx_id_of(cfg, m_side);
    m_send_valid = 1'b1;
    m_send_beat = 0;
    stat_sent++;
    expect_event(EvTelegram, 64'(m_send[0][31:24]));
    mt_words[mt_next] = m_send;
    mt_clock[mt_next] = clocks;
    mt_valid[mt_next] = 1'b1;
    mt_next = (mt_next + 1) % 64;
    if (m_ho == 2 && m_send[0][31:24] == type_code(PT_DECISION) && m_send[5][0]) begin
      m_ho_announce_started = 1'b1;
    end
  end
  m_replaced = sat32(m_replaced, build && m_queue_valid && !slot_free);
  if (disable_event) m_queue_valid = 1'b0;
  else if (build && (m_queue_valid || !slot_free)) begin
    m_queue = built;
    m_queue_len = built_len;
    m_queue_valid = 1'b1;
  end else if (load) m_queue_valid = 1'b0;
  m_tx_seq = seq_base + 32'(load);

  // receiver framing
  m_pending = 1'b0;
  beat = s_tvalid;
  if (m_beats != 0 && relink) m_keep = 1'b0;
  if (beat && !m_sync) begin
    m_sync = s_tlast;
  end else if (beat) begin
    if (m_beats == 0) begin
      m_keep = cfg.enable && !disable_event;
      m_rx_id = tx_id_of(cfg, !m_side);
      m_crc_run = m_rx_id;
      m_first_since = since_tick;
      m_words = '0;
    end
    if (m_beats < PairTelegramWords) m_words[m_beats] = s_tdata;
    m_crc_before = m_crc_run;
    m_crc_run = crc32p4_word(m_crc_run, s_tdata);
    if (m_beats < 1000) m_beats++;
    if (s_tlast) begin
      m_pending = 1'b1;
      m_pending_beats = m_beats;
      m_pending_words = m_words;
      m_pending_last = s_tdata;
      m_pending_crc = m_crc_before;
      m_pending_keep = m_keep;
      m_pending_since = m_first_since;
      m_beats = 0;
    end
  end

  // readiness record
  if (m_role != ROLE_ALONE || role_before != ROLE_ALONE) begin
    if (m_ready != ready_before) begin
      model_record(6'd2, record_data(m_role_start, m_ready ? 4'd1 : m_ready_reason));
    end
  end

  m_link = next_state;
  m_enabled = cfg.enable;
  m_id = cfg.id;
  m_boundary = cfg_boundary;
  m_tripped_before = tripped;
  m_tick_before = tick;
endtask


// outputs of the model for the level checks
function automatic pair_role_e model_out_role();
  if (m_role == ROLE_PRIMARY && m_settling) return ROLE_STANDBY;
  return m_role;
endfunction
