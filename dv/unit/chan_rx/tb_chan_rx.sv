module tb_chan_rx;
  import ery_pkg::*;

  localparam int unsigned ChanId = 2;
  localparam int MaxCycles = 4096;
  localparam int WatchdogClocks = 2_000_000;
  localparam int FirstTick = 30;
  localparam int RandomCyclesA = 320;
  localparam int RandomCyclesB = 160;
  localparam int PayloadWords = int'(CyclePayloadWords);

  // window timing of the two phases
  localparam int PeriodA = 1000;
  localparam int OpenA = 100;
  localparam int CloseA = 600;
  localparam int PeriodB = 700;
  localparam int OpenB = 0;
  localparam int CloseB = 699;

  logic                             clk;
  logic                             rst_n;
  logic                             tvalid;
  logic                             tready;
  logic        [     WordWidth-1:0] tdata;
  logic                             tlast;
  logic                             win_active;
  logic        [              31:0] win_cycle;
  logic                             win_bank;
  logic                             freeze;
  logic                             relearn;
  logic                             done;
  rx_status_t                       status;
  logic                             wr_en;
  logic                             wr_bank;
  logic        [ImageAddrWidth-1:0] wr_addr;
  logic        [     WordWidth-1:0] wr_data;
  logic                             side_valid;
  frame_type_e                      side_type;
  logic        [     WordWidth-1:0] side_data;
  logic                             side_last;
  logic                             side_ok;

  ery_chan_rx #(
      .ChanId(ChanId)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .s_tvalid_i  (tvalid),
      .s_tready_o  (tready),
      .s_tdata_i   (tdata),
      .s_tlast_i   (tlast),
      .win_active_i(win_active),
      .win_cycle_i (win_cycle),
      .win_bank_i  (win_bank),
      .freeze_i    (freeze),
      .relearn_i   (relearn),
      .done_o      (done),
      .status_o    (status),
      .wr_en_o     (wr_en),
      .wr_bank_o   (wr_bank),
      .wr_addr_o   (wr_addr),
      .wr_data_o   (wr_data),
      .side_valid_o(side_valid),
      .side_type_o (side_type),
      .side_data_o (side_data),
      .side_last_o (side_last),
      .side_ok_o   (side_ok)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;

  // random numbers, xorshift so that every simulator draws the same stimulus
  logic [31:0] rng = 32'h1D5E_7A01;

  function automatic logic [31:0] rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit coin();
    logic [31:0] value;
    value = rand32();
    return value[0];
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  // CRC-32C, byte by byte from the Castagnoli definition
  function automatic logic [31:0] crc_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'h0, data};
    for (int i = 0; i < 8; i++) begin
      value = value[0] ? (value >> 1) ^ 32'h82F6_3B78 : value >> 1;
    end
    return value;
  endfunction

  // timing of the current phase
  int period = PeriodA;
  int win_open = OpenA;
  int win_close = CloseA;
  int next_period = PeriodA;
  int next_open = OpenA;
  int next_close = CloseA;

  function automatic int tick_of(input int k);
    return FirstTick + (k - 1) * period;
  endfunction

  // control shared between the scenario and the clocked driver
  int clock_no = 0;
  int reset_hold = 0;
  int relearn_at = -1;
  int resets_done = 0;

  bit cfg_set[MaxCycles];
  bit cfg_expected[MaxCycles];
  int cfg_delay[MaxCycles];
  int cfg_early[MaxCycles];

  // beats waiting for the link
  logic [31:0] item_data[$];
  bit item_last[$];
  int item_not_before[$];
  int item_gap[$];
  bit presenting = 1'b0;
  bit take_next = 1'b0;
  int gap_left = 0;
  bit gap_drawn = 1'b0;

  // sequencer state
  int freeze_cycle = 1;
  int freeze_for = 0;
  int done_seen = -1;

  // reference model state
  bit m_ready;
  bit m_synced;
  logic [31:0] m_words[$];
  int m_wins[$];
  logic [31:0] m_cycle_at1;
  bit m_babble;
  bit m_ended[MaxCycles];
  bit m_passed[MaxCycles];
  bit m_frozen[MaxCycles];
  bit m_done;
  rx_status_t m_status;
  rx_status_t m_pending;
  bit m_seq_known;
  logic [15:0] m_seq_last;
  logic [40:0] exp_write[$];
  int exp_write_time[$];
  logic [41:0] exp_side[$];
  int exp_side_time[$];

  // verdict bookkeeping
  rx_status_t dut_verdict[MaxCycles];
  bit want_set[MaxCycles];
  rx_status_t want_verdict[MaxCycles];
  int directed_checked = 0;

  // coverage of the run
  int seen_frame_ok = 0;
  int seen_crc = 0;
  int seen_seq = 0;
  int seen_cycle = 0;
  int seen_length = 0;
  int seen_id = 0;
  int seen_ftype = 0;
  int seen_window = 0;
  int seen_late = 0;
  int seen_missing = 0;
  int seen_babble = 0;
  int seen_writes = 0;
  int seen_side_ok = 0;
  int seen_side_bad = 0;
  int seen_late_at_freeze = 0;
  int seen_early_freeze = 0;
  int seen_close_last = 0;

  function automatic bit any_fault(input rx_status_t s);
    return s.crc || s.seq || s.cycle || s.length || s.id || s.ftype || s.window || s.late ||
        s.babble;
  endfunction

  function automatic logic [31:0] model_crc(input int count);
    logic [31:0] crc;
    logic [31:0] word;
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < count; w++) begin
      word = m_words[w];
      for (int b = 0; b < 4; b++) begin
        crc = crc_byte(crc, word[8*b+:8]);
      end
    end
    return ~crc;
  endfunction

  task automatic model_reset();
    m_ready  = 1'b0;
    m_synced = 1'b0;
    m_words.delete();
    m_wins.delete();
    m_babble = 1'b0;
    m_cycle_at1 = '0;
    for (int i = 0; i < MaxCycles; i++) begin
      m_ended[i]  = 1'b0;
      m_passed[i] = 1'b0;
      m_frozen[i] = 1'b0;
    end
    m_done = 1'b0;
    m_status = '0;
    m_pending = '0;
    m_seq_known = 1'b0;
    m_seq_last = '0;
    exp_write.delete();
    exp_write_time.delete();
    exp_side.delete();
    exp_side_time.delete();
  endtask

  // one frame has ended with the beat just taken
  task automatic model_frame_end();
    int count;
    int start_win;
    int end_win;
    logic [7:0] ftype;
    logic [15:0] length;
    logic [31:0] cycle_ref;
    bit crc_ok;
    bit is_cycle;
    bit is_side;
    rx_status_t f;
    logic [31:0] word0;
    logic [31:0] word2;

    count = m_words.size();
    word0 = m_words[0];
    start_win = m_wins[0];
    end_win = m_wins[count-1];
    ftype = word0[31:24];
    is_cycle = ftype == FT_CYCLE;
    is_side = ftype == FT_STATE || ftype == FT_LOOPBACK;
    crc_ok = model_crc(count - 1) == m_words[count-1];
    f = '0;

    if (!crc_ok) begin
      f.crc = 1'b1;
      m_seq_known = 1'b0;
    end else if (count < 4) begin
      f.length = 1'b1;
    end else begin
      word2 = m_words[2];
      length = word2[15:0];
      cycle_ref = (start_win >= 0) ? 32'(start_win) : m_cycle_at1;
      f.id = word0[23:16] != 8'(ChanId);
      f.ftype = !is_cycle && !is_side;
      f.seq = m_seq_known && word0[15:0] != m_seq_last + 16'd1;
      m_seq_known = 1'b1;
      m_seq_last = word0[15:0];
      f.cycle = is_cycle && m_words[1] != cycle_ref;
      f.length = count != int'(length) + 4 || (is_cycle && length != 16'd226) ||
          (ftype == FT_STATE && length > 16'd256) || (ftype == FT_LOOPBACK && length > 16'd64);
      f.window = is_cycle && start_win < 0;
      f.late = is_cycle && start_win >= 0 && end_win != start_win;
      f.babble = is_cycle && m_babble;
    end
    m_pending = m_pending | f;

    if (is_cycle && start_win >= 0 && end_win == start_win && !m_babble) begin
      m_ended[start_win]  = 1'b1;
      m_passed[start_win] = !any_fault(f);
      if (!m_frozen[start_win]) m_done = 1'b1;
    end

    if (is_side) begin
      exp_side.push_back(
          {ftype, m_words[count-1], 1'b1, crc_ok && count >= 4 && !f.id && !f.seq && !f.length});
      exp_side_time.push_back(clock_no);
    end
  endtask

  // model step for one clock, from the inputs seen at its rising edge
  task automatic model_step();
    int cur_win;
    int index;
    bit beat;
    bit late_now;
    rx_status_t v;
    logic [7:0] ftype;
    logic [31:0] head;

    cur_win = win_active ? int'(win_cycle) : -1;
    beat = tvalid && m_ready;
    head = m_words.size() > 0 ? m_words[0] : 32'h0;

    if (freeze) begin
      late_now = m_words.size() > 0 && head[31:24] == FT_CYCLE && m_wins[0] >= 0 &&
          cur_win != m_wins[0];
      v = m_pending;
      v.late = v.late || late_now;
      v.done = m_ended[freeze_for];
      v.missing = !m_ended[freeze_for];
      v.frame_ok = m_passed[freeze_for] && !any_fault(v);
      m_status = v;
      m_pending = '0;
      m_frozen[freeze_for] = 1'b1;
      m_done = 1'b0;
      if (late_now) seen_late_at_freeze++;
      if (freeze_for > 0 && win_active && int'(win_cycle) == freeze_for) seen_early_freeze++;
    end

    if (beat) begin
      if (!m_synced) begin
        if (tlast) m_synced = 1'b1;
      end else begin
        if (m_words.size() == 0) begin
          m_babble = tdata[31:24] == FT_CYCLE && cur_win >= 0 && m_ended[cur_win];
        end
        m_words.push_back(tdata);
        m_wins.push_back(cur_win);
        index = m_words.size() - 1;
        if (index == 1) m_cycle_at1 = win_cycle;
        head  = m_words[0];
        ftype = head[31:24];

        if (ftype == FT_CYCLE && m_wins[0] >= 0 && !m_babble && cur_win == m_wins[0] &&
            index >= 3 && index < 3 + PayloadWords && !tlast) begin
          exp_write.push_back({1'(m_wins[0] % 2), 8'(index - 3), tdata});
          exp_write_time.push_back(clock_no);
        end

        if ((ftype == FT_STATE || ftype == FT_LOOPBACK) && !tlast) begin
          exp_side.push_back({ftype, tdata, 1'b0, 1'b0});
          exp_side_time.push_back(clock_no);
        end

        if (tlast) begin
          if (win_active && ftype == FT_CYCLE && m_wins[0] == cur_win &&
              int'(win_cycle) >= 1 && clock_no == tick_of(
                  int'(win_cycle)
              ) + win_close) begin
            seen_close_last++;
          end
          model_frame_end();
          m_words.delete();
          m_wins.delete();
        end
      end
    end

    if (relearn) m_seq_known = 1'b0;
    m_ready = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n) model_step();
  end

  // checks against the model, on the falling edge after each rising edge
  task automatic check_outputs();
    logic [40:0] got_write;
    logic [41:0] got_side;

    checks++;
    if (tready !== (rst_n && m_ready)) begin
      $error("clock %0d: tready %b, expected %b", clock_no, tready, rst_n && m_ready);
      errors++;
    end
    if (done !== m_done) begin
      $error("clock %0d: done %b, expected %b", clock_no, done, m_done);
      errors++;
    end
    if (status !== m_status) begin
      $error("clock %0d: status %h, expected %h", clock_no, status, m_status);
      errors++;
    end

    if (wr_en) begin
      seen_writes++;
      got_write = {wr_bank, wr_addr, wr_data};
      if (exp_write.size() == 0) begin
        $error("clock %0d: unexpected write bank %0d addr %0d data %h", clock_no, wr_bank, wr_addr,
               wr_data);
        errors++;
      end else begin
        if (got_write !== exp_write[0]) begin
          $error("clock %0d: write %h, expected %h", clock_no, got_write, exp_write[0]);
          errors++;
        end
        void'(exp_write.pop_front());
        void'(exp_write_time.pop_front());
      end
    end
    if (exp_write.size() > 0 && exp_write_time[0] < clock_no - 2) begin
      $error("clock %0d: write of clock %0d never came", clock_no, exp_write_time[0]);
      errors++;
      void'(exp_write.pop_front());
      void'(exp_write_time.pop_front());
    end

    if (side_valid) begin
      got_side = {side_type, side_data, side_last, side_ok};
      if (exp_side.size() == 0) begin
        $error("clock %0d: unexpected side word %h", clock_no, got_side);
        errors++;
      end else begin
        if (got_side !== exp_side[0]) begin
          $error("clock %0d: side word %h, expected %h", clock_no, got_side, exp_side[0]);
          errors++;
        end
        if (side_last && side_ok) seen_side_ok++;
        if (side_last && !side_ok) seen_side_bad++;
        void'(exp_side.pop_front());
        void'(exp_side_time.pop_front());
      end
    end else if (side_ok || side_last) begin
      $error("clock %0d: side flags without a word", clock_no);
      errors++;
    end
    if (exp_side.size() > 0 && exp_side_time[0] < clock_no - 2) begin
      $error("clock %0d: side word of clock %0d never came", clock_no, exp_side_time[0]);
      errors++;
      void'(exp_side.pop_front());
      void'(exp_side_time.pop_front());
    end

    // verdict of the freeze just taken
    if (rst_n && freeze) begin
      dut_verdict[freeze_for] = status;
      if (status.frame_ok) seen_frame_ok++;
      if (status.crc) seen_crc++;
      if (status.seq) seen_seq++;
      if (status.cycle) seen_cycle++;
      if (status.length) seen_length++;
      if (status.id) seen_id++;
      if (status.ftype) seen_ftype++;
      if (status.window) seen_window++;
      if (status.late) seen_late++;
      if (status.missing) seen_missing++;
      if (status.babble) seen_babble++;
      if (want_set[freeze_for]) begin
        want_set[freeze_for] = 1'b0;
        directed_checked++;
        if (status !== want_verdict[freeze_for]) begin
          $error("cycle %0d: verdict %h, directed expectation %h", freeze_for, status,
                 want_verdict[freeze_for]);
          errors++;
        end
      end
    end
  endtask

  // sequencer and link driver, one step per falling edge
  task automatic sequencer_reset();
    freeze_cycle = 1;
    done_seen = -1;
    relearn_at = -1;
    for (int i = 0; i < MaxCycles; i++) begin
      cfg_set[i]  = 1'b0;
      want_set[i] = 1'b0;
    end
  endtask

  task automatic drive_sequencer();
    int k;
    int tick;
    int open_at;
    int close_at;
    bit fire;
    bit expected;
    int delay;
    int early;

    freeze  = 1'b0;
    relearn = rst_n && clock_no == relearn_at;

    if (clock_no < FirstTick) begin
      win_active = 1'b0;
      win_cycle  = '0;
      win_bank   = 1'b0;
    end else begin
      k = 1 + (clock_no - FirstTick) / period;
      tick = tick_of(k);
      win_active = clock_no >= tick + win_open && clock_no <= tick + win_close;
      win_cycle = 32'(k);
      win_bank = k[0];
    end

    open_at = tick_of(freeze_cycle) + win_open;
    close_at = tick_of(freeze_cycle) + win_close;
    expected = cfg_set[freeze_cycle] ? cfg_expected[freeze_cycle] : 1'b1;
    delay = cfg_set[freeze_cycle] ? cfg_delay[freeze_cycle] : 0;
    early = cfg_set[freeze_cycle] ? cfg_early[freeze_cycle] : close_at + 1;
    fire = 1'b0;
    if (clock_no > open_at && clock_no <= close_at + 1) begin
      if (expected) begin
        if (done && done_seen < 0) done_seen = clock_no;
        fire = (done_seen >= 0 && clock_no >= done_seen + delay) || clock_no == close_at + 1;
      end else begin
        fire = clock_no >= early || clock_no == close_at + 1;
      end
    end
    if (fire) begin
      freeze = 1'b1;
      freeze_for = freeze_cycle;
      freeze_cycle++;
      done_seen = -1;
    end
  endtask

  task automatic drive_link();
    // a presented beat stays until it is taken
    if (take_next) begin
      void'(item_data.pop_front());
      void'(item_last.pop_front());
      void'(item_not_before.pop_front());
      void'(item_gap.pop_front());
      presenting = 1'b0;
      gap_drawn  = 1'b0;
    end
    if (!presenting && item_data.size() > 0) begin
      if (!gap_drawn) begin
        gap_left  = item_gap[0];
        gap_drawn = 1'b1;
      end
      if (gap_left > 0) begin
        gap_left--;
      end else if (clock_no >= item_not_before[0] || !rst_n) begin
        presenting = 1'b1;
      end
    end
    // tready only changes on a rising edge, so it tells now whether the next edge takes the beat
    take_next = presenting && tready && rst_n;
    if (presenting) begin
      tvalid = 1'b1;
      tdata  = item_data[0];
      tlast  = item_last[0];
    end else begin
      tvalid = 1'b0;
      tdata  = rand32();
      tlast  = rand32() % 2 == 0;
    end
  endtask

  always @(negedge clk) begin
    check_outputs();

    if (reset_hold > 0) begin
      reset_hold--;
      rst_n = 1'b0;
      model_reset();
      sequencer_reset();
      freeze = 1'b0;
      relearn = 1'b0;
      win_active = 1'b0;
      win_cycle = '0;
      win_bank = 1'b0;
    end else begin
      if (!rst_n) begin
        rst_n = 1'b1;
        resets_done++;
        clock_no = 0;
        period = next_period;
        win_open = next_open;
        win_close = next_close;
      end else begin
        clock_no++;
      end
      drive_sequencer();
    end
    drive_link();
  end

  // frame building
  logic [31:0] frame[$];
  logic [15:0] tx_seq = 16'h7F30;

  task automatic frame_crc();
    logic [31:0] crc;
    logic [31:0] word;
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < frame.size(); w++) begin
      word = frame[w];
      for (int b = 0; b < 4; b++) begin
        crc = crc_byte(crc, word[8*b+:8]);
      end
    end
    frame.push_back(~crc);
  endtask

  task automatic patch(input int index, input logic [31:0] mask, input logic [31:0] value);
    frame[index] = (frame[index] & ~mask) | (value & mask);
  endtask

  task automatic build_frame(input logic [7:0] ftype, input logic [7:0] id, input logic [15:0] seq,
                             input logic [31:0] cycle, input logic [15:0] length,
                             input int payload);
    frame.delete();
    frame.push_back({ftype, id, seq});
    frame.push_back(cycle);
    frame.push_back({16'h0, length});
    for (int i = 0; i < payload; i++) frame.push_back(rand32());
    frame_crc();
  endtask

  task automatic build_cycle(input int k);
    build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k), 16'(PayloadWords), PayloadWords);
    tx_seq++;
  endtask

  task automatic build_side(input logic [7:0] ftype, input int length);
    build_frame(ftype, 8'(ChanId), tx_seq, '0, 16'(length), length);
    patch(2, 32'h00FF_0000, 32'(urange(0, 63)) << 16);
    void'(frame.pop_back());
    frame_crc();
    tx_seq++;
  endtask

  // state or loopback frame around the length limits, sometimes faulty
  task automatic random_side();
    bit state;
    int limit;
    int length;
    state  = urange(0, 1) == 1;
    limit  = state ? int'(StateChunkMaxWords) : int'(LoopbackMaxWords);
    length = urange(0, 2) == 0 ? limit + urange(-1, 1) : urange(1, limit);
    build_side(state ? FT_STATE : FT_LOOPBACK, length);
    case (urange(
        0, 9
    ))
      0: corrupt_bit();
      1: begin
        patch(0, 32'h00FF_0000, (urange(0, 3) == 0 ? 32'h80 : 32'((ChanId + 2) % 4)) << 16);
        void'(frame.pop_back());
        frame_crc();
      end
      2: begin
        frame[2] = frame[2] + 32'd1;
        void'(frame.pop_back());
        frame_crc();
      end
      default: ;
    endcase
  endtask

  // a short frame of one to three words, with a good CRC when asked
  task automatic build_short(input int words, input bit good, input logic [7:0] ftype);
    frame.delete();
    for (int i = 0; i < words - 1; i++) frame.push_back(rand32());
    if (words > 1) patch(0, 32'hFF00_0000, {ftype, 24'h0});
    frame_crc();
    if (!good) frame[words-1] = frame[words-1] ^ 32'h0000_0100;
  endtask

  task automatic corrupt_bit();
    int word;
    word = urange(0, frame.size() - 1);
    frame[word] = frame[word] ^ (32'h1 << urange(0, 31));
  endtask

  task automatic send(input int not_before, input int gap_pct);
    for (int i = 0; i < frame.size(); i++) begin
      item_data.push_back(frame[i]);
      item_last.push_back(i == frame.size() - 1);
      item_not_before.push_back(i == 0 ? not_before : 0);
      item_gap.push_back((gap_pct > 0 && urange(0, 99) < gap_pct) ? urange(1, 3) : 0);
    end
  endtask

  // scenario helpers
  task automatic wait_clock(input int n);
    while (!(rst_n && clock_no >= n && reset_hold == 0)) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (item_data.size() > 0) @(posedge clk);
  endtask

  task automatic set_cycle(input int k, input bit expected, input int delay, input int early);
    cfg_set[k] = 1'b1;
    cfg_expected[k] = expected;
    cfg_delay[k] = delay;
    cfg_early[k] = early;
  endtask

  function automatic rx_status_t verdict(input bit ok, input bit did_end, input string faults);
    rx_status_t v;
    v = '0;
    v.frame_ok = ok;
    v.done = did_end;
    v.missing = !did_end;
    for (int i = 0; i < faults.len(); i++) begin
      case (faults[i])
        "c": v.crc = 1'b1;
        "s": v.seq = 1'b1;
        "k": v.cycle = 1'b1;
        "l": v.length = 1'b1;
        "i": v.id = 1'b1;
        "t": v.ftype = 1'b1;
        "w": v.window = 1'b1;
        "L": v.late = 1'b1;
        "b": v.babble = 1'b1;
        default: ;
      endcase
    end
    return v;
  endfunction

  task automatic want(input int k, input rx_status_t v);
    want_set[k] = 1'b1;
    want_verdict[k] = v;
  endtask

  task automatic start_reset(input int hold);
    reset_hold = hold;
    while (reset_hold > 0 || !rst_n) @(posedge clk);
  endtask

  // one random cycle; returns 1 when a reset restarted the cycle count
  task automatic random_cycle(input int k, input bit touching, output bit restarted);
    int tick;
    int open_at;
    int close_at;
    int pick;
    int start;
    int gaps;
    int words;

    restarted = 1'b0;
    tick = tick_of(k);
    open_at = tick + win_open;
    close_at = tick + win_close;
    set_cycle(k, urange(0, 99) < 85, urange(0, 3), urange(open_at + 1, close_at + 1));
    start = open_at + urange(0, 60);
    gaps  = (urange(0, 3) == 0) ? 0 : urange(5, 35);
    pick  = urange(0, 99);

    if (pick < 30) begin
      build_cycle(k);
      send(start, gaps);
    end else if (pick < 34) begin
      build_cycle(k);
      corrupt_bit();
      send(start, gaps);
    end else if (pick < 37) begin
      build_frame(FT_CYCLE, 8'(urange(0, 3) == 0 ? 8'hFF : (ChanId + 1) % 4), tx_seq, 32'(k),
                  16'(PayloadWords), PayloadWords);
      tx_seq++;
      send(start, gaps);
    end else if (pick < 40) begin
      build_frame(coin() ? 8'h07 : 8'(FT_SYNC), 8'(ChanId), tx_seq, 32'(k), 16'(PayloadWords),
                  PayloadWords);
      tx_seq++;
      send(start, gaps);
    end else if (pick < 44) begin
      tx_seq = tx_seq + 16'(coin() ? urange(1, 3) : 256 * urange(1, 255));
      build_cycle(k);
      send(start, gaps);
    end else if (pick < 47) begin
      build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k) ^ (32'h1 << urange(0, 31)),
                  16'(PayloadWords), PayloadWords);
      tx_seq++;
      send(start, gaps);
    end else if (pick < 50) begin
      words = PayloadWords + (coin() ? 1 : -1) * urange(1, 2);
      build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k), coin() ? 16'(PayloadWords) : 16'(words),
                  words);
      tx_seq++;
      send(start, gaps);
    end else if (pick < 54 && !touching) begin
      build_cycle(k);
      send(open_at - urange(1, 40), gaps);
    end else if (pick < 59) begin
      build_cycle(k);
      send(close_at - urange(100, 260), gaps);
    end else if (pick < 63) begin
      wait_idle();
      build_cycle(k);
      send(close_at - (PayloadWords + 3) + urange(0, 1), 0);
    end else if (pick < 67) begin
      build_cycle(k);
      send(start, 0);
      build_cycle(k);
      send(0, gaps);
    end else if (pick < 70) begin
      // no frame at all
    end else if (pick < 80) begin
      random_side();
      send(start, gaps);
      build_cycle(k);
      send(0, gaps);
      random_side();
      send(urange(0, 3) == 0 ? close_at - urange(0, 80) : close_at + 5, gaps / 2);
    end else if (pick < 84) begin
      build_short(urange(1, 3), coin(), coin() ? 8'(FT_CYCLE) : 8'(FT_LOOPBACK));
      send(start, gaps);
      build_cycle(k);
      send(0, gaps);
    end else if (pick < 87) begin
      relearn_at = start - urange(1, 20);
      tx_seq = 16'(rand32());
      build_cycle(k);
      send(start, gaps);
    end else if (pick < 90) begin
      words = urange(1, 300);
      frame.delete();
      for (int i = 0; i < words; i++) frame.push_back(rand32());
      if (coin()) patch(0, 32'hFF00_0000, {FT_CYCLE, 24'h0});
      if (coin()) begin
        void'(frame.pop_back());
        frame_crc();
      end
      send(start, gaps);
    end else if (pick < 93) begin
      build_cycle(k);
      send(start, gaps);
      set_cycle(k, 1'b0, 0, start + urange(10, 200));
    end else if (pick < 95) begin
      build_cycle(k);
      send(start, gaps);
      wait_clock(start + urange(0, 300));
      start_reset(urange(1, 4));
      restarted = 1'b1;
    end else begin
      build_cycle(k);
      send(start, 60);
    end
  endtask

  // directed cases, separate windows
  task automatic directed_a();
    int k;
    int tick;
    int open_at;
    int close_at;

    // good frame at full rate
    k = 1;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 5, 0);
    want(k, verdict(1, 1, ""));

    // last beat on the close clock
    k = 2;
    wait_clock(tick_of(k) - 10);
    wait_idle();
    build_cycle(k);
    send(tick_of(k) + win_close - (PayloadWords + 3), 0);
    want(k, verdict(1, 1, ""));

    // last beat one clock after close, then a good frame that carries the late tail
    k = 3;
    wait_clock(tick_of(k) - 10);
    wait_idle();
    build_cycle(k);
    send(tick_of(k) + win_close - (PayloadWords + 2), 0);
    want(k, verdict(0, 0, "L"));
    k = 4;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 10, 10);
    want(k, verdict(0, 1, "L"));

    // first beat on the opening clock
    k = 5;
    wait_clock(tick_of(k) - 10);
    wait_idle();
    build_cycle(k);
    send(tick_of(k) + win_open, 0);
    want(k, verdict(1, 1, ""));

    // first beat one clock before the window
    k = 6;
    wait_clock(tick_of(k) - 10);
    wait_idle();
    build_cycle(k);
    send(tick_of(k) + win_open - 1, 0);
    want(k, verdict(0, 0, "w"));

    // CRC fault, then a jump in sequence that is learned
    k = 7;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    frame[100] = frame[100] ^ 32'h0001_0000;
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 1, "c"));
    k = 8;
    wait_clock(tick_of(k) - 10);
    tx_seq = tx_seq + 16'd500;
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(1, 1, ""));

    // sequence skip
    k = 9;
    wait_clock(tick_of(k) - 10);
    tx_seq++;
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 1, "s"));

    // wrong channel ID
    k = 10;
    wait_clock(tick_of(k) - 10);
    build_frame(FT_CYCLE, 8'(ChanId ^ 1), tx_seq, 32'(k), 16'(PayloadWords), PayloadWords);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 1, "i"));

    // frame type not taken by a receiver, so no cycle frame either
    k = 11;
    wait_clock(tick_of(k) - 10);
    build_frame(8'(FT_OUTPUT), 8'(ChanId), tx_seq, 32'(k), 16'(PayloadWords), PayloadWords);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 0, "t"));

    // wrong cycle number
    k = 12;
    wait_clock(tick_of(k) - 10);
    build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k - 1), 16'(PayloadWords), PayloadWords);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 1, "k"));

    // declared length against a full frame, then a short frame
    k = 13;
    wait_clock(tick_of(k) - 10);
    build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k), 16'(PayloadWords - 1), PayloadWords);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 1, "l"));
    k = 14;
    wait_clock(tick_of(k) - 10);
    build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k), 16'(PayloadWords), PayloadWords - 1);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 20);
    want(k, verdict(0, 1, "l"));

    // babble after an early freeze lands in the next verdict
    k = 15;
    wait_clock(tick_of(k) - 10);
    set_cycle(k, 1'b1, 0, 0);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    build_cycle(k);
    send(0, 0);
    want(k, verdict(1, 1, ""));
    k = 16;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 10);
    want(k, verdict(0, 1, "b"));

    // babble before a freeze at the close
    k = 17;
    wait_clock(tick_of(k) - 10);
    set_cycle(k, 1'b0, 0, tick_of(k) + win_close + 1);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    build_cycle(k);
    send(0, 0);
    want(k, verdict(0, 1, "b"));

    // missing frame, with a state frame running across the close that is not late
    k = 18;
    wait_clock(tick_of(k) - 10);
    build_side(FT_STATE, 256);
    send(tick_of(k) + win_close - 50, 0);
    want(k, verdict(0, 0, ""));

    // relearn before a jumped sequence number
    k = 19;
    wait_clock(tick_of(k) - 10);
    relearn_at = tick_of(k) + 2;
    tx_seq = tx_seq + 16'd9000;
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 10);
    want(k, verdict(1, 1, ""));

    // good state and loopback frames in idle time
    k = 20;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 10);
    build_side(FT_STATE, 256);
    send(tick_of(k) + win_close + 2, 10);
    build_side(FT_LOOPBACK, 64);
    send(0, 10);
    want(k, verdict(1, 1, ""));
    k = 21;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 10);
    build_side(FT_STATE, 257);
    send(tick_of(k) + win_close + 2, 10);
    want(k, verdict(1, 1, ""));
    k = 22;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 10);
    want(k, verdict(0, 1, "l"));

    // a good two-word frame is too short
    k = 23;
    wait_clock(tick_of(k) - 10);
    build_short(2, 1'b1, FT_LOOPBACK);
    send(tick_of(k) + win_open + 3, 0);
    build_cycle(k);
    send(0, 0);
    want(k, verdict(0, 1, "l"));

    // early freeze while this channel is not expected and still mid-frame
    k = 24;
    wait_clock(tick_of(k) - 10);
    set_cycle(k, 1'b0, 0, tick_of(k) + win_open + 60);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(0, 0, ""));
    k = 25;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(1, 1, ""));

    // cycle number wrong in its top bit only
    k = 26;
    wait_clock(tick_of(k) - 10);
    build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k) | 32'h8000_0000, 16'(PayloadWords),
                PayloadWords);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(0, 1, "k"));

    // freeze on the clock of the last beat while not expected, so done stays low
    k = 27;
    wait_clock(tick_of(k) - 10);
    wait_idle();
    set_cycle(k, 1'b0, 0, tick_of(k) + win_open + 3 + PayloadWords + 3);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(0, 0, ""));

    // reset in mid-frame, the tail is discarded
    k = 28;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    wait_clock(tick_of(k) + win_open + 120);
    start_reset(3);
    k = 1;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(1, 1, ""));

    // reset between frames, a frame sent at once is discarded whole
    k = 2;
    wait_clock(tick_of(k) + win_close + 20);
    wait_idle();
    start_reset(2);
    build_cycle(0);
    send(0, 0);
    k = 1;
    wait_clock(tick_of(k) - 10);
    want(k, verdict(0, 0, ""));
    k = 2;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(1, 1, ""));
  endtask

  // windows that touch: the close clock is followed by the next opening clock
  task automatic directed_b();
    int k;

    // the first frame after reset only finds the frame boundary
    k = 1;
    build_short(1, 1'b0, 8'h00);
    send(0, 0);
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + 20, 0);
    want(k, verdict(1, 1, ""));

    // a frame running into the next window is late and is not written there
    k = 2;
    wait_clock(tick_of(k) - 10);
    build_cycle(k);
    send(tick_of(k) + win_close - 120, 0);
    want(k, verdict(0, 0, "L"));
    k = 3;
    wait_clock(tick_of(k) + 150);
    build_cycle(k);
    send(0, 0);
    want(k, verdict(0, 1, "L"));

    // last beat on the close clock, next frame starts on the opening clock
    k = 4;
    wait_clock(tick_of(k) - 10);
    wait_idle();
    build_cycle(k);
    send(tick_of(k) + win_close - (PayloadWords + 3), 0);
    build_cycle(k + 1);
    send(0, 0);
    want(k, verdict(1, 1, ""));
    want(k + 1, verdict(1, 1, ""));
  endtask

  initial begin
    logic [31:0] seed;
    logic [31:0] check_crc;
    int k;
    bit restarted;

    // a seed from the command line changes the stimulus, the default one is used otherwise
    if ($value$plusargs("seed=%d", seed)) rng = rng ^ (seed * 32'h9E37_79B9);
    if (rng == '0) rng = 32'h1;

    // CRC-32C check value of "123456789"
    check_crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) check_crc = crc_byte(check_crc, 8'h31 + 8'(i));
    if (~check_crc !== 32'hE306_9283) begin
      $error("model CRC check value %h", ~check_crc);
      errors++;
    end

    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    win_active = 1'b0;
    win_cycle = '0;
    win_bank = 1'b0;
    freeze = 1'b0;
    relearn = 1'b0;
    model_reset();
    sequencer_reset();
    reset_hold = 3;

    // the link starts mid-frame, cut before reset
    for (int i = 0; i < 40; i++) frame.push_back(rand32());
    frame.push_back(32'h0);
    send(0, 20);

    directed_a();

    // A frame longer than the beat index reaches, with a length that would match after a wrap.
    k = 3;
    wait_clock(tick_of(k) - 10);
    build_frame(FT_CYCLE, 8'(ChanId), tx_seq, 32'(k), 16'(PayloadWords), PayloadWords + 131072);
    tx_seq++;
    send(tick_of(k) + win_open + 3, 0);
    want(k, verdict(0, 0, "L"));
    want(k + 1, verdict(0, 0, "L"));
    wait_idle();
    k = 2 + (clock_no - FirstTick) / period;

    for (int n = 0; n < RandomCyclesA; n++) begin
      wait_clock(tick_of(k) - 10);
      random_cycle(k, 1'b0, restarted);
      k = restarted ? 1 : k + 1;
    end

    next_period = PeriodB;
    next_open   = OpenB;
    next_close  = CloseB;
    wait_clock(tick_of(k) + 20);
    wait_idle();
    start_reset(2);
    directed_b();

    k = 6;
    for (int n = 0; n < RandomCyclesB; n++) begin
      wait_clock(tick_of(k) - 10);
      random_cycle(k, 1'b1, restarted);
      k = restarted ? 1 : k + 1;
    end
    wait_clock(tick_of(k) + period);

    // every kind of verdict must have been produced
    if (seen_frame_ok < 100 || seen_crc == 0 || seen_seq == 0 || seen_cycle == 0 ||
        seen_length == 0 || seen_id == 0 || seen_ftype == 0 || seen_window == 0 ||
        seen_late == 0 || seen_missing == 0 || seen_babble == 0 || seen_side_ok == 0 ||
        seen_side_bad == 0 || seen_late_at_freeze == 0 || seen_early_freeze == 0 ||
        seen_close_last < 2 || seen_writes < 10000 || resets_done < 4) begin
      $error("stimulus fell short: ok %0d crc %0d seq %0d cycle %0d length %0d id %0d",
             seen_frame_ok, seen_crc, seen_seq, seen_cycle, seen_length, seen_id);
      $error("ftype %0d window %0d late %0d missing %0d babble %0d side %0d/%0d", seen_ftype,
             seen_window, seen_late, seen_missing, seen_babble, seen_side_ok, seen_side_bad);
      $error("late at freeze %0d early freeze %0d close %0d writes %0d resets %0d",
             seen_late_at_freeze, seen_early_freeze, seen_close_last, seen_writes, resets_done);
      errors++;
    end
    for (int i = 0; i < MaxCycles; i++) begin
      if (want_set[i]) begin
        $error("directed expectation for cycle %0d never checked", i);
        errors++;
      end
    end
    if (directed_checked < 30) begin
      $error("only %0d directed verdicts checked", directed_checked);
      errors++;
    end

    $display("verdicts ok %0d crc %0d seq %0d cycle %0d length %0d id %0d ftype %0d",
             seen_frame_ok, seen_crc, seen_seq, seen_cycle, seen_length, seen_id, seen_ftype);
    $display("window %0d late %0d missing %0d babble %0d, side ok %0d bad %0d, writes %0d",
             seen_window, seen_late, seen_missing, seen_babble, seen_side_ok, seen_side_bad,
             seen_writes);
    $display("directed %0d, resets %0d, clock checks %0d, errors %0d", directed_checked,
             resets_done, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WatchdogClocks) @(posedge clk);
    $error("watchdog: no end after %0d clocks", WatchdogClocks);
    $display("TEST FAILED");
    $finish;
  end

endmodule
