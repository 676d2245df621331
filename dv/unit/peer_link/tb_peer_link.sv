module tb_peer_link;
  import ery_pkg::*;

  localparam longint unsigned WatchdogClocks = 4_000_000;
  localparam int unsigned TickClocks = 16;
  localparam int unsigned VoteOffset = 1;
  localparam int unsigned LocalOffset = 3;
  localparam int unsigned BoundaryOffset = 38;
  localparam int unsigned TransportDepth = 4096;

  // window indices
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

  // transport faults of the peer
  localparam int unsigned FaultNone = 0;
  localparam int unsigned FaultShort = 1;
  localparam int unsigned FaultLong = 2;
  localparam int unsigned FaultCrc = 3;
  localparam int unsigned FaultWrongId = 4;
  localparam int unsigned FaultType = 5;
  localparam int unsigned FaultRepeat = 6;
  localparam int unsigned FaultSkip = 7;
  localparam int unsigned FaultReorder = 8;
  localparam int unsigned FaultInsert = 9;
  localparam int unsigned NumFaults = 10;

  typedef logic [PeerTelegramWords-1:0][31:0] telegram_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  initial #1 rst_n = 1'b0;

  // stimulus
  logic                  s_tvalid = 1'b0;
  logic [31:0]           s_tdata = '0;
  logic                  s_tlast = 1'b0;
  logic                  m_tready = 1'b1;
  peer_cfg_t             cfg;
  logic                  cfg_boundary = 1'b0;
  logic                  us_tick = 1'b0;
  logic                  vote_start = 1'b0;
  logic [GroupWidth-1:0] vote_group = '0;
  logic                  local_valid = 1'b0;
  vote_out_t             local_in = '0;
  logic                  tripped = 1'b0;
  sys_mode_e             mode = MODE_2OO4;
  win_req_t              win_req = '0;
  pair_role_e            role = ROLE_ALONE;
  logic [PairEpochWidth-1:0] epoch = '0;
  logic                  mirror_load = 1'b0;
  peer_mirror_t          mirror_in = '0;
  logic                  override_valid = 1'b0;
  logic [1:0][31:0]      override = '1;

  // results
  logic                  s_tready;
  logic                  m_tvalid;
  logic [31:0]           m_tdata;
  logic                  m_tlast;
  logic [31:0]           vote_peer_trip;
  win_rsp_t              win_rsp;
  logic                  trip;
  logic                  event_valid;
  event_req_t            event_out;
  logic                  state_change;
  peer_mirror_t          mirror_out;
  logic [1:0][31:0]      applied_out;

  ery_peer_link dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_tvalid_i      (s_tvalid),
      .s_tready_o      (s_tready),
      .s_tdata_i       (s_tdata),
      .s_tlast_i       (s_tlast),
      .m_tvalid_o      (m_tvalid),
      .m_tready_i      (m_tready),
      .m_tdata_o       (m_tdata),
      .m_tlast_o       (m_tlast),
      .cfg_i           (cfg),
      .cfg_boundary_i  (cfg_boundary),
      .us_tick_i       (us_tick),
      .vote_start_i    (vote_start),
      .vote_group_i    (vote_group),
      .vote_peer_trip_o(vote_peer_trip),
      .local_valid_i   (local_valid),
      .local_i         (local_in),
      .tripped_i       (tripped),
      .mode_i          (mode),
      .win_req_i       (win_req),
      .win_rsp_o       (win_rsp),
      .trip_o          (trip),
      .event_valid_o   (event_valid),
      .event_o         (event_out),
      .state_change_o  (state_change),
      .role_i          (role),
      .epoch_i         (epoch),
      .mirror_load_i   (mirror_load),
      .mirror_i        (mirror_in),
      .mirror_o        (mirror_out),
      .applied_override_valid_i(override_valid),
      .applied_override_i(override),
      .applied_o       (applied_out)
  );

  `include "tb_checks.svh"

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired after %0d clocks", WatchdogClocks);
    $finish;
  end

  // CRC-32P4 bit by bit from its parameters, bytes of each word from bits 7:0 up

  function automatic logic [31:0] reflect32(logic [31:0] value);
    logic [31:0] result;
    for (int b = 0; b < 32; b++) result[b] = value[31-b];
    return result;
  endfunction

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'd0, data};
    for (int b = 0; b < 8; b++) begin
      if (value[0]) value = (value >> 1) ^ reflect32(Crc32P4Poly);
      else value = value >> 1;
    end
    return value;
  endfunction

  function automatic logic [31:0] crc_telegram(logic [31:0] id, telegram_t words);
    logic [31:0] crc;
    logic [31:0] word;
    crc = id;
    for (int w = 0; w < PeerTelegramWords - 1; w++) begin
      word = words[w];
      for (int b = 0; b < 4; b++) crc = crc_byte(crc, 8'(word >> (8 * b)));
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  function automatic logic [15:0] sat16(logic [15:0] value, bit step);
    return (step && value != 16'hFFFF) ? value + 16'd1 : value;
  endfunction

  function automatic logic [31:0] sat32(logic [31:0] value, bit step);
    return (step && value != 32'hFFFF_FFFF) ? value + 32'd1 : value;
  endfunction

  // the second simulator takes no variable index into a member of a packed structure
  function automatic peer_map_entry_t map_entry(peer_cfg_t value, int k);
    return k == 0 ? value.map[0] : value.map[1];
  endfunction

  function automatic logic [GroupWidth-1:0] tx_group(peer_cfg_t value, int k);
    return k == 0 ? value.tx_group[0] : value.tx_group[1];
  endfunction

  function automatic peer_cfg_t reset_cfg();
    peer_cfg_t value;
    value = '0;
    value.startup_count = 8'd3;
    value.wdog = PeerWdogWidth'(300_000);
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // local cycle: vote pass, pre-peer words, configuration boundary

  int unsigned period = 120;
  int unsigned phase = 0;
  int unsigned tick_count = 0;
  longint unsigned vote_starts = 0;
  longint unsigned boundaries = 0;
  logic [NumGroups-1:0][31:0] local_source;
  bit random_local = 1'b1;
  peer_cfg_t cfg_next;
  bit cfg_pending = 1'b0;

  initial begin
    cfg = reset_cfg();
    cfg_next = reset_cfg();
    local_source = '0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      phase        <= 0;
      vote_start   <= 1'b0;
      local_valid  <= 1'b0;
      cfg_boundary <= 1'b0;
      us_tick      <= 1'b0;
    end else begin
      phase <= (phase + 1) % period;
      vote_start <= phase == 0;
      vote_group <= (phase >= VoteOffset && phase < VoteOffset + NumGroups) ?
          GroupWidth'(phase - VoteOffset) : '0;
      if (phase == 0 && random_local) begin
        for (int g = 0; g < NumGroups; g++) local_source[g] = $urandom;
      end
      if (phase >= LocalOffset && phase < LocalOffset + NumGroups) begin
        local_valid <= 1'b1;
        local_in.group <= GroupWidth'(phase - LocalOffset);
        local_in.local_energize <= local_source[phase-LocalOffset];
        local_in.energize <= local_source[phase-LocalOffset] & $urandom;
        local_in.last <= phase == LocalOffset + NumGroups - 1;
      end else begin
        local_valid <= 1'b0;
        local_in <= vote_out_t'($urandom);
      end
      cfg_boundary <= phase == BoundaryOffset;
      if (phase == BoundaryOffset + 1 && cfg_pending) begin
        cfg <= cfg_next;
        cfg_pending = 1'b0;
      end
      tick_count <= (tick_count + 1) % TickClocks;
      us_tick <= tick_count == 0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // transport toward the unit, and the peer that feeds it

  logic [31:0] transport_data[TransportDepth];
  bit transport_last[TransportDepth];
  longint unsigned transport_time[TransportDepth];
  int unsigned transport_head = 0;
  int unsigned transport_tail = 0;
  int unsigned transport_delay = 0;
  int unsigned rx_gap_percent = 0;

  function automatic int unsigned transport_count();
    return (transport_tail + TransportDepth - transport_head) % TransportDepth;
  endfunction

  task automatic push_beat(logic [31:0] data, bit last, longint unsigned due);
    if (transport_count() == TransportDepth - 1) begin
      fail("transport full");
      return;
    end
    transport_data[transport_tail] = data;
    transport_last[transport_tail] = last;
    transport_time[transport_tail] = due;
    transport_tail = (transport_tail + 1) % TransportDepth;
  endtask

  task automatic push_telegram(telegram_t words, int unsigned beats);
    for (int unsigned b = 0; b < beats; b++) begin
      push_beat(b < PeerTelegramWords ? words[b] : $urandom, b == beats - 1,
                clocks + longint'(transport_delay));
    end
  endtask

  int unsigned peer_period = 0;
  int unsigned peer_count = 0;
  logic [31:0] peer_id = 32'h0000_BEEF;
  logic [31:0] peer_seq = '0;
  logic [31:0] peer_echo = '0;
  logic [1:0][31:0] peer_words = '1;
  bit peer_tripped = 1'b0;
  logic [7:0] peer_epoch = '0;
  int unsigned peer_fault = FaultNone;
  bit peer_babble = 1'b0;
  telegram_t peer_last_sent = '0;
  int unsigned faults_sent[NumFaults];
  int unsigned peer_skipped = 0;

  function automatic telegram_t peer_build(logic [31:0] seq, logic [31:0] id, logic [7:0] ttype);
    telegram_t words;
    words[0] = {ttype, peer_epoch, peer_tripped, 3'(MODE_2OO4), 2'b00, 2'(PEER_OK), 8'd0};
    words[1] = seq;
    words[2] = peer_echo;
    words[3] = peer_words[0];
    words[4] = peer_words[1];
    words[5] = crc_telegram(id, words);
    return words;
  endfunction

  task automatic peer_send();
    telegram_t words;
    telegram_t other;
    int unsigned fault;
    int unsigned flip;
    if (transport_count() > TransportDepth - 64) begin
      peer_skipped++;
      return;
    end
    fault = peer_fault;
    peer_fault = FaultNone;
    faults_sent[fault]++;
    words = peer_build(peer_seq, peer_id, PeerTelegramType);
    case (fault)
      FaultShort: push_telegram(words, 1 + $urandom % 5);
      FaultLong: push_telegram(words, 7 + $urandom % 3);
      FaultCrc: begin
        flip = $urandom % PeerTelegramWords;
        words[flip] = words[flip] ^ (32'd1 << ($urandom % 32));
        push_telegram(words, 6);
      end
      FaultWrongId: push_telegram(peer_build(peer_seq, peer_id ^ (32'd1 << ($urandom % 32)),
                                             PeerTelegramType), 6);
      FaultType: push_telegram(peer_build(peer_seq, peer_id, 8'h32), 6);
      FaultRepeat: push_telegram(peer_last_sent, 6);
      FaultSkip: begin
        push_telegram(peer_build(peer_seq + 32'd1, peer_id, PeerTelegramType), 6);
        peer_seq += 32'd2;
      end
      FaultReorder: begin
        other = peer_build(peer_seq + 32'd1, peer_id, PeerTelegramType);
        push_telegram(other, 6);
        push_telegram(words, 6);
        peer_seq += 32'd2;
        peer_last_sent = words;
      end
      FaultInsert: begin
        other = peer_build(peer_seq + 32'd2 + $urandom % 1000, peer_id, PeerTelegramType);
        push_telegram(other, 6);
        push_telegram(words, 6);
        peer_seq += 32'd1;
        peer_last_sent = words;
      end
      default: begin
        push_telegram(words, 6);
        peer_seq += 32'd1;
        peer_last_sent = words;
      end
    endcase
  endtask

  // transmit side backpressure
  int unsigned tx_stall_percent = 0;
  bit tx_hold = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (peer_babble) begin
        if (transport_count() < 4) push_beat($urandom, $urandom % 2 == 0, clocks);
      end else if (peer_period != 0) begin
        peer_count++;
        if (peer_count >= peer_period) begin
          peer_count = 0;
          peer_send();
        end
      end
    end
    if (transport_count() != 0 && transport_time[transport_head] <= clocks &&
        ($urandom % 100) >= rx_gap_percent) begin
      s_tvalid <= 1'b1;
      s_tdata  <= transport_data[transport_head];
      s_tlast  <= transport_last[transport_head];
    end else begin
      s_tvalid <= 1'b0;
      s_tdata  <= $urandom;
      s_tlast  <= $urandom % 2 == 0;
    end
    m_tready <= !tx_hold && ($urandom % 100) >= tx_stall_percent;
  end

  // ---------------------------------------------------------------------------------------------
  // window: test accesses and a background reader of every register

  bit win_test = 1'b0;
  bit background_reads = 1'b1;
  bit win_last_err;
  logic [31:0] win_last_rdata;

  always @(negedge clk) begin
    if (!win_test) begin
      win_req <= '0;
      if (rst_n && background_reads && $urandom % 4 == 0) begin
        win_req.valid <= 1'b1;
        win_req.write <= $urandom % 16 == 0;
        win_req.index <= ($urandom % 8 == 0) ? WindowIndexWidth'($urandom) :
            WindowIndexWidth'($urandom % 16);
        win_req.wdata <= $urandom & 32'hFFFF_FFFE;
        win_req.strb <= 4'hF;
        win_req.safety_ok <= $urandom % 2 == 0;
      end
    end
  end

  // tests act after the drivers of the falling edge
  task automatic next_clock();
    @(negedge clk);
    #1;
  endtask

  task automatic idle(int unsigned count);
    repeat (count) next_clock();
  endtask

  task automatic win_access(bit write, int unsigned index, logic [31:0] wdata, bit safety_ok,
                            logic [3:0] strb);
    win_test = 1'b1;
    next_clock();
    win_req.valid = 1'b1;
    win_req.write = write;
    win_req.index = WindowIndexWidth'(index);
    win_req.wdata = wdata;
    win_req.strb = strb;
    win_req.safety_ok = safety_ok;
    win_req.port = 1'b0;
    @(posedge clk);
    win_last_err = win_rsp.err;
    win_last_rdata = win_rsp.rdata;
    next_clock();
    win_req = '0;
    win_test = 1'b0;
  endtask

  task automatic read_reg(int unsigned index, output logic [31:0] value);
    win_access(1'b0, index, '0, 1'b0, 4'h0);
    value = win_last_rdata;
  endtask

  task automatic restart_command(bit safety_ok);
    win_access(1'b1, RegCmd, 32'h1, safety_ok, 4'h1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // reference model of the link, stepped on every clock edge

  peer_state_e     m_state;
  bit              m_enabled;
  logic [31:0]     m_tx_id;
  logic [31:0]     m_rx_id;
  bit              m_boundary;
  bit              m_ready;
  bit              m_sync;
  int unsigned     m_beats;
  telegram_t       m_words;
  logic [31:0]     m_id;
  bit              m_keep;
  bit              m_pending;
  int unsigned     m_pending_beats;
  telegram_t       m_pending_words;
  logic [31:0]     m_pending_id;
  bit              m_pending_keep;
  bit              m_relearn;
  logic [31:0]     m_seq;
  logic [5:0]      m_flags;
  int unsigned     m_wdog;
  bit              m_mark_valid;
  logic [31:0]     m_mark;
  bit              m_echo_seen;
  logic [7:0]      m_run;
  bit              m_refused;
  logic [2:0]      m_reason;
  logic [1:0][31:0] m_held;
  logic [1:0][31:0] m_newest;
  logic [1:0][31:0] m_applied;
  logic [1:0]      m_effect;
  logic [1:0][GroupWidth-1:0] m_target;
  logic [31:0]     m_valid_count;
  logic [15:0]     m_short;
  logic [15:0]     m_long;
  logic [15:0]     m_crc;
  logic [15:0]     m_type;
  logic [15:0]     m_sequence;
  logic [15:0]     m_expiry;
  logic [15:0]     m_invalid_since;
  bit              m_send_valid;
  telegram_t       m_send;
  int unsigned     m_send_beat;
  bit              m_queue_valid;
  telegram_t       m_queue;
  logic [31:0]     m_tx_seq;
  logic [31:0]     m_sent;
  logic [31:0]     m_replaced;
  logic [1:0][31:0] m_local;
  bit              m_event_valid;
  logic [31:0]     m_event_data;
  logic [7:0]      m_rx_epoch;
  logic [7:0]      m_epoch_relearns;
  logic [15:0]     m_epoch_drops;

  // what the tests look at
  longint unsigned startup_entries = 0;
  longint unsigned state_changes = 0;
  longint unsigned events_seen = 0;
  longint unsigned valid_taken = 0;
  longint unsigned last_valid_clock = 0;
  longint unsigned last_beat_clock = 0;
  longint unsigned vote_start_clock = 0;
  bit last_take_held = 1'b0;

  task automatic model_reset();
    m_state = PEER_DISABLED;
    m_enabled = 1'b0;
    m_tx_id = '0;
    m_rx_id = '0;
    m_boundary = 1'b0;
    m_ready = 1'b0;
    m_sync = 1'b0;
    m_beats = 0;
    m_words = '0;
    m_id = '0;
    m_keep = 1'b0;
    m_pending = 1'b0;
    m_pending_beats = 0;
    m_pending_words = '0;
    m_pending_id = '0;
    m_pending_keep = 1'b0;
    m_relearn = 1'b1;
    m_seq = '0;
    m_flags = '0;
    m_wdog = 0;
    m_mark_valid = 1'b0;
    m_mark = '0;
    m_echo_seen = 1'b0;
    m_run = '0;
    m_refused = 1'b0;
    m_reason = '0;
    m_held = '1;
    m_newest = '1;
    m_applied = '1;
    m_effect = '0;
    m_target = '0;
    m_valid_count = '0;
    m_short = '0;
    m_long = '0;
    m_crc = '0;
    m_type = '0;
    m_sequence = '0;
    m_expiry = '0;
    m_invalid_since = '0;
    m_send_valid = 1'b0;
    m_send = '0;
    m_send_beat = 0;
    m_queue_valid = 1'b0;
    m_queue = '0;
    m_tx_seq = '0;
    m_sent = '0;
    m_replaced = '0;
    m_local = '0;
    m_event_valid = 1'b0;
    m_event_data = '0;
    m_rx_epoch = '0;
    m_epoch_relearns = '0;
    m_epoch_drops = '0;
  endtask

  function automatic logic [31:0] model_status();
    logic [31:0] value;
    value = '0;
    value[1:0] = m_state;
    value[4:2] = m_reason;
    value[6] = m_refused;
    value[12:7] = m_flags;
    value[23:16] = m_run;
    value[24] = m_mark_valid;
    return value;
  endfunction

  function automatic logic [31:0] model_register(int unsigned index);
    case (index)
      RegStatus: return model_status();
      RegRxSeq: return m_seq;
      RegTxSeq: return m_tx_seq;
      RegMark: return m_mark;
      RegWdogCount: return 32'(m_wdog);
      RegHeld: return m_held[0];
      RegHeld + 1: return m_held[1];
      RegApplied: return m_applied[0];
      RegApplied + 1: return m_applied[1];
      RegValid: return m_valid_count;
      RegErrLen: return {m_long, m_short};
      RegErrCheck: return {m_type, m_crc};
      RegErrSeq: return {m_expiry, m_sequence};
      RegTxCount: return m_sent;
      RegTxReplaced: return m_replaced;
      RegEpoch: return {m_epoch_drops, m_epoch_relearns, m_rx_epoch};
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] model_peer_trip(logic [GroupWidth-1:0] group);
    logic [31:0] value;
    value = '0;
    for (int k = 0; k < 2; k++) begin
      if (m_effect[k] && m_target[k] == group) value |= ~m_applied[k];
    end
    return value;
  endfunction

  // outputs of the clock, before the edge moves the model on
  task automatic compare_outputs();
    bit mapped;
    bit want_err;
    if (!rst_n) begin
      checks++;
      if (s_tready !== 1'b0 || m_tvalid !== 1'b0) fail("a beat taken or offered in reset");
      return;
    end
    checks++;
    if (s_tready !== m_ready) fail($sformatf("tready %b, model %b", s_tready, m_ready));
    checks++;
    if (m_tvalid !== m_send_valid) fail($sformatf("tx tvalid %b, model %b", m_tvalid, m_send_valid));
    if (m_send_valid) begin
      check32($sformatf("tx beat %0d", m_send_beat), m_tdata, m_send[m_send_beat]);
      checks++;
      if (m_tlast !== (m_send_beat == PeerTelegramWords - 1)) fail("tx tlast");
    end
    checks++;
    if (trip !== (cfg.trip_on_loss && role != ROLE_STANDBY &&
                  (m_state == PEER_STARTUP || m_state == PEER_FAILED))) begin
      fail($sformatf("trip_o %b in state %0d", trip, m_state));
    end
    checks++;
    if (event_valid !== m_event_valid || state_change !== m_event_valid) begin
      fail($sformatf("event valid %b, state change %b, model %b", event_valid, state_change,
                     m_event_valid));
    end
    if (m_event_valid) begin
      check32("EV_PEER data", event_out.data, m_event_data);
      checks++;
      if (event_out.etype != EV_PEER || event_out.aux != '0) fail("EV_PEER type or aux");
    end
    if (event_valid === 1'b1) events_seen++;
    check32($sformatf("peer trip of group %0d", vote_group), vote_peer_trip,
            model_peer_trip(vote_group));
    if (win_req.valid) begin
      mapped = 32'(win_req.index) <= RegEpoch;
      want_err = !mapped || (win_req.write && (32'(win_req.index) != RegCmd ||
                                               !win_req.safety_ok));
      checks++;
      if (win_rsp.ready !== 1'b1) fail("window not ready at once");
      checks++;
      if (win_rsp.err !== want_err) begin
        fail($sformatf("window %s of index %0d: err %b, want %b", win_req.write ? "write" : "read",
                       win_req.index, win_rsp.err, want_err));
      end
      check32($sformatf("window index %0d", win_req.index), win_rsp.rdata,
              (want_err || win_req.write) ? '0 : model_register(32'(win_req.index)));
    end
  endtask

  task automatic model_step();
    bit commit, enable_event, disable_event, id_event, command, restart_taken, restart_refused;
    bit auto_restart, startup_entry, relink;
    bit valid, invalid, expiry, echo_restart, fault, to_ok, take_held;
    bit build, send_last, slot_free, queue_load, load, beat;
    bit loaded, standby, sample, stale, higher;
    logic [7:0] epoch_step;
    logic [2:0] reason, fault_reason, change_reason;
    logic [7:0] run_next;
    logic [31:0] seq_base;
    peer_state_e next_state;
    telegram_t built;
    logic [1:0][31:0] held_before;
    peer_map_entry_t entry;

    commit        = m_boundary;
    enable_event  = cfg.enable && !m_enabled;
    disable_event = !cfg.enable && m_enabled;
    id_event      = cfg.enable && m_enabled && (cfg.tx_id != m_tx_id || cfg.rx_id != m_rx_id);
    command = win_req.valid && win_req.write && 32'(win_req.index) == RegCmd &&
        win_req.safety_ok && win_req.strb[0] && win_req.wdata[0];
    restart_taken   = command && m_state == PEER_FAILED;
    restart_refused = command && m_state != PEER_FAILED;
    auto_restart    = commit && cfg.auto_restart && m_state == PEER_FAILED;
    startup_entry   = !disable_event && (enable_event || id_event || restart_taken || auto_restart);
    relink          = enable_event || disable_event || startup_entry;
    loaded  = mirror_load && m_state != PEER_DISABLED && !disable_event && !startup_entry;
    standby = role == ROLE_STANDBY;
    sample  = vote_start && !override_valid;

    // mirror state of this clock, the held words after it
    check32("mirror state", 32'(mirror_out.state), 32'(m_state));
    check32("mirror next sequence number", mirror_out.next_seq, m_tx_seq);
    check32("mirror mark", mirror_out.mark_seq, m_mark);
    check32("mirror mark flag", 32'(mirror_out.marked), 32'(m_mark_valid));
    check32("mirror watchdog count", 32'(mirror_out.rt_count), 32'(m_wdog));

    // outcome of the telegram that ended on the clock before
    valid = 1'b0;
    invalid = 1'b0;
    stale = 1'b0;
    higher = 1'b0;
    reason = PR_NONE;
    if (m_pending && m_pending_keep && !relink && m_state != PEER_DISABLED) begin
      epoch_step = m_pending_words[0][23:16] - m_rx_epoch;
      higher = epoch_step != 0 && !epoch_step[7];
      if (m_pending_beats < PeerTelegramWords) reason = PR_SHORT;
      else if (m_pending_beats > PeerTelegramWords) reason = PR_LONG;
      else if (crc_telegram(m_pending_id, m_pending_words) != m_pending_words[5]) reason = PR_CRC;
      else if (m_pending_words[0][31:24] != PeerTelegramType) reason = PR_TYPE;
      else if (!m_relearn && epoch_step[7]) stale = 1'b1;
      else if (!m_relearn && !higher && m_pending_words[1] != m_seq + 32'd1) reason = PR_SEQUENCE;
      valid = !stale && reason == PR_NONE;
      invalid = !stale && reason != PR_NONE;
    end

    expiry = m_state != PEER_DISABLED && !disable_event && !startup_entry && !loaded && us_tick &&
        m_wdog + 1 >= 32'(cfg.wdog);
    echo_restart = valid && m_mark_valid && (m_pending_words[2] - m_mark) < 32'h8000_0000;
    fault = expiry || invalid;
    fault_reason = expiry ? PR_WATCHDOG : reason;
    run_next = m_run == 8'hFF ? m_run : m_run + 8'd1;
    to_ok = valid && run_next >= cfg.startup_count && (m_echo_seen || echo_restart);

    next_state = m_state;
    if (disable_event) next_state = PEER_DISABLED;
    else if (startup_entry) next_state = PEER_STARTUP;
    else if (loaded) next_state = mirror_in.state == PEER_DISABLED ? PEER_STARTUP : mirror_in.state;
    else if (m_state == PEER_STARTUP || m_state == PEER_OK) begin
      if (fault) next_state = PEER_FAILED;
      else if (m_state == PEER_STARTUP && to_ok) next_state = PEER_OK;
    end

    // transmit decisions
    build      = commit && cfg.enable && !standby;
    send_last  = m_send_valid && m_tready && m_send_beat == PeerTelegramWords - 1;
    slot_free  = !m_send_valid || send_last;
    queue_load = m_queue_valid && !disable_event && !standby;
    seq_base   = enable_event ? '0 : loaded ? mirror_in.next_seq : m_tx_seq;
    load       = slot_free && (queue_load || build);
    built = '0;
    built[0][31:24] = PeerTelegramType;
    built[0][23:16] = epoch[7:0];
    built[0][15] = tripped;
    built[0][14:12] = mode;
    built[0][9:8] = next_state;
    built[2] = enable_event ? '0 : m_seq;
    built[3] = tripped ? '0 : m_local[0];
    built[4] = tripped ? '0 : m_local[1];

    // watchdog and mark
    if (disable_event || (m_state == PEER_DISABLED && !startup_entry)) begin
      m_wdog = 0;
      m_mark_valid = 1'b0;
    end else if (loaded) begin
      m_wdog = 32'(mirror_in.rt_count);
      m_mark_valid = mirror_in.marked;
      m_mark = mirror_in.mark_seq;
    end else if (startup_entry || expiry || echo_restart) begin
      m_wdog = 0;
      m_mark_valid = load;
      if (load) m_mark = seq_base;
    end else begin
      if (us_tick) m_wdog++;
      if (!m_mark_valid && load) begin
        m_mark_valid = 1'b1;
        m_mark = seq_base;
      end
    end
    if (startup_entry || loaded) m_echo_seen = 1'b0;
    else if (echo_restart) m_echo_seen = 1'b1;

    // link registers
    if ((next_state == PEER_STARTUP && m_state != PEER_STARTUP) ||
        (next_state == PEER_FAILED && m_state != PEER_FAILED)) begin
      m_relearn = 1'b1;
    end else if (valid && m_state != PEER_FAILED) begin
      m_relearn = 1'b0;
    end
    if (startup_entry || disable_event) m_run = '0;
    else if (valid && m_state != PEER_FAILED) m_run = run_next;
    if (restart_taken) m_refused = 1'b0;
    else if (restart_refused) m_refused = 1'b1;
    if (fault) m_reason = fault_reason;

    // held and applied words
    take_held = valid && (m_state == PEER_STARTUP || m_state == PEER_OK);
    held_before = m_held;
    for (int k = 0; k < 2; k++) begin
      if (startup_entry) begin
        m_held[k] = '1;
        m_newest[k] = '1;
      end else begin
        if (loaded) m_held[k] = mirror_in.held[k];
        else m_held[k] = (sample ? m_newest[k] : m_held[k]) &
            (take_held ? m_pending_words[3+k] : 32'hFFFF_FFFF);
        if (take_held) m_newest[k] = m_pending_words[3+k];
      end
      if (vote_start) begin
        entry = map_entry(cfg, k);
        m_effect[k] = m_state != PEER_DISABLED && entry.enable;
        m_target[k] = entry.group;
        if (override_valid) m_applied[k] = override[k];
        else if (!m_effect[k]) m_applied[k] = '1;
        else if (m_state == PEER_OK) m_applied[k] = held_before[k];
        else m_applied[k] = entry.action ? '0 : '1;
      end
    end

    check32("mirror held word 0", mirror_out.held[0], m_held[0]);
    check32("mirror held word 1", mirror_out.held[1], m_held[1]);
    check32("applied word 0 given", applied_out[0], m_applied[0]);
    check32("applied word 1 given", applied_out[1], m_applied[1]);

    // counters and record
    m_valid_count = sat32(m_valid_count, valid);
    m_epoch_relearns = m_epoch_relearns == '1 ? m_epoch_relearns :
        m_epoch_relearns + 8'(valid && higher);
    m_epoch_drops = sat16(m_epoch_drops, stale);
    m_short = sat16(m_short, invalid && reason == PR_SHORT);
    m_long = sat16(m_long, invalid && reason == PR_LONG);
    m_crc = sat16(m_crc, invalid && reason == PR_CRC);
    m_type = sat16(m_type, invalid && reason == PR_TYPE);
    m_sequence = sat16(m_sequence, invalid && reason == PR_SEQUENCE);
    m_expiry = sat16(m_expiry, expiry);
    change_reason = (next_state == PEER_FAILED && m_state != PEER_FAILED) ? fault_reason : PR_NONE;
    m_event_valid = next_state != m_state;
    if (m_event_valid) begin
      m_event_data = {sat16(m_invalid_since, invalid), 8'd0, 2'(next_state), 2'(m_state), 1'b0,
                      change_reason};
      m_invalid_since = '0;
      state_changes++;
    end else begin
      m_invalid_since = sat16(m_invalid_since, invalid);
    end
    if (startup_entry) startup_entries++;
    if (valid) begin
      valid_taken++;
      last_valid_clock = clocks;
    end
    last_take_held = take_held;

    // sequence and flags of the newest valid telegram
    if (enable_event) begin
      m_seq = '0;
      m_flags = '0;
      m_rx_epoch = '0;
    end else if (valid) begin
      m_seq = m_pending_words[1];
      m_rx_epoch = m_pending_words[0][23:16];
      m_flags = {m_pending_words[0][9:8], m_pending_words[0][14:12], m_pending_words[0][15]};
    end

    // transmitter
    if (m_send_valid && m_tready) m_send_beat++;
    if (send_last) begin
      m_send_valid = 1'b0;
      m_sent = sat32(m_sent, 1'b1);
    end
    if (load) begin
      m_send = queue_load ? m_queue : built;
      m_send[1] = seq_base;
      m_send[5] = crc_telegram(cfg.tx_id, m_send);
      m_send_valid = 1'b1;
      m_send_beat = 0;
    end
    m_replaced = sat32(m_replaced, build && m_queue_valid && !slot_free);
    if (disable_event || standby) m_queue_valid = 1'b0;
    else if (build && (m_queue_valid || !slot_free)) begin
      m_queue = built;
      m_queue_valid = 1'b1;
    end else if (load) m_queue_valid = 1'b0;
    m_tx_seq = seq_base + 32'(load);

    // receiver framing
    m_pending = 1'b0;
    beat = s_tvalid && m_ready;
    if (m_beats != 0 && relink) m_keep = 1'b0;
    if (beat && !m_sync) begin
      m_sync = s_tlast;
    end else if (beat) begin
      if (m_beats == 0) begin
        m_keep = cfg.enable;
        m_id = cfg.rx_id;
      end
      if (m_beats < PeerTelegramWords) m_words[m_beats] = s_tdata;
      if (m_beats <= PeerTelegramWords) m_beats++;
      if (s_tlast) begin
        m_pending = 1'b1;
        m_pending_beats = m_beats;
        m_pending_words = m_words;
        m_pending_id = m_id;
        m_pending_keep = m_keep;
        m_beats = 0;
      end
    end
    m_ready = 1'b1;

    if (local_valid) begin
      for (int k = 0; k < 2; k++) begin
        if (local_in.group == tx_group(cfg, k)) m_local[k] = local_in.local_energize;
      end
    end

    m_state = next_state;
    m_enabled = cfg.enable;
    m_tx_id = cfg.tx_id;
    m_rx_id = cfg.rx_id;
    m_boundary = cfg_boundary;
  endtask

  // ---------------------------------------------------------------------------------------------
  // the peer's view of the telegrams the unit sends

  telegram_t peer_rx_words;
  int unsigned peer_rx_beats = 0;
  logic [31:0] peer_rx_id;
  logic [31:0] tx_id_before = '0;
  bit peer_expect_valid = 1'b0;
  logic [31:0] peer_expect = '0;
  longint unsigned peer_telegrams = 0;
  telegram_t peer_newest = '0;
  bit m_tvalid_before = 1'b0;

  task automatic peer_receive();
    if (m_tvalid && !m_tvalid_before) peer_rx_id = tx_id_before;
    if (m_tvalid && m_tready) begin
      if (peer_rx_beats < PeerTelegramWords) peer_rx_words[peer_rx_beats] = m_tdata;
      peer_rx_beats++;
      if (m_tlast) begin
        begin
          peer_telegrams++;
          checks++;
          if (peer_rx_beats != PeerTelegramWords) fail($sformatf("peer got %0d beats", peer_rx_beats));
          check32("CRC of a sent telegram under PEER_TX_ID", peer_rx_words[5],
                  crc_telegram(peer_rx_id, peer_rx_words));
          checks++;
          if (peer_rx_words[0][31:24] != PeerTelegramType) fail("sent telegram type");
          if (peer_expect_valid) check32("sent sequence number", peer_rx_words[1], peer_expect);
          peer_expect_valid = 1'b1;
          peer_expect = peer_rx_words[1] + 32'd1;
          peer_echo = peer_rx_words[1];
          peer_newest = peer_rx_words;
        end
        peer_rx_beats = 0;
      end
    end
    m_tvalid_before = m_tvalid;
    tx_id_before = cfg.tx_id;
  endtask

  always @(posedge clk) begin
    clocks++;
    compare_outputs();
    if (!rst_n) begin
      model_reset();
    end else begin
      if (cfg.enable && !m_enabled) peer_expect_valid = 1'b0;
      peer_receive();
      if (s_tvalid && s_tready) transport_head = (transport_head + 1) % TransportDepth;
      if (vote_start) begin
        vote_starts++;
        vote_start_clock = clocks;
      end
      if (s_tvalid && s_tready && s_tlast) last_beat_clock = clocks;
      if (cfg_boundary) boundaries++;
      model_step();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // test helpers

  task automatic commit(peer_cfg_t value);
    cfg_next = value;
    cfg_pending = 1'b1;
    while (cfg_pending) next_clock();
    next_clock();
  endtask

  task automatic wait_state(peer_state_e want, int unsigned cycles, string what);
    longint unsigned limit;
    limit = clocks + longint'(cycles) * period;
    while (m_state != want && clocks < limit) next_clock();
    checks++;
    if (m_state != want) fail($sformatf("%s: link state %0d, want %0d", what, m_state, want));
  endtask

  task automatic wait_vote_start();
    next_clock();
    while (!vote_start) next_clock();
    next_clock();
  endtask

  function automatic peer_cfg_t link_cfg();
    peer_cfg_t value;
    value = reset_cfg();
    value.enable = 1'b1;
    value.trip_on_loss = 1'b1;
    value.startup_count = 8'd3;
    value.wdog = PeerWdogWidth'(60);
    value.tx_id = 32'h0000_CAFE;
    value.rx_id = 32'h0000_BEEF;
    value.tx_group[0] = GroupWidth'(4);
    value.tx_group[1] = GroupWidth'(17);
    value.map[0].enable = 1'b1;
    value.map[0].group = GroupWidth'(9);
    value.map[0].action = 1'b1;
    value.map[1].enable = 1'b1;
    value.map[1].group = GroupWidth'(22);
    value.map[1].action = 1'b0;
    return value;
  endfunction

  task automatic peer_defaults();
    peer_period = 40;
    peer_count = 0;
    peer_id = 32'h0000_BEEF;
    peer_words = '1;
    peer_tripped = 1'b0;
    peer_fault = FaultNone;
    peer_babble = 1'b0;
    transport_delay = 0;
    rx_gap_percent = 0;
    tx_stall_percent = 0;
    tx_hold = 1'b0;
  endtask

  task automatic bring_up(string what);
    if (m_state == PEER_FAILED) restart_command(1'b1);
    wait_state(PEER_OK, 30, what);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    cfg = reset_cfg();
    cfg_pending = 1'b0;
    peer_rx_beats = 0;
    peer_expect_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // tests

  task automatic test_crc();
    telegram_t words;
    logic [31:0] crc;
    string text;
    $display("test: CRC-32P4 check values");
    text = "123456789";
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++) crc = crc_byte(crc, text[i]);
    check32("CRC of 123456789", crc ^ 32'hFFFF_FFFF, 32'h1697_D06A);
    words = '0;
    words[0] = 32'h3100_4200;
    words[1] = 32'h0000_0010;
    words[2] = 32'h0000_000F;
    words[3] = 32'hFFFF_FFFF;
    words[4] = 32'hFFFF_0000;
    check32("telegram CRC under 0xCAFE", crc_telegram(32'h0000_CAFE, words), 32'hC673_4910);
    check32("telegram CRC under 0xBEEF", crc_telegram(32'h0000_BEEF, words), 32'hB2F8_2424);
  endtask

  task automatic test_reset_values();
    logic [31:0] value;
    $display("test: reset values");
    for (int i = 0; i <= RegTxReplaced; i++) read_reg(i, value);
    read_reg(RegStatus, value);
    check32("PEER_STATUS after reset", value, 32'h0);
    read_reg(RegApplied, value);
    check32("PEER_APPLIED0 after reset", value, 32'hFFFF_FFFF);
    read_reg(RegHeld + 1, value);
    check32("PEER_HELD1 after reset", value, 32'hFFFF_FFFF);
    idle(3 * period);
    expect_true("nothing sent while disabled", m_sent == 0 && peer_telegrams == 0);
  endtask

  task automatic test_startup();
    logic [31:0] value;
    longint unsigned first;
    $display("test: valid stream to OK");
    peer_defaults();
    peer_seq = 32'hFFFF_FFF0;
    first = peer_telegrams;
    commit(link_cfg());
    expect_true("STARTUP after the enabling boundary", m_state == PEER_STARTUP && trip);
    wait_state(PEER_OK, 20, "valid stream");
    expect_true("no trip once OK", !trip);
    expect_true("at least three valid telegrams before OK", m_valid_count >= 3);
    read_reg(RegStatus, value);
    check32("state in PEER_STATUS", 32'(value[1:0]), 32'(PEER_OK));
    idle(4 * period);
    expect_true("telegrams sent", peer_telegrams > first + 3);
    expect_true("sequence wrapped", peer_seq < 32'h100);
  endtask

  task automatic test_invalid_reasons();
    logic [31:0] value;
    logic [2:0] want;
    longint unsigned changes;
    $display("test: every invalid reason");
    for (int unsigned fault = FaultShort; fault < NumFaults; fault++) begin
      peer_defaults();
      bring_up("before a fault");
      idle(period);
      changes = events_seen;
      peer_fault = fault;
      wait_state(PEER_FAILED, 4, $sformatf("fault %0d", fault));
      case (fault)
        FaultShort: want = PR_SHORT;
        FaultLong: want = PR_LONG;
        FaultCrc, FaultWrongId: want = PR_CRC;
        FaultType: want = PR_TYPE;
        default: want = PR_SEQUENCE;
      endcase
      read_reg(RegStatus, value);
      check32($sformatf("reason of fault %0d", fault), 32'(value[4:2]), 32'(want));
      idle(2);
      expect_true("one EV_PEER for the failure", events_seen == changes + 1);
      check32("reason in EV_PEER", 32'(m_event_data[2:0]), 32'(want));
    end
    peer_defaults();
    bring_up("after the faults");
  endtask

  task automatic test_restart_command();
    logic [31:0] value;
    $display("test: restart command");
    peer_defaults();
    bring_up("before the command");
    restart_command(1'b1);
    read_reg(RegStatus, value);
    expect_true("restart refused while OK", value[6] && value[1:0] == PEER_OK);
    restart_command(1'b0);
    expect_true("PEER_CMD without the safety gate is refused", win_last_err);
    win_access(1'b1, RegCmd, 32'h1, 1'b1, 4'h2);
    expect_true("a write without byte 0 is no command", m_state == PEER_OK);
    win_access(1'b1, RegStatus, 32'h1, 1'b1, 4'hF);
    expect_true("PEER_STATUS write refused", win_last_err);
    read_reg(63, value);
    expect_true("unmapped read refused", win_last_err);
    read_reg(RegCmd, value);
    expect_true("PEER_CMD reads 0", !win_last_err && value == 0);
    peer_fault = FaultCrc;
    wait_state(PEER_FAILED, 4, "CRC fault before the restart");
    idle(5);
    restart_command(1'b1);
    read_reg(RegStatus, value);
    expect_true("restart taken in FAILED", value[6] == 1'b0 && value[1:0] == PEER_STARTUP);
    wait_state(PEER_OK, 20, "after the restart");
  endtask

  task automatic test_auto_restart();
    peer_cfg_t value;
    longint unsigned entries;
    longint unsigned boundary_count;
    longint unsigned changes;
    longint unsigned events;
    $display("test: automatic restart under a babbling link");
    peer_defaults();
    value = link_cfg();
    value.auto_restart = 1'b1;
    commit(value);
    bring_up("before babbling");
    entries = startup_entries;
    boundary_count = boundaries;
    changes = state_changes;
    events = events_seen;
    peer_period = 0;
    peer_babble = 1'b1;
    idle(8 * period);
    peer_babble = 1'b0;
    idle(8);
    expect_true($sformatf("%0d restarts in %0d boundaries", startup_entries - entries,
                          boundaries - boundary_count),
                startup_entries - entries <= boundaries - boundary_count &&
                startup_entries - entries >= 4);
    expect_true("one EV_PEER per state change", events_seen - events == state_changes - changes);
    expect_true("many invalid telegrams", m_short + m_long + m_crc > 20);
    peer_defaults();
    wait_state(PEER_OK, 20, "automatic restart after babbling");
    value.auto_restart = 1'b0;
    commit(value);
  endtask

  task automatic test_watchdog();
    logic [31:0] value;
    logic [15:0] expiries;
    $display("test: round-trip watchdog");
    peer_defaults();
    bring_up("before the delay");
    expiries = m_expiry;
    for (int i = 0; i < 10; i++) begin
      wait_vote_start();
      read_reg(RegWdogCount, value);
      expect_true("watchdog restarted by echoes", value < 60);
    end
    expect_true("no expiry while echoes return", m_expiry == expiries);
    transport_delay = 60 * TickClocks - 20;
    wait_state(PEER_FAILED, 20, "delaying queue");
    read_reg(RegStatus, value);
    check32("watchdog reason", 32'(value[4:2]), 32'(PR_WATCHDOG));
    expect_true("expiry counted", m_expiry == expiries + 1);
    check32("EV_PEER reason of the expiry", 32'(m_event_data[2:0]), 32'(PR_WATCHDOG));
    idle(70 * TickClocks);
    expect_true("the watchdog runs on in FAILED", m_expiry >= expiries + 2);
    transport_delay = 0;
    idle(2 * period);
    restart_command(1'b1);
    wait_state(PEER_OK, 20, "after the delay ends");
  endtask

  task automatic test_held_words();
    logic [31:0] value;
    $display("test: held AND between vote starts");
    peer_defaults();
    peer_period = 9;
    bring_up("before the short demand");
    wait_vote_start();
    idle(30);
    peer_words[0] = ~(32'd1 << 5);
    idle(peer_period + 1);
    peer_words[0] = '1;
    wait_vote_start();
    read_reg(RegApplied, value);
    checks++;
    if (value[5] !== 1'b0) fail("a one-telegram demand did not reach the vote pass");
    expect_true("other bits energized", (value | (32'd1 << 5)) == '1);
    wait_vote_start();
    read_reg(RegApplied, value);
    check32("demand over", value, '1);
  endtask

  task automatic test_vote_start_edge();
    telegram_t words;
    logic [31:0] value;
    $display("test: telegram ending on the vote start clock");
    peer_defaults();
    bring_up("before the edge telegram");
    peer_period = 0;
    idle(2 * period);
    while (phase != period - PeerTelegramWords + 1) next_clock();
    peer_words[0] = ~(32'd1 << 7);
    words = peer_build(peer_seq, peer_id, PeerTelegramType);
    push_telegram(words, 6);
    peer_seq++;
    peer_words[0] = '1;
    wait_vote_start();
    expect_true("last beat on the vote start clock", last_beat_clock == vote_start_clock);
    read_reg(RegApplied, value);
    check32("not in the pass that starts with its last beat", value, '1);
    wait_vote_start();
    read_reg(RegApplied, value);
    check32("in the next pass", value, ~(32'd1 << 7));
    peer_period = 40;
    wait_state(PEER_OK, 4, "after the edge telegram");
  endtask

  task automatic test_actions();
    logic [31:0] value;
    peer_cfg_t setting;
    $display("test: applied words per action while not OK");
    peer_defaults();
    bring_up("before the actions");
    peer_words = '0;
    idle(2 * period);
    read_reg(RegApplied, value);
    check32("OK applies the held word 0", value, '0);
    peer_period = 0;
    peer_words = '1;
    wait_state(PEER_FAILED, 20, "silent peer");
    wait_vote_start();
    read_reg(RegApplied, value);
    check32("de-energize action", value, '0);
    read_reg(RegApplied + 1, value);
    check32("ignore action", value, '1);
    setting = link_cfg();
    setting.map[0].enable = 1'b0;
    commit(setting);
    wait_vote_start();
    read_reg(RegApplied, value);
    check32("disabled entry", value, '1);
    commit(link_cfg());
    peer_defaults();
    bring_up("after the actions");
  endtask

  task automatic test_backpressure();
    logic [31:0] sequence_before;
    logic [31:0] replaced_before;
    $display("test: transmit rule under backpressure");
    peer_defaults();
    bring_up("before the stall");
    wait_vote_start();
    sequence_before = m_tx_seq;
    replaced_before = m_replaced;
    tx_hold = 1'b1;
    idle(5 * period);
    expect_true("one telegram in flight and one queued started", m_tx_seq == sequence_before + 1);
    expect_true($sformatf("replaced %0d", m_replaced - replaced_before),
                m_replaced - replaced_before >= 3);
    tx_hold = 1'b0;
    tx_stall_percent = 70;
    idle(6 * period);
    tx_stall_percent = 0;
    peer_defaults();
    bring_up("after the stall");
  endtask

  task automatic test_tripped();
    $display("test: zero words while tripped, pre-peer words otherwise");
    peer_defaults();
    bring_up("before the trip");
    random_local = 1'b0;
    for (int g = 0; g < NumGroups; g++) local_source[g] = $urandom | 32'h1;
    idle(2 * period);
    check32("cross word 0 from the local group", peer_newest[3], local_source[4]);
    check32("cross word 1 from the local group", peer_newest[4], local_source[17]);
    tripped = 1'b1;
    idle(2 * period);
    check32("cross word 0 while tripped", peer_newest[3], '0);
    check32("cross word 1 while tripped", peer_newest[4], '0);
    expect_true("tripped flag sent", peer_newest[0][15]);
    tripped = 1'b0;
    random_local = 1'b1;
    idle(2 * period);
  endtask

  task automatic test_config_changes();
    peer_cfg_t setting;
    logic [31:0] valid_before;
    logic [15:0] errors_before;
    $display("test: enable, disable and ID change with telegrams in flight");
    peer_defaults();
    bring_up("before the changes");
    rx_gap_percent = 60;
    idle(2 * period);
    setting = link_cfg();
    setting.rx_id = 32'h0000_BEEE;
    peer_id = 32'h0000_BEEE;
    commit(setting);
    idle(4 * period);
    bring_up("after an RX ID change");
    tx_stall_percent = 80;
    wait_vote_start();
    idle(BoundaryOffset + 3);
    setting.enable = 1'b0;
    commit(setting);
    expect_true("disabled", m_state == PEER_DISABLED && !trip);
    valid_before = m_valid_count;
    errors_before = m_short + m_long + m_crc + m_sequence;
    idle(3 * period);
    expect_true("nothing counted while disabled", m_valid_count == valid_before &&
                m_short + m_long + m_crc + m_sequence == errors_before);
    expect_true("sending stopped", !m_send_valid);
    setting.enable = 1'b1;
    commit(setting);
    idle(4);
    expect_true("sequence restarts at 0", m_tx_seq <= 1);
    setting.tx_id = 32'h0000_CAFF;
    commit(setting);
    peer_defaults();
    peer_id = setting.rx_id;
    idle(2 * period);
    bring_up("after the TX ID change");
    commit(link_cfg());
    peer_defaults();
    idle(2 * period);
    bring_up("back to the first IDs");
  endtask

  task automatic test_reset_in_flight();
    $display("test: reset with telegrams in flight both ways");
    peer_defaults();
    bring_up("before the reset");
    rx_gap_percent = 50;
    tx_stall_percent = 50;
    wait_vote_start();
    idle(BoundaryOffset + 4);
    while (!(m_send_valid && m_send_beat > 1 && m_beats > 1)) next_clock();
    do_reset();
    expect_true("disabled after reset", m_state == PEER_DISABLED);
    idle(period);
    expect_true("nothing sent after reset", !m_send_valid && m_sent == 0);
    peer_defaults();
    commit(link_cfg());
    wait_state(PEER_OK, 40, "after the reset");
  endtask

  // a load on the clock before a vote start, with the primary's applied words in force from
  // that start to the configuration boundary
  task automatic load_at_match(peer_mirror_t value, logic [1:0][31:0] words);
    while (phase != 0) next_clock();
    mirror_in = value;
    mirror_load = 1'b1;
    next_clock();
    mirror_load = 1'b0;
    override = words;
    override_valid = 1'b1;
    expect_true("vote start after the load", vote_start);
    while (phase != BoundaryOffset + 2) next_clock();
    override_valid = 1'b0;
    override = '1;
  endtask

  task automatic test_standby_silent();
    longint unsigned telegrams_before;
    logic [31:0] sequence_before;
    $display("test: standby sends nothing and masks the loss trip");
    peer_defaults();
    bring_up("before standby");
    tx_hold = 1'b1;
    idle(2 * period);
    expect_true("one telegram waits behind one in flight", m_send_valid && m_queue_valid);
    telegrams_before = peer_telegrams;
    role = ROLE_STANDBY;
    idle(2);
    expect_true("waiting telegram discarded", !m_queue_valid);
    tx_hold = 1'b0;
    idle(PeerTelegramWords + 2);
    expect_true("telegram in flight sent whole", peer_telegrams == telegrams_before + 1);
    sequence_before = m_tx_seq;
    telegrams_before = peer_telegrams;
    idle(3 * period);
    expect_true("nothing sent as STANDBY", peer_telegrams == telegrams_before && !m_tvalid);
    check32("sequence number held as STANDBY", m_tx_seq, sequence_before);
    peer_period = 0;
    wait_state(PEER_FAILED, 20, "standby without echoes");
    idle(period);
    expect_true("loss trip masked as STANDBY", cfg.trip_on_loss && !trip);
    role = ROLE_ALONE;
    idle(1);
    expect_true("loss trip back without pairing", trip);
    peer_defaults();
    bring_up("after standby");
  endtask

  task automatic test_takeover();
    peer_mirror_t primary;
    logic [1:0][31:0] words;
    logic [31:0] value;
    $display("test: mirror load as STANDBY, then takeover");
    peer_defaults();
    bring_up("before the takeover");
    role = ROLE_STANDBY;
    idle(2 * period);
    primary.state = PEER_OK;
    primary.next_seq = 32'h7000_0000 + 32'($urandom_range(999));
    primary.mark_seq = primary.next_seq - 32'd1;
    primary.marked = 1'b1;
    primary.rt_count = PeerWdogWidth'(5);
    primary.held = {$urandom, $urandom};
    words = {$urandom, $urandom};
    load_at_match(primary, words);
    expect_true("loaded state kept", m_state == PEER_OK);
    read_reg(RegTxSeq, value);
    check32("loaded sequence number", value, primary.next_seq);
    read_reg(RegMark, value);
    check32("loaded mark", value, primary.mark_seq);
    read_reg(RegApplied, value);
    check32("primary's applied word 0", value, words[0]);
    read_reg(RegApplied + 1, value);
    check32("primary's applied word 1", value, words[1]);

    // the remote solver relearns from the higher epoch, here it only expects the number
    role = ROLE_PRIMARY;
    epoch = 16'h0305;
    peer_expect = primary.next_seq;
    peer_expect_valid = 1'b1;
    while (!(m_send_valid && m_send_beat == 0)) next_clock();
    while (m_send_valid) next_clock();
    idle(2);
    check32("first telegram continues the sequence", peer_newest[1], primary.next_seq);
    check32("epoch byte in the header", 32'(peer_newest[0][23:16]), 32'h05);
    idle(3 * period);
    expect_true("link stays OK after the takeover", m_state == PEER_OK && !trip);
    role = ROLE_ALONE;
    epoch = '0;
    idle(2 * period);
    bring_up("after the takeover");
  endtask

  task automatic test_epoch_relearn();
    telegram_t words;
    logic [31:0] value;
    logic [15:0] sequence_before;
    $display("test: relearn on a higher epoch, drop on a lower one");
    peer_defaults();
    bring_up("before the epochs");
    read_reg(RegEpoch, value);
    check32("PEER_EPOCH with epoch 0", value, '0);
    sequence_before = m_sequence;
    peer_epoch = 8'd3;
    peer_seq += 32'd1000;
    idle(3 * peer_period);
    expect_true("OK across a higher epoch", m_state == PEER_OK);
    check32("no sequence fault", 32'(m_sequence), 32'(sequence_before));
    read_reg(RegEpoch, value);
    check32("PEER_EPOCH after the relearn", value, 32'h0000_0103);

    // late telegram of the earlier primary, at any sequence number
    peer_epoch = 8'd2;
    words = peer_build($urandom, peer_id, PeerTelegramType);
    peer_epoch = 8'd3;
    push_telegram(words, 6);
    idle(peer_period);
    expect_true("OK across a lower epoch", m_state == PEER_OK);
    read_reg(RegEpoch, value);
    check32("PEER_EPOCH after the drop", value, 32'h0001_0103);

    // steps below 128 are higher, also across the wrap of the byte
    for (int step = 0; step < 3; step++) begin
      peer_epoch = peer_epoch + 8'd117 + 8'(step);
      peer_seq += 32'd77;
      idle(2 * peer_period);
    end
    expect_true("OK across a wrapping epoch", m_state == PEER_OK);
    check32("no sequence fault over the wrap", 32'(m_sequence), 32'(sequence_before));
    read_reg(RegEpoch, value);
    check32("PEER_EPOCH after the wrap", value, 32'h0001_0465);

    // back to epoch 0, which is lower, so only a restart takes it
    peer_epoch = 8'd0;
    wait_state(PEER_FAILED, 20, "peer at a lower epoch");
    read_reg(RegStatus, value);
    check32("failed on the watchdog", 32'(value[4:2]), 32'(PR_WATCHDOG));
    expect_true("lower epoch dropped", m_epoch_drops > 16'd3);
    bring_up("after the epochs");
    read_reg(RegEpoch, value);
    check32("epoch byte relearned after the restart", 32'(value[7:0]), 32'h0);
  endtask

  task automatic test_epoch_zero();
    logic [31:0] value;
    logic [31:0] header;
    logic [31:0] counts;
    $display("test: epoch 0 leaves the peer telegram as without pairing");
    peer_defaults();
    bring_up("before epoch 0");
    read_reg(RegEpoch, counts);
    role = ROLE_PRIMARY;
    epoch = 16'h0100;
    idle(2 * period);
    role = ROLE_ALONE;
    epoch = '0;
    idle(2 * period);
    header = {PeerTelegramType, 8'h00, 1'b0, 3'(mode), 2'b00, 2'(PEER_OK), 8'h00};
    check32("header without pairing", peer_newest[0], header);
    check32("CRC without pairing", peer_newest[5], crc_telegram(cfg.tx_id, peer_newest));

    // from an unpaired peer a skipped number still fails the sequence check
    peer_fault = FaultSkip;
    wait_state(PEER_FAILED, 4, "skip at epoch 0");
    read_reg(RegStatus, value);
    check32("sequence fault at epoch 0", 32'(value[4:2]), 32'(PR_SEQUENCE));
    read_reg(RegEpoch, value);
    check32("no relearn or drop at epoch 0", 32'(value[31:8]), 32'(counts[31:8]));
    bring_up("after epoch 0");
  endtask

  task automatic test_random(int unsigned cycles);
    peer_cfg_t setting;
    $display("test: random faults, rates and backpressure over %0d cycles", cycles);
    peer_defaults();
    bring_up("before the random run");
    setting = link_cfg();
    setting.wdog = PeerWdogWidth'(400);
    commit(setting);
    for (int unsigned c = 0; c < cycles; c++) begin
      wait_vote_start();
      if ($urandom % 8 == 0) peer_period = period / 10 + $urandom % (10 * period);
      if ($urandom % 6 == 0) peer_fault = 1 + $urandom % (NumFaults - 1);
      if ($urandom % 10 == 0) peer_words[$urandom%2] = $urandom;
      if ($urandom % 10 == 0) peer_words = '1;
      rx_gap_percent = ($urandom % 4 == 0) ? $urandom % 90 : 0;
      tx_stall_percent = ($urandom % 4 == 0) ? $urandom % 95 : 0;
      tx_hold = $urandom % 20 == 0;
      transport_delay = ($urandom % 25 == 0) ? $urandom % (500 * TickClocks) : 0;
      tripped = $urandom % 10 == 0;
      if ($urandom % 5 == 0) begin
        if ($urandom % 2 == 0) setting.map[0] = peer_map_entry_t'($urandom);
        else setting.map[1] = peer_map_entry_t'($urandom);
        if ($urandom % 2 == 0) setting.tx_group[0] = GroupWidth'($urandom);
        else setting.tx_group[1] = GroupWidth'($urandom);
        setting.auto_restart = $urandom % 2 == 0;
        setting.trip_on_loss = $urandom % 2 == 0;
        setting.startup_count = 8'(1 + $urandom % 5);
        if ($urandom % 10 == 0) setting.enable = !setting.enable;
        if ($urandom % 10 == 0) begin
          setting.rx_id = $urandom % 2 == 0 ? 32'h0000_BEEF : 32'h0000_BEED;
          peer_id = $urandom % 2 == 0 ? setting.rx_id : 32'h0000_BEEF;
        end
        setting.enable = setting.enable || $urandom % 3 != 0;
        cfg_next = setting;
        cfg_pending = 1'b1;
      end
      if ($urandom % 8 == 0) begin
        idle($urandom % period);
        restart_command($urandom % 4 != 0);
      end
      if ($urandom % 60 == 0) begin
        do_reset();
        setting = link_cfg();
        setting.wdog = PeerWdogWidth'(400);
        peer_id = setting.rx_id;
        cfg_next = setting;
        cfg_pending = 1'b1;
      end
    end
    tripped = 1'b0;
    peer_defaults();
    peer_period = 0;
    while (transport_count() != 0) next_clock();
    commit(link_cfg());
    peer_defaults();
    idle(2 * period);
    bring_up("after the random run");
  endtask

  initial begin
    int unsigned seed;
    int unsigned random_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 1500;
    void'($urandom(seed));
    model_reset();
    for (int f = 0; f < NumFaults; f++) faults_sent[f] = 0;

    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    test_crc();
    test_reset_values();
    test_startup();
    test_invalid_reasons();
    test_restart_command();
    test_auto_restart();
    test_watchdog();
    test_held_words();
    test_vote_start_edge();
    test_actions();
    test_backpressure();
    test_tripped();
    test_config_changes();
    test_reset_in_flight();
    test_standby_silent();
    test_takeover();
    test_epoch_relearn();
    test_epoch_zero();
    test_random(random_cycles);

    $display("%0d checks, %0d errors, %0d clocks, %0d telegrams taken, %0d sent, %0d state changes",
             checks, errors, clocks, valid_taken, peer_telegrams, state_changes);
    $display("since the last reset: short %0d, long %0d, CRC %0d, type %0d, sequence %0d, expiry %0d, replaced %0d",
             m_short, m_long, m_crc, m_type, m_sequence, m_expiry, m_replaced);
    for (int f = FaultShort; f < NumFaults; f++) begin
      checks++;
      if (faults_sent[f] == 0) fail($sformatf("fault %0d never sent", f));
    end
    print_verdict();
    $finish;
  end

endmodule
