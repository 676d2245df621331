module ery_tb_peer_model
  import ery_pkg::*;
  import ery_tb_pkg::*;
  import ery_tb_peer_pkg::*;
(
  input logic                 clk_i,
  input logic                 rx_tvalid_i,
  input logic                 rx_tready_i,
  input logic [WordWidth-1:0] rx_tdata_i,
  input logic                 rx_tlast_i,
  input logic                 tx_tvalid_i,
  input logic                 tx_tready_i,
  input logic [WordWidth-1:0] tx_tdata_i,
  input logic                 tx_tlast_i
);

  localparam int unsigned DoneDepth = 8;
  localparam int unsigned LogDepth = 32768;
  localparam int unsigned StateDepth = 64;
  localparam int unsigned EchoDepth = 16384;
  localparam int unsigned PassRing = 64;
  localparam int unsigned Guesses = 4;
  localparam int unsigned RecordDepth = 256;
  localparam int unsigned CmdDepth = 8;

  // active configuration, with the values before the latest change
  logic [31:0] ctrl;
  logic [31:0] map;
  logic [31:0] map_before;
  longint unsigned map_changed;
  logic [31:0] wdog;
  logic [31:0] tx_id;
  logic [31:0] tx_id_before;
  longint unsigned id_changed;
  logic [31:0] rx_id;
  longint unsigned commit_taken;
  longint unsigned enabled_clock;

  // link
  peer_state_e state;
  longint unsigned failed_at;
  logic [2:0] reason;
  bit restart_refused;
  int unsigned consecutive;
  bit echo_restart_seen;
  bit relearn;
  logic [31:0] rx_seq;
  longint unsigned epoch_clock;
  logic [3:0] peer_header;
  logic [1:0] peer_link;

  // receive framing and the telegrams waiting for their outcome
  bit rx_synced;
  int unsigned rx_size;
  longint unsigned rx_first;
  logic [31:0] rx_words[PeerTelegramWords];
  logic [31:0] done_words[DoneDepth][PeerTelegramWords];
  int unsigned done_size[DoneDepth];
  longint unsigned done_first[DoneDepth];
  longint unsigned done_last[DoneDepth];
  int unsigned done_head;
  int unsigned done_tail;

  // restart commands with the clock of the write
  longint unsigned cmd_clock[CmdDepth];
  int unsigned cmd_head;
  int unsigned cmd_tail;

  // watchdog and transmit
  longint unsigned wd_restart;
  bit marked;
  logic [31:0] mark_seq;
  logic [31:0] tx_seq;
  int unsigned tx_size;
  bit tx_offered;
  longint unsigned tx_span_start;
  longint unsigned tx_span_end;
  longint unsigned last_boundary;
  int unsigned boundary_offset;

  // a telegram built while another is sent, waiting behind it
  bit waiting;
  longint unsigned waiting_built;
  longint unsigned replaced_built;
  longint unsigned pending_build;
  longint unsigned start_offer;
  longint unsigned start_built;
  int unsigned tx_replaced;
  int unsigned hidden_builds;
  int unsigned startup_entries;

  // counters
  int unsigned valid_count;
  int unsigned err_count[7];
  int unsigned tx_count;
  int unsigned invalid_since;
  int unsigned count_slack;
  bit irq_pending;
  int unsigned trip_latches;

  // held word events (telegram words and entries to STARTUP) in arrival order
  typedef struct packed {
    longint unsigned clock;
    bit              reset;
    logic [31:0]     seq;
    logic [31:0]     word0;
    logic [31:0]     word1;
  } held_event_t;

  held_event_t held_log[LogDepth];
  int unsigned log_head;
  int unsigned log_tail;

  // Where a telegram ends too near the unseen vote pass start, each outcome is kept as a guess
  // of the held and newest words and of the first event not yet sampled.
  typedef struct packed {
    logic [31:0]     held0;
    logic [31:0]     held1;
    logic [31:0]     newest0;
    logic [31:0]     newest1;
    logic [31:0]     newest_seq;
    bit              newest_known;
    int unsigned     next;
  } guess_t;

  guess_t guesses[Guesses];
  int unsigned guess_count;
  bit loose_next;

  // link states with the clock they were entered
  peer_state_e state_log[StateDepth];
  longint unsigned state_clock[StateDepth];
  int unsigned state_count;

  // echo values with the clock they were taken
  logic [31:0] echo_log[EchoDepth];
  longint unsigned echo_clock[EchoDepth];
  int unsigned echo_count;

  // results per vote pass
  logic [NumOutputs-1:0] pass_and[PassRing];
  logic [NumOutputs-1:0] pass_loose[PassRing];
  int unsigned pass_tag[PassRing];
  bit pass_valid[PassRing];
  logic [31:0] applied[PeerCrossWords];
  logic [31:0] applied_loose[PeerCrossWords];
  logic [31:0] held_now[PeerCrossWords];
  int unsigned passes;
  int unsigned loose_passes;
  longint unsigned age_max;

  // expected EV_PEER records
  logic [31:0] record_data[RecordDepth];
  longint unsigned record_clock[RecordDepth];
  int unsigned record_count;

  int unsigned seen_epoch;
  int unsigned model_errors;

  function automatic void peer_error(string text);
    model_errors++;
    tb_fail({"peer model: ", text});
  endfunction

  function automatic void reset_model();
    guess_t first;
    ctrl = PeerCtrlReset;
    map = '0;
    map_before = '0;
    map_changed = 0;
    wdog = PeerWdogReset;
    tx_id = '0;
    tx_id_before = '0;
    id_changed = 0;
    rx_id = '0;
    commit_taken = 0;
    enabled_clock = 0;
    state = PEER_DISABLED;
    failed_at = 0;
    reason = '0;
    restart_refused = 1'b0;
    consecutive = 0;
    echo_restart_seen = 1'b0;
    relearn = 1'b1;
    rx_seq = '0;
    epoch_clock = clk_count;
    peer_header = '0;
    peer_link = '0;
    rx_synced = 1'b0;
    rx_size = 0;
    done_head = 0;
    done_tail = 0;
    cmd_head = 0;
    cmd_tail = 0;
    wd_restart = clk_count;
    marked = 1'b0;
    mark_seq = '0;
    tx_seq = '0;
    tx_size = 0;
    tx_offered = 1'b0;
    tx_span_start = 0;
    tx_span_end = 0;
    last_boundary = 0;
    waiting = 1'b0;
    waiting_built = 0;
    pending_build = 0;
    start_offer = 0;
    start_built = 0;
    tx_replaced = 0;
    valid_count = 0;
    foreach (err_count[i]) err_count[i] = 0;
    tx_count = 0;
    invalid_since = 0;
    count_slack = 0;
    irq_pending = 1'b0;
    log_head = 0;
    log_tail = 0;
    guess_count = 1;
    first.held0 = '1;
    first.held1 = '1;
    first.newest0 = '1;
    first.newest1 = '1;
    first.newest_seq = '0;
    first.newest_known = 1'b0;
    first.next = 0;
    guesses[0] = first;
    loose_next = 1'b0;
    state_count = 1;
    state_log[0] = PEER_DISABLED;
    state_clock[0] = clk_count;
    echo_count = 1;
    echo_log[0] = '0;
    echo_clock[0] = clk_count;
    foreach (pass_valid[i]) pass_valid[i] = 1'b0;
    foreach (applied[k]) begin
      applied[k] = '1;
      applied_loose[k] = '0;
      held_now[k] = '1;
    end
    record_count = 0;
  endfunction

  initial begin
    boundary_offset = 300;
    reset_model();

    // check values of the specification
    if (telegram_crc(32'h0000_CAFE, 32'h3100_4200, 32'h10, 32'hF, 32'hFFFF_FFFF, 32'hFFFF_0000) != 32'hC673_4910 ||
        telegram_crc(32'h0000_BEEF, 32'h3100_4200, 32'h10, 32'hF, 32'hFFFF_FFFF, 32'hFFFF_0000) != 32'hB2F8_2424) begin
      peer_error("CRC-32P4 check values of the telegram not met");
    end
  end

  // queries for the tests, the peer model and the reference model

  function automatic bit enabled();
    return state != PEER_DISABLED;
  endfunction

  function automatic bit trip_present();
    return enabled() && ctrl[1] && state != PEER_OK;
  endfunction

  function automatic peer_state_e state_at(longint unsigned when);
    for (int i = 0; i < StateDepth && i < state_count; i++) begin
      if (state_clock[(state_count-1-i)%StateDepth] <= when) return state_log[(state_count-1-i)%StateDepth];
    end
    return state_log[(state_count > StateDepth) ? state_count % StateDepth : 0];
  endfunction

  // the header carries the state that the boundary clock leaves the link in
  function automatic bit state_ok(longint unsigned built, logic [1:0] value);
    return value == state_at(built);
  endfunction

  function automatic logic [31:0] echo_at(longint unsigned when);
    for (int i = 0; i < EchoDepth && i < echo_count; i++) begin
      if (echo_clock[(echo_count-1-i)%EchoDepth] <= when) return echo_log[(echo_count-1-i)%EchoDepth];
    end
    return echo_log[(echo_count > EchoDepth) ? echo_count % EchoDepth : 0];
  endfunction

  function automatic bit echo_ok(longint unsigned built, logic [31:0] value);
    for (longint unsigned t = built - 2; t <= built + 2; t++) if (echo_at(t) == value) return 1'b1;
    return 1'b0;
  endfunction

  // boundary clock that built the telegram first offered on the clock
  function automatic longint unsigned built_for(longint unsigned offer);
    return (start_offer == offer) ? start_built : offer - 1;
  endfunction

  function automatic bit tx_id_ok(longint unsigned built, logic [PeerTelegramWords-1:0][31:0] words);
    logic [31:0] crc_now;
    logic [31:0] crc_before;
    crc_now = telegram_crc(tx_id, words[0], words[1], words[2], words[3], words[4]);
    crc_before = telegram_crc(tx_id_before, words[0], words[1], words[2], words[3], words[4]);
    if (id_changed <= built + 1 && words[5] == crc_now) return 1'b1;
    return id_changed + 1 >= built && words[5] == crc_before;
  endfunction

  function automatic int unsigned tx_group_at(longint unsigned built, int unsigned word);
    logic [31:0] value;
    value = (map_changed <= built) ? map : map_before;
    return value[16+8*word+:GroupWidth];
  endfunction

  // group whose vote a telegram built on the clock carries, the old one on a map change
  function automatic int unsigned tx_group_sent(longint unsigned built, int unsigned word);
    logic [31:0] value;
    value = (map_changed < built) ? map : map_before;
    return value[16+8*word+:GroupWidth];
  endfunction

  function automatic logic [NumOutputs-1:0] pass_mask(int unsigned cycle);
    if (pass_valid[cycle%PassRing] && pass_tag[cycle%PassRing] == cycle) return pass_and[cycle%PassRing];
    return '1;
  endfunction

  function automatic logic [NumOutputs-1:0] pass_loose_mask(int unsigned cycle);
    if (pass_valid[cycle%PassRing] && pass_tag[cycle%PassRing] == cycle) return pass_loose[cycle%PassRing];
    return '0;
  endfunction

  function automatic int unsigned wdog_count();
    return int'((clk_count - wd_restart) / ClkPerUs);
  endfunction

  function automatic logic [31:0] status_word();
    logic [31:0] word;
    word = '0;
    word[1:0] = state;
    word[4:2] = reason;
    word[6] = restart_refused;
    word[7] = peer_header[3];
    word[10:8] = peer_header[2:0];
    word[12:11] = peer_link;
    word[23:16] = (consecutive > 255) ? 8'd255 : 8'(consecutive);
    word[24] = marked;
    return word;
  endfunction

  function automatic logic [31:0] status_mask();
    return 32'h00FF_1FDF;
  endfunction

  // link state changes, records and the trip cause

  function automatic void log_state(longint unsigned when);
    state_log[state_count%StateDepth] = state;
    state_clock[state_count%StateDepth] = when;
    state_count++;
  endfunction

  function automatic void log_held(longint unsigned when, bit reset, logic [31:0] seq,
                                   logic [31:0] word0, logic [31:0] word1);
    held_event_t item;
    if (log_tail - log_head == LogDepth) begin
      peer_error("held word events not sampled");
      log_head++;
    end
    item.clock = when;
    item.reset = reset;
    item.seq = seq;
    item.word0 = word0;
    item.word1 = word1;
    held_log[log_tail%LogDepth] = item;
    log_tail++;
  endfunction

  function automatic void restart_watchdog(longint unsigned when);
    wd_restart = when;
    marked = 1'b0;
  endfunction

  function automatic void latch_peer(longint unsigned when);
    logic [31:0] latched;
    latched = 32'(tb_top.u_model.trip_latched);
    if (!latched[TripPeer]) trip_latches++;
    tb_top.u_model.latch_cause(TripPeer, when, 1'b1);
  endfunction

  function automatic void change(peer_state_e next, logic [2:0] why, longint unsigned when);
    bit present;
    logic [31:0] data;
    present = trip_present();
    if (next != state) begin
      data = '0;
      data[2:0] = why;
      data[5:4] = state;
      data[7:6] = next;
      data[31:16] = (invalid_since > 16'hFFFF) ? 16'hFFFF : 16'(invalid_since);
      if (record_count < RecordDepth) begin
        record_data[record_count] = data;
        record_clock[record_count] = when;
      end
      record_count++;
      invalid_since = 0;
      irq_pending = 1'b1;
    end
    state = next;
    log_state(when);
    case (next)
      PEER_STARTUP: begin
        startup_entries++;
        consecutive = 0;
        echo_restart_seen = 1'b0;
        relearn = 1'b1;
        epoch_clock = when;
        restart_watchdog(when);
        log_held(when, 1'b1, '0, '1, '1);
      end
      PEER_FAILED: begin
        relearn = 1'b1;
        failed_at = when;
      end
      PEER_DISABLED: begin
        epoch_clock = when;
        consecutive = 0;
        waiting = 1'b0;
      end
      default: ;
    endcase
    if (trip_present() && !present) latch_peer(when);
  endfunction

  function automatic void take_echo(logic [31:0] value, longint unsigned when);
    rx_seq = value;
    echo_log[echo_count%EchoDepth] = value;
    echo_clock[echo_count%EchoDepth] = when;
    echo_count++;
  endfunction

  // outcome of one whole telegram, decided on the clock after its last beat
  function automatic void telegram_outcome(int unsigned slot, longint unsigned when);
    logic [31:0] words[PeerTelegramWords];
    logic [2:0] code;
    for (int i = 0; i < PeerTelegramWords; i++) words[i] = done_words[slot][i];
    if (state == PEER_DISABLED || done_first[slot] < epoch_clock) return;
    code = PR_NONE;
    if (done_size[slot] < PeerTelegramWords) code = PR_SHORT;
    else if (done_size[slot] > PeerTelegramWords) code = PR_LONG;
    else if (telegram_crc(rx_id, words[0], words[1], words[2], words[3], words[4]) != words[5]) begin
      code = PR_CRC;
    end else if (words[0][31:24] != PeerTelegramType) code = PR_TYPE;
    else if (!relearn && words[1] != rx_seq + 1) code = PR_SEQUENCE;
    if (code != PR_NONE) begin
      err_count[code]++;
      reason = code;
      invalid_since++;
      if (state == PEER_STARTUP || state == PEER_OK) change(PEER_FAILED, code, when);
      return;
    end

    valid_count++;
    take_echo(words[1], when);
    peer_header = {words[0][15], words[0][14:12]};
    peer_link = words[0][9:8];
    if (marked && seq_reached(words[2], mark_seq)) begin
      restart_watchdog(when);
      if (state == PEER_STARTUP) echo_restart_seen = 1'b1;
    end
    if (state == PEER_FAILED) return;
    relearn = 1'b0;
    consecutive++;
    log_held(done_last[slot], 1'b0, words[1], words[3], words[4]);
    if (state == PEER_STARTUP && consecutive >= ctrl[15:8] && echo_restart_seen) begin
      change(PEER_OK, PR_NONE, when);
    end
  endfunction

  // configuration boundary: commit, then automatic restart
  function automatic void boundary(longint unsigned when);
    logic [31:0] next_ctrl;
    logic [31:0] next_map;
    logic [31:0] next_tx;
    logic [31:0] next_rx;
    bit present;
    last_boundary = when;
    if (tb_top.u_model.commit_waiting[0] && tb_top.u_model.commit_request[0] != commit_taken &&
        tb_top.u_model.commit_request[0] < when) begin
      if (tb_top.u_model.commit_request[0] + OutputLatencyMax + 64 > when) begin
        peer_error("core commit too near the boundary for the model");
      end
      commit_taken = tb_top.u_model.commit_request[0];
      next_ctrl = tb_top.u_model.core_shadow[CorePeerCtrl];
      next_map = tb_top.u_model.core_shadow[CorePeerMap];
      next_tx = tb_top.u_model.core_shadow[CorePeerTxId];
      next_rx = tb_top.u_model.core_shadow[CorePeerRxId];
      wdog = tb_top.u_model.core_shadow[CorePeerWdog];
      if (next_map != map) begin
        map_before = map;
        map = next_map;
        map_changed = when;
      end
      if (next_tx != tx_id) begin
        tx_id_before = tx_id;
        id_changed = when;
      end
      present = trip_present();
      if (!next_ctrl[0]) begin
        ctrl = next_ctrl;
        if (state != PEER_DISABLED) change(PEER_DISABLED, PR_NONE, when);
      end else if (!ctrl[0]) begin
        ctrl = next_ctrl;
        tx_seq = '0;
        enabled_clock = when;
        take_echo('0, when);
        peer_header = '0;
        peer_link = '0;
        change(PEER_STARTUP, PR_NONE, when);
      end else begin
        ctrl = next_ctrl;
        if (next_tx != tx_id || next_rx != rx_id) change(PEER_STARTUP, PR_NONE, when);
      end
      tx_id = next_tx;
      rx_id = next_rx;
      if (trip_present() && !present) latch_peer(when);
    end
    if (ctrl[2] && state == PEER_FAILED && failed_at < when) change(PEER_STARTUP, PR_NONE, when);
  endfunction

  // A boundary hidden behind a telegram in flight builds a telegram that waits, and replaces
  // one already waiting. Only the transmit side follows it, so a commit or an automatic
  // restart on such a boundary is beyond the model.
  function automatic void hidden_build(longint unsigned when);
    if (state == PEER_DISABLED) return;
    if (ctrl[2] && state == PEER_FAILED) peer_error("automatic restart on a boundary behind a telegram");
    hidden_builds++;
    if (waiting) begin
      tx_replaced++;
      replaced_built = waiting_built;
    end
    waiting = 1'b1;
    waiting_built = when;
  endfunction

  // a PEER_CMD restart written on a clock
  function automatic void restart_command(longint unsigned when);
    if (cmd_tail - cmd_head == CmdDepth) return;
    cmd_clock[cmd_tail%CmdDepth] = when;
    cmd_tail++;
  endfunction

  // Everything that happens on clock t, in the order of the specification. An entry to STARTUP
  // restarts the watchdog before an expiry due on its clock is counted.
  function automatic void step(longint unsigned t, bit on_boundary);
    while (cmd_head != cmd_tail && cmd_clock[cmd_head%CmdDepth] <= t) begin
      if (state == PEER_FAILED) begin
        restart_refused = 1'b0;
        change(PEER_STARTUP, PR_NONE, t);
      end else begin
        restart_refused = 1'b1;
      end
      cmd_head++;
    end
    if (on_boundary) boundary(t);
    if (state != PEER_DISABLED && t >= wd_restart + longint'(wdog) * ClkPerUs) begin
      err_count[PR_WATCHDOG]++;
      reason = PR_WATCHDOG;
      restart_watchdog(t);
      if (state == PEER_STARTUP || state == PEER_OK) change(PEER_FAILED, PR_WATCHDOG, t);
    end
    while (done_head != done_tail && done_last[done_head%DoneDepth] + 1 <= t) begin
      telegram_outcome(done_head % DoneDepth, t);
      done_head++;
    end
  endfunction

  // vote pass of a cycle, called by the reference model at its evaluation

  // outcomes of one guess, into found[0] to found[found_count-1]
  guess_t found[Guesses + 2];
  int unsigned found_count;

  task automatic sample(input guess_t from, input longint unsigned low, input longint unsigned high,
                        output bit truncated);
    guess_t now;
    held_event_t item;
    now = from;
    found_count = 0;
    truncated = 1'b0;
    while (now.next != log_tail) begin
      item = held_log[now.next%LogDepth];
      if (item.clock + 2 > high) break;
      if (item.clock + 2 > low) begin
        if (found_count < Guesses + 1) begin
          found[found_count] = now;
          found_count++;
        end else begin
          truncated = 1'b1;
        end
      end
      if (item.reset) begin
        now.held0 = '1;
        now.held1 = '1;
        now.newest0 = '1;
        now.newest1 = '1;
        now.newest_known = 1'b0;
      end else begin
        now.held0 &= item.word0;
        now.held1 &= item.word1;
        now.newest0 = item.word0;
        now.newest1 = item.word1;
        now.newest_seq = item.seq;
        now.newest_known = 1'b1;
      end
      now.next++;
    end
    found[found_count] = now;
    found_count++;
  endtask

  function automatic logic [31:0] applied_word(peer_state_e at, bit enable, bit action,
                                               logic [31:0] held);
    if (at == PEER_DISABLED || !enable) return '1;
    if (at == PEER_OK) return held;
    return action ? '0 : '1;
  endfunction

  task automatic vote_pass(input int unsigned cycle, input longint unsigned eval_start);
    longint unsigned low;
    longint unsigned high;
    longint unsigned built;
    guess_t next_guesses[Guesses];
    guess_t one;
    guess_t other;
    int unsigned next_count;
    logic [31:0] pass_map;
    logic [31:0] sample0[Guesses * (Guesses + 2)];
    logic [31:0] sample1[Guesses * (Guesses + 2)];
    int unsigned samples;
    logic [NumOutputs-1:0] and_mask;
    logic [NumOutputs-1:0] loose_mask;
    peer_state_e state_low;
    peer_state_e state_high;
    logic [31:0] word;
    logic [31:0] loose;
    int unsigned group;
    bit duplicate;
    bit bound_known;
    bit unseen;
    bit overflow;
    bit truncated;
    bit was_enabled;

    // a commit that no telegram showed: the link stays or becomes disabled
    if (tb_top.u_model.commit_waiting[0] && tb_top.u_model.commit_request[0] < eval_start &&
        tb_top.u_model.commit_request[0] != commit_taken && last_boundary < eval_start) begin
      was_enabled = enabled();
      boundary(eval_start + boundary_offset);
      if (enabled()) peer_error("enabled link without a telegram at the boundary");

      // telegrams taken since the boundary were dropped by the disabled link
      if (was_enabled) begin
        count_slack++;
        take_echo(echo_at(eval_start + boundary_offset), clk_count);
      end
    end
    bound_known = last_boundary >= eval_start;
    if (bound_known) boundary_offset = int'(last_boundary - eval_start);

    // a boundary that offered no telegram because one was still in flight
    if (!bound_known && enabled()) begin
      built = eval_start + boundary_offset;
      if (built + 1 > clk_count) pending_build = built;
      else if (tx_span_start <= built && built < tx_span_end) hidden_build(built);
    end
    low = eval_start;
    high = bound_known ? last_boundary - 1 : eval_start + OutputLatencyMax;
    unseen = high + 2 > clk_count;
    overflow = 1'b0;

    // every guess of the held words gives one or more samples
    samples = 0;
    next_count = 0;
    for (int g = 0; g < guess_count; g++) begin
      sample(guesses[g], low, high, truncated);
      if (truncated) overflow = 1'b1;
      for (int i = 0; i < found_count; i++) begin
        one = found[i];
        sample0[samples] = one.held0;
        sample1[samples] = one.held1;
        samples++;
        duplicate = 1'b0;
        for (int j = 0; j < next_count; j++) begin
          other = next_guesses[j];
          if (other.next == one.next && other.newest0 == one.newest0 && other.newest1 == one.newest1) begin
            duplicate = 1'b1;
          end
        end
        if (duplicate) continue;
        if (next_count == Guesses) begin
          overflow = 1'b1;
          continue;
        end
        one.held0 = one.newest0;
        one.held1 = one.newest1;
        next_guesses[next_count] = one;
        next_count++;
      end
    end

    // age of the newest telegram sampled while OK
    state_low = state_at(low);
    state_high = state_at(high);
    one = found[0];
    if (state_low == PEER_OK && state_high == PEER_OK && guess_count == 1 && one.newest_known) begin
      built = tb_top.u_peer.built_at(one.newest_seq);
      if (built != 0 && low > built) begin
        if (low - built > age_max) age_max = low - built;
        if (low - built >= 2 * longint'(wdog) * ClkPerUs) begin
          peer_error($sformatf("cycle %0d applies telegram %0d built %0d clocks before the pass", cycle,
                               one.newest_seq, low - built));
        end
      end
    end

    // applied words, with the bits that differ between guesses or states left open
    pass_map = (map_changed >= low) ? map_before : map;
    and_mask = '1;
    loose_mask = '0;
    for (int k = 0; k < PeerCrossWords; k++) begin
      word = applied_word(state_low, pass_map[8*k+5], pass_map[8*k+6], k == 0 ? sample0[0] : sample1[0]);
      loose = '0;
      for (int s = 0; s < samples; s++) begin
        loose |= word ^ applied_word(state_low, pass_map[8*k+5], pass_map[8*k+6],
                                     k == 0 ? sample0[s] : sample1[s]);
        loose |= word ^ applied_word(state_high, pass_map[8*k+5], pass_map[8*k+6],
                                     k == 0 ? sample0[s] : sample1[s]);
      end
      if ((loose_next || unseen || overflow) && pass_map[8*k+5] && state_low != PEER_DISABLED) loose = '1;
      applied[k] = word;
      applied_loose[k] = loose;
      if (pass_map[8*k+5] && (state_low != PEER_DISABLED || state_high != PEER_DISABLED)) begin
        group = pass_map[8*k+:GroupWidth];
        and_mask[32*group+:32] &= word;
        loose_mask[32*group+:32] |= loose;
      end
    end
    if (loose_mask != 0) loose_passes++;
    loose_next = unseen || overflow;
    passes++;
    pass_and[cycle%PassRing] = and_mask;
    pass_loose[cycle%PassRing] = loose_mask;
    pass_tag[cycle%PassRing] = cycle;
    pass_valid[cycle%PassRing] = 1'b1;

    for (int g = 0; g < next_count; g++) guesses[g] = next_guesses[g];
    guess_count = next_count;
    one = guesses[0];
    log_head = one.next;
    for (int g = 1; g < guess_count; g++) begin
      other = guesses[g];
      if (other.next < log_head) log_head = other.next;
    end
  endtask

  // held words as PEER_HELD shows them, exact only with one guess and no telegram in between
  function automatic logic [31:0] held_word(int unsigned k);
    logic [31:0] word;
    guess_t first;
    held_event_t item;
    first = guesses[0];
    word = (k == 0) ? first.held0 : first.held1;
    for (int i = first.next; i != log_tail; i++) begin
      item = held_log[i%LogDepth];
      if (item.reset) word = '1;
      else word &= (k == 0) ? item.word0 : item.word1;
    end
    return word;
  endfunction

  always @(posedge clk_i) begin
    bit offer;
    if (seen_epoch != reset_epoch) begin
      reset_model();
      seen_epoch = reset_epoch;
    end
    if (!tb_top.rst_n) begin
      if ((rx_tready_i !== 1'b0 || tx_tvalid_i !== 1'b0) && clk_count > 4) begin
        peer_error("peer link port not at its reset value during reset");
      end
      rx_synced = 1'b0;
      rx_size = 0;
      tx_size = 0;
      tx_offered = 1'b0;
      waiting = 1'b0;
      pending_build = 0;
    end else begin
      // A telegram offered with nothing waiting was built on the clock before. It starts, and
      // takes its number, on the clock it is first offered.
      offer = tx_tvalid_i && !tx_offered && tx_size == 0;
      if (pending_build != 0 && pending_build + 1 <= clk_count) begin
        if (tx_offered && pending_build + 1 == clk_count) hidden_build(pending_build);
        pending_build = 0;
      end
      if (waiting && !offer && tx_span_end + 1 == clk_count) peer_error("waiting telegram did not start");
      step(clk_count - 1, offer && !waiting);
      if (offer) begin
        start_offer = clk_count;
        start_built = waiting ? waiting_built : clk_count - 1;
        waiting = 1'b0;
        tx_offered = 1'b1;
        tx_span_start = clk_count;
        tx_span_end = '1;
        if (!marked && state != PEER_DISABLED) begin
          marked = 1'b1;
          mark_seq = tx_seq;
        end
        tx_seq++;
      end
      if (tx_tvalid_i && tx_tready_i) begin
        tx_size++;
        if (tx_tlast_i) begin
          tx_count++;
          tx_size = 0;
          tx_offered = 1'b0;
          tx_span_end = clk_count;
        end
      end

      // receive framing, the first run after reset dropped
      if (rx_tvalid_i && rx_tready_i) begin
        if (rx_size == 0) rx_first = clk_count;
        if (rx_size < PeerTelegramWords) rx_words[rx_size] = rx_tdata_i;
        rx_size++;
        if (rx_tlast_i) begin
          if (rx_synced) begin
            if (done_tail - done_head == DoneDepth) peer_error("telegram outcomes waiting");
            for (int i = 0; i < PeerTelegramWords; i++) done_words[done_tail%DoneDepth][i] = rx_words[i];
            done_size[done_tail%DoneDepth] = rx_size;
            done_first[done_tail%DoneDepth] = rx_first;
            done_last[done_tail%DoneDepth] = clk_count;
            done_tail++;
          end
          rx_synced = 1'b1;
          rx_size = 0;
        end
      end
    end
  end

endmodule
