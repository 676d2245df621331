// ---------------------------------------------------------------------------------------------
// the other hub of the pair, played by the bench

// transport faults on the way to the unit
localparam int unsigned FaultNone = 0;
localparam int unsigned FaultShort = 1;
localparam int unsigned FaultLong = 2;
localparam int unsigned FaultCrc = 3;
localparam int unsigned FaultWrongId = 4;
localparam int unsigned FaultType = 5;
localparam int unsigned FaultRepeat = 6;
localparam int unsigned FaultLoss = 7;
localparam int unsigned FaultReorder = 8;
localparam int unsigned FaultDelay = 9;
localparam int unsigned NumFaults = 10;

logic [31:0]     tp_data[TransportDepth];
bit              tp_last[TransportDepth];
longint unsigned tp_time[TransportDepth];
int unsigned     tp_head = 0;
int unsigned     tp_tail = 0;
bit              tp_cut = 1'b0;

function automatic int unsigned tp_count();
  return (tp_tail + TransportDepth - tp_head) % TransportDepth;
endfunction

task automatic push_beat(logic [31:0] data, bit last, longint unsigned due);
  if (tp_count() >= TransportDepth - 1) begin
    fail("transport full");
    return;
  end
  tp_data[tp_tail] = data;
  tp_last[tp_tail] = last;
  tp_time[tp_tail] = due;
  tp_tail = (tp_tail + 1) % TransportDepth;
endtask

task automatic push_telegram(tg_t words, int unsigned length, int unsigned beats,
                             longint unsigned due);
  for (int unsigned b = 0; b < beats; b++) begin
    push_beat(b < PairTelegramWords ? (b < length ? words[b] : $urandom) : $urandom,
              b == beats - 1, due);
  end
endtask

// partner state
bit              p_enabled = 1'b0;
pair_role_e      p_role = ROLE_STANDBY;
logic [15:0]     p_epoch = '0;
bit              p_tripped = 1'b0;
logic [11:0]     p_causes = '0;
bit              p_run = 1'b0;
int unsigned     p_since = 0;
int unsigned     p_period = Period;
logic [31:0]     p_cycle = '0;
logic [31:0]     p_eval = '0;
int unsigned     p_delay = 8;
bit              p_send_decision = 1'b1;
bit              p_send_status = 1'b1;
bit              p_send_trip = 1'b1;
bit              p_released = 1'b0;
logic [31:0]     p_release_h = '0;
bit              p_release_trip = 1'b0;
bit              p_announce = 1'b0;
logic [31:0]     p_announce_h = '0;
bit              p_st_ready = 1'b0;
bit              p_st_locked = 1'b0;
bit              p_st_cfg = 1'b1;
bit              p_st_ack = 1'b0;
bit              p_st_refused = 1'b0;
logic [31:0]     p_st_h = '0;
logic [7:0]      p_st_count = '0;
logic [NumCfgBanks-1:0][31:0] p_bank_crc;
logic [31:0]     p_health_flip = '0;
logic [31:0]     p_flip_cycle = 32'hFFFF_FFFF;
logic [31:0]     p_tx_seq = '0;
logic [31:0]     p_echo = '0;
peer_state_e     p_link = PEER_DISABLED;
int unsigned     p_fault = FaultNone;
int unsigned     p_random_fault_percent = 0;
int unsigned     p_delay_extra = 0;
int unsigned     faults_sent[NumFaults];
tg_t             p_last_words;
int unsigned     p_last_length = 0;
bit              p_have_last = 1'b0;
bit              p_repeat_last = 1'b0;
longint unsigned p_sent_count = 0;
bit              p_decision_late = 1'b0;
int unsigned     p_decision_delay = 0;
bit              p_ho_request = 1'b0;
bit              p_ho_pending = 1'b0;
logic [31:0]     p_ho_h = '0;
bit              p_ho_release = 1'b1;
longint unsigned p_status_at = 0;
longint unsigned p_decision_seen_clock = 0;

// received from the unit
int unsigned     p_rx_beats = 0;
tg_t             p_rx_words;
logic [31:0]     p_rx_crc;
logic [31:0]     p_rx_id;
bit              p_rx_seq_known = 1'b0;
logic [31:0]     p_rx_last_seq = '0;
int unsigned     p_rx_since = 0;
longint unsigned p_rx_start = 0;
longint unsigned p_rx_count[PairTypes];
tg_t             p_got[PairTypes];
longint unsigned p_got_clock[PairTypes];
longint unsigned p_rx_valid = 0;


function automatic logic [31:0] partner_tx_id();
  return tx_id_of(cfg, !m_side);
endfunction

function automatic tg_t partner_header(pair_type_e kind, tg_t words);
  tg_t value;
  value = words;
  value[0] = '0;
  value[0][31:24] = type_code(kind);
  value[0][23:8] = p_epoch;
  value[0][7:6] = p_role;
  value[0][5] = !m_side;
  value[0][4] = p_tripped;
  value[0][3:2] = p_link;
  value[2] = p_echo;
  return value;
endfunction

function automatic tg_t partner_decision(logic [31:0] k);
  tg_t words;
  logic [3:0][31:0] hw;
  health_result_t h;
  words = '0;
  words[3] = k;
  words[4] = p_since;
  words[5][0] = p_announce;
  words[6] = p_announce ? p_announce_h : '0;
  for (int b = 0; b < NumCfgBanks; b++) words[7+b] = p_bank_crc[b];
  h = plant_health(k);
  hw = health_words(h);
  if (k == p_flip_cycle) hw[3] = hw[3] ^ p_health_flip;
  for (int w = 0; w < 4; w++) words[10+w] = hw[w];
  for (int w = 0; w < 8; w++) words[14+w] = 32'(plant_analog(k) >> (32 * w));
  words[22] = plant_word(k, 22);
  words[23] = plant_word(k, 23);
  words[24] = plant_word(k, 24);
  words[25] = plant_payload(k - 32'd1);
  words[26] = plant_word(k, 26) & 32'h8000_001F;
  words[27] = plant_word(k, 27);
  words[28] = plant_word(k, 28) & 32'h00FF_FFF7;
  words[29] = plant_word(k, 29);
  words[30] = plant_word(k, 30);
  words[31] = plant_word(k, 31);
  words[32] = plant_word(k, 32);
  return partner_header(PT_DECISION, words);
endfunction

function automatic tg_t partner_status();
  tg_t words;
  words = '0;
  words[3] = p_eval;
  words[4] = {16'd0, p_st_count, 3'd0, p_st_refused, p_st_ack, p_st_cfg, p_st_locked, p_st_ready};
  words[5] = p_st_h;
  for (int b = 0; b < NumCfgBanks; b++) words[6+b] = p_bank_crc[b];
  words[9] = '0;
  return partner_header(PT_STATUS, words);
endfunction

function automatic tg_t partner_trip();
  tg_t words;
  words = '0;
  words[3] = p_cycle;
  words[4] = {20'd0, p_causes};
  return partner_header(PT_TRIP, words);
endfunction

function automatic tg_t partner_release();
  tg_t words;
  words = '0;
  words[3] = p_release_h;
  words[4][0] = p_release_trip;
  return partner_header(PT_RELEASE, words);
endfunction

// sends one telegram built now, through the transport and its fault of this telegram
task automatic partner_send(pair_type_e kind, tg_t built, int unsigned extra_delay);
  tg_t words, other;
  int unsigned length, fault, flip;
  longint unsigned due;
  if (!p_enabled) return;
  length = type_words(kind);
  words = built;
  words[1] = p_tx_seq;
  words[length-1] = telegram_crc(partner_tx_id(), words, length);
  fault = p_fault;
  p_fault = FaultNone;
  if (fault == FaultNone && p_random_fault_percent != 0 && $urandom % 100 < p_random_fault_percent) begin
    fault = 1 + $urandom % (NumFaults - 1);
  end
  faults_sent[fault]++;
  p_sent_count++;
  if (trace) $display("[%0d] partner sends type %0d seq %0d epoch %0d fault %0d w3 %0d w4 0x%0h w5 0x%0h", clocks, kind,
                      p_tx_seq, p_epoch, fault, words[3], words[4], words[5]);
  due = clocks + longint'(p_delay) + longint'(extra_delay);
  if (tp_cut) fault = FaultLoss;
  case (fault)
    FaultShort: push_telegram(words, length, 1 + $urandom % (length - 1), due);
    FaultLong: push_telegram(words, length, length + 1 + $urandom % 3, due);
    FaultCrc: begin
      flip = $urandom % length;
      words[flip] = words[flip] ^ (32'd1 << ($urandom % 32));
      push_telegram(words, length, length, due);
    end
    FaultWrongId: begin
      words[length-1] = telegram_crc(partner_tx_id() ^ (32'd1 << ($urandom % 32)), words, length);
      push_telegram(words, length, length, due);
    end
    FaultType: begin
      words[0][31:24] = 8'h45 + 8'($urandom % 8);
      words[length-1] = telegram_crc(partner_tx_id(), words, length);
      push_telegram(words, length, length, due);
    end
    FaultRepeat: begin
      push_telegram(words, length, length, due);
      push_telegram(words, length, length, due);
    end
    FaultLoss: ;
    FaultReorder: begin
      other = words;
      other[1] = p_tx_seq + 32'd1;
      other[length-1] = telegram_crc(partner_tx_id(), other, length);
      push_telegram(other, length, length, due);
      push_telegram(words, length, length, due);
      p_tx_seq += 32'd1;
    end
    FaultDelay: push_telegram(words, length, length, due + longint'(p_delay_extra));
    default: push_telegram(words, length, length, due);
  endcase
  if (fault != FaultShort && fault != FaultLong) begin
    p_last_words = words;
    p_last_length = length;
    p_have_last = 1'b1;
  end
  p_tx_seq += 32'd1;
endtask

// a lost hub whose last telegram the transport repeats
task automatic partner_repeat();
  if (p_have_last) push_telegram(p_last_words, p_last_length, p_last_length, clocks + longint'(p_delay));
endtask

// cycle of the other hub
bit p_tripped_before = 1'b0;

task automatic partner_clock();
  if (!p_run) return;
  p_since++;
  if (p_since >= p_period) begin
    p_since = 0;
    p_cycle += 32'd1;
    if (p_ho_pending && p_cycle == p_ho_h && p_role == ROLE_PRIMARY) begin
      p_ho_pending = 1'b0;
      if (p_ho_release && !p_tripped) begin
        p_role = ROLE_STANDBY;
        p_released = 1'b1;
        p_release_h = p_ho_h;
        p_release_trip = 1'b0;
      end
    end
    if (p_released && p_tripped) p_release_trip = 1'b1;
    if (p_released) partner_send(PT_RELEASE, partner_release(), 0);
    if (p_repeat_last) partner_repeat();
  end
  if (p_since == EvalOffset) p_eval = p_cycle;
  if (p_since == EvalOffset + AgreedClocks + 1 && p_role == ROLE_PRIMARY && p_send_decision) begin
    if (p_ho_request) begin
      p_ho_request = 1'b0;
      p_ho_pending = 1'b1;
      p_ho_h = p_cycle + 32'd1;
      p_announce = 1'b1;
      p_announce_h = p_ho_h;
    end
    partner_send(PT_DECISION, partner_decision(p_cycle), p_decision_delay);
    p_announce = 1'b0;
  end
  // a standby's boundary follows the primary's decision telegram, or its own phase without one
  if (p_role == ROLE_STANDBY && p_send_status && !p_released &&
      ((p_status_at != 0 && clocks == p_status_at) ||
       (p_since == EvalOffset + AgreedClocks + 2 + VotePassClocks &&
        clocks > p_decision_seen_clock + longint'(Period) + 2000))) begin
    partner_send(PT_STATUS, partner_status(), 0);
  end
  if (p_tripped && !p_tripped_before && p_role == ROLE_PRIMARY && p_send_trip) begin
    partner_send(PT_TRIP, partner_trip(), 0);
  end
  p_tripped_before = p_tripped;
endtask

// link state that the partner shows, from the telegrams of the unit
longint unsigned p_valid_run = 0;

// telegrams of the unit: framing and checks of the partner, then the model's words
bit view_m_tvalid;
logic [31:0] view_m_tdata;
bit view_m_tlast;
bit p_tvalid_before = 1'b0;

task automatic partner_receive();
  int unsigned kind, length;
  tg_t expected;
  logic [31:0] seq;
  int unsigned slot;
  bit ok;
  if (!(view_m_tvalid && m_tready)) return;
  if (p_rx_beats == 0) begin
    p_rx_start = clocks;
    p_rx_id = tx_id_of(cfg, m_side);
    p_rx_crc = p_rx_id;
    p_rx_words = '0;
    p_rx_since = since_tick;
  end
  if (p_rx_beats < PairTelegramWords) p_rx_words[p_rx_beats] = view_m_tdata;
  if (!view_m_tlast) p_rx_crc = crc32p4_word(p_rx_crc, view_m_tdata);
  p_rx_beats++;
  if (!view_m_tlast) begin
    checks++;
    if (p_rx_beats >= PairTelegramWords) fail("telegram of the unit without tlast on its last word");
    return;
  end
  kind = type_index(p_rx_words[0][31:24]);
  ok = 1'b1;
  checks++;
  if (kind >= PairTypes) begin
    fail($sformatf("telegram of the unit with type 0x%02h", p_rx_words[0][31:24]));
    ok = 1'b0;
  end else begin
    length = type_words(pair_type_e'(kind));
    checks++;
    if (p_rx_beats != length) begin
      fail($sformatf("telegram type 0x%02h of %0d words, want %0d", p_rx_words[0][31:24],
                     p_rx_beats, length));
      ok = 1'b0;
    end
    checks++;
    if (ok && crc32p4_final(p_rx_crc) != view_m_tdata) begin
      fail($sformatf("telegram type 0x%02h fails its CRC under 0x%08h", p_rx_words[0][31:24], p_rx_id));
      ok = 1'b0;
    end
  end
  seq = p_rx_words[1];
  if (ok) begin
    checks++;
    if (p_rx_seq_known && seq != p_rx_last_seq + 32'd1) begin
      fail($sformatf("telegram sequence %0d after %0d", seq, p_rx_last_seq));
    end
    checks++;
    if (p_rx_words[2] != '0 && p_rx_words[2] >= p_tx_seq) begin
      fail($sformatf("echo %0d of a telegram not sent, next is %0d", p_rx_words[2], p_tx_seq));
    end
    p_rx_seq_known = 1'b1;
    p_rx_last_seq = seq;
    p_echo = seq;
    p_rx_valid++;
    if (trace) $display("[%0d] partner got type %0d seq %0d epoch %0d w3 %0d w4 0x%0h w5 0x%0h w6 %0d", clocks, kind, seq,
                        p_rx_words[0][23:8], p_rx_words[3], p_rx_words[4], p_rx_words[5], p_rx_words[6]);
    p_rx_count[kind]++;
    p_got[kind] = p_rx_words;
    p_got_clock[kind] = clocks;
    if (p_valid_run < 1000) p_valid_run++;
    if (p_link == PEER_STARTUP && p_valid_run >= 2) p_link = PEER_OK;
  end else begin
    p_valid_run = 0;
    if (p_link == PEER_OK) p_link = PEER_FAILED;
  end

  // against the model's telegram of the same type that started nearest; the sequence number
  // is the unit's, so that one telegram too many or too few is one error
  slot = 64;
  for (int s = 0; s < 64; s++) begin
    if (mt_valid[s] && mt_words[s][0][31:24] == p_rx_words[0][31:24] &&
        mt_clock[s] + longint'(2 * Tolerance) >= p_rx_start && p_rx_start + longint'(2 * Tolerance) >= mt_clock[s] &&
        (slot == 64 || mt_clock[s] < mt_clock[slot])) slot = s;
  end
  for (int s = 0; s < 64; s++) begin
    if (mt_valid[s] && mt_clock[s] + 2000 < clocks) mt_valid[s] = 1'b0;
  end
  if (!model_only && ok) begin
    checks++;
    if (slot == 64) begin
      fail($sformatf("telegram type 0x%02h sequence %0d started on clock %0d by the unit, none by the model",
                     p_rx_words[0][31:24], seq, p_rx_start));
    end else begin
      expected = mt_words[slot];
      expected[1] = seq;
      if (kind == 32'(PT_DECISION)) expected[4] = p_rx_since;
      expected[length-1] = telegram_crc(tx_id_of(cfg, m_side), expected, length);
      for (int w = 0; w < PairTelegramWords; w++) begin
        if (w < length) check32($sformatf("telegram 0x%02h seq %0d word %0d", p_rx_words[0][31:24], seq, w),
                                p_rx_words[w], expected[w]);
      end
      mt_valid[slot] = 1'b0;
    end
  end
  p_rx_beats = 0;
endtask


task automatic partner_reset_link();
  p_tx_seq = '0;
  p_echo = '0;
  p_rx_seq_known = 1'b0;
  p_rx_beats = 0;
  p_valid_run = 0;
  p_link = p_enabled ? PEER_STARTUP : PEER_DISABLED;
endtask
