module tb_safety;
  import ery_pkg::*;

  localparam longint unsigned WatchdogClocks = 2_000_000;

  // the four types of the pair link, the first the longest, two of one length
  localparam int unsigned NumTypes = PairTypes;
  localparam int unsigned MaxWords = PairTelegramWords;
  localparam logic [8*NumTypes-1:0] TypeCodes = PairTypeCodes;
  localparam logic [8*NumTypes-1:0] TypeWords = PairTypeWords;
  localparam int unsigned BodyWords = MaxWords - SafetyMinWords;
  localparam int unsigned BeatWidth = $clog2(MaxWords);
  localparam int unsigned WdogWidth = PairWdogWidth;
  localparam logic [7:0] UnknownCode = 8'h7E;
  localparam logic [31:0] LinkId = 32'h5A17_0C3E;

  typedef logic [MaxWords-1:0][31:0] words_t;

  typedef struct packed {
    logic [31:0] kind;
    logic [31:0] length;
    words_t      words;
  } telegram_t;

  typedef struct packed {
    logic [31:0] reason;
    logic [31:0] kind;
    words_t      words;
  } received_t;

  // Icarus 13 keeps no queue of structs, so the queues hold their bits
  typedef logic [$bits(telegram_t)-1:0] telegram_bits_t;
  typedef logic [$bits(received_t)-1:0] received_bits_t;

  logic clk;
  logic rst_n;

  // transmitter
  logic                                m_tvalid;
  logic                                m_tready;
  logic [WordWidth-1:0]                m_tdata;
  logic                                m_tlast;
  logic                                build;
  logic [SafetyTypeWidth-1:0]          build_type;
  logic [23:0]                         header;
  logic [31:0]                         echo;
  logic [BodyWords-1:0][31:0]          body;
  logic                                build_slot;
  logic                                body_slot;
  logic [BeatWidth-1:0]                body_index;
  logic [31:0]                         body_word;
  logic [31:0]                         slot_words[2][BodyWords];
  logic                                tx_mirror_load;
  peer_mirror_t                        tx_mirror;
  logic                                load;
  logic [31:0]                         load_seq;
  logic [31:0]                         next_seq;
  logic [31:0]                         sent;
  logic [31:0]                         replaced;

  // receiver, fed by the transmitter or by the bench
  logic                                loop;
  logic                                accept;
  logic                                drive_valid;
  logic [31:0]                         drive_data;
  logic                                drive_last;
  logic                                s_tvalid;
  logic                                s_tready;
  logic [WordWidth-1:0]                s_tdata;
  logic                                s_tlast;
  logic                                done;
  peer_reason_e                        reason;
  logic [SafetyTypeWidth-1:0]          rx_type;
  logic [MaxWords-2:0][31:0]           rx_words;

  assign s_tvalid = loop ? m_tvalid && accept : drive_valid;
  assign s_tdata  = loop ? m_tdata : drive_data;
  assign s_tlast  = loop ? m_tlast : drive_last;
  assign m_tready = loop && s_tready && accept;

  ery_safety_tx #(
      .NumTypes (NumTypes),
      .MaxWords (MaxWords),
      .TypeCodes(TypeCodes),
      .TypeWords(TypeWords)
  ) u_tx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .m_tvalid_o     (m_tvalid),
      .m_tready_i     (m_tready),
      .m_tdata_o      (m_tdata),
      .m_tlast_o      (m_tlast),
      .tx_id_i        (LinkId),
      .enable_event_i (1'b0),
      .disable_event_i(1'b0),
      .build_i        (build),
      .build_type_i   (build_type),
      .header_i       (header),
      .echo_i         (echo),
      .build_slot_o   (build_slot),
      .body_slot_o    (body_slot),
      .body_index_o   (body_index),
      .body_word_i    (body_word),
      .mirror_load_i  (tx_mirror_load),
      .mirror_i       (tx_mirror),
      .load_o         (load),
      .load_seq_o     (load_seq),
      .next_seq_o     (next_seq),
      .sent_o         (sent),
      .replaced_o     (replaced)
  );

  // The bench keeps the bodies as a user would. A read outside the body gives a word that no
  // telegram holds, so a beat taken from it shows.
  always_comb begin
    if (32'(body_index) < BodyWords) begin
      body_word = slot_words[body_slot][$clog2(BodyWords)'(body_index)];
    end else begin
      body_word = 32'hB0D1_0000 | 32'(body_index);
    end
  end

  ery_safety_rx #(
      .NumTypes (NumTypes),
      .MaxWords (MaxWords),
      .TypeCodes(TypeCodes),
      .TypeWords(TypeWords)
  ) u_rx (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .s_tvalid_i(s_tvalid),
      .s_tready_o(s_tready),
      .s_tdata_i (s_tdata),
      .s_tlast_i (s_tlast),
      .enable_i  (1'b1),
      .rx_id_i   (LinkId),
      .relink_i  (1'b0),
      .done_o    (done),
      .reason_o  (reason),
      .type_o    (rx_type),
      .words_o   (rx_words)
  );

  // link state unit, driven by the bench
  logic                 st_enable;
  logic [31:0]          st_tx_id;
  logic [31:0]          st_rx_id;
  logic                 st_auto_restart;
  logic                 st_restart_point;
  logic                 st_restart;
  logic [7:0]           st_startup_count;
  logic [WdogWidth-1:0] st_wdog;
  logic                 st_tick;
  logic                 st_done;
  peer_reason_e         st_rx_reason;
  logic [31:0]          st_rx_seq;
  logic [31:0]          st_rx_echo;
  logic [7:0]           st_rx_epoch;
  logic                 st_tx_load;
  logic [31:0]          st_tx_load_seq;
  logic                 st_mirror_load;
  peer_mirror_t         st_mirror;
  peer_state_e          st_state;
  peer_state_e          st_state_next;
  logic                 st_enable_event;
  logic                 st_disable_event;
  logic                 st_startup_entry;
  logic                 st_relink;
  logic                 st_take_valid;
  logic                 st_take_invalid;
  logic                 st_take_acting;
  peer_reason_e         st_reason;
  logic                 st_expiry;
  peer_reason_e         st_fault_reason;
  logic [31:0]          st_seq;
  logic [31:0]          st_echo;
  logic [7:0]           st_run;
  logic                 st_refused;
  peer_reason_e         st_last_reason;
  logic                 st_mark_valid;
  logic [31:0]          st_mark_seq;
  logic [WdogWidth-1:0] st_wdog_count;
  logic                 st_gap;

  ery_safety_state #(
      .WdogWidth(WdogWidth)
  ) u_state (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (st_enable),
      .tx_id_i        (st_tx_id),
      .rx_id_i        (st_rx_id),
      .auto_restart_i (st_auto_restart),
      .restart_point_i(st_restart_point),
      .restart_i      (st_restart),
      .startup_count_i(st_startup_count),
      .wdog_i         (st_wdog),
      .us_tick_i      (st_tick),
      .rx_done_i      (st_done),
      .rx_reason_i    (st_rx_reason),
      .rx_seq_i       (st_rx_seq),
      .rx_echo_i      (st_rx_echo),
      .rx_epoch_i     (st_rx_epoch),
      .tx_load_i      (st_tx_load),
      .tx_load_seq_i  (st_tx_load_seq),
      .mirror_load_i  (st_mirror_load),
      .mirror_i       (st_mirror),
      .state_o        (st_state),
      .state_next_o   (st_state_next),
      .enable_event_o (st_enable_event),
      .disable_event_o(st_disable_event),
      .startup_entry_o(st_startup_entry),
      .relink_o       (st_relink),
      .take_valid_o   (st_take_valid),
      .take_invalid_o (st_take_invalid),
      .take_acting_o  (st_take_acting),
      .gap_o          (st_gap),
      .reason_o       (st_reason),
      .expiry_o       (st_expiry),
      .fault_reason_o (st_fault_reason),
      .seq_o          (st_seq),
      .echo_o         (st_echo),
      .run_o          (st_run),
      .refused_o      (st_refused),
      .last_reason_o  (st_last_reason),
      .mark_valid_o   (st_mark_valid),
      .mark_seq_o     (st_mark_seq),
      .wdog_count_o   (st_wdog_count)
  );

  // the peer link never takes a telegram after a gap
  NoGapTaken_A : assert property (@(posedge clk) disable iff (!rst_n) !st_gap);

  `include "tb_checks.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired after %0d clocks", WatchdogClocks);
    $finish;
  end

  // CRC-32P4 bit by bit, bytes of each word from bits 7:0 up

  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    logic [31:0] poly;
    for (int b = 0; b < 32; b++) poly[b] = Crc32P4Poly[31-b];
    value = crc ^ {24'd0, data};
    for (int b = 0; b < 8; b++) begin
      if (value[0]) value = (value >> 1) ^ poly;
      else value = value >> 1;
    end
    return value;
  endfunction

  function automatic logic [31:0] crc_words(words_t words, int unsigned count);
    logic [31:0] crc;
    crc = LinkId;
    for (int w = 0; w < count; w++) begin
      for (int b = 0; b < 4; b++) crc = crc_byte(crc, 8'(words[w] >> (8 * b)));
    end
    return ~crc;
  endfunction

  function automatic int unsigned length_of(int unsigned kind);
    return 32'(TypeWords[8*kind+:8]);
  endfunction

  // a telegram of a type with its CRC, the header code given apart
  function automatic telegram_t make(int unsigned kind, logic [7:0] code, int unsigned length,
                                     logic [31:0] seq);
    telegram_t telegram;
    words_t    words;
    words = '0;
    words[0] = {code, 24'($urandom)};
    words[1] = seq;
    for (int w = 2; w < length - 1; w++) words[w] = $urandom;
    words[length-1] = crc_words(words, length - 1);
    telegram.kind = kind;
    telegram.length = length;
    telegram.words = words;
    return telegram;
  endfunction

  function automatic peer_reason_e verdict_of_length(int unsigned sent, int unsigned length);
    if (sent < length) return PR_SHORT;
    if (sent > length) return PR_LONG;
    return PR_NONE;
  endfunction

  // tests act after the drivers of the falling edge
  task automatic next_clock();
    @(negedge clk);
    #1;
  endtask

  always @(posedge clk) begin
    clocks++;
  end

  // receive monitor

  received_bits_t received[$];

  always @(posedge clk) begin : receive_monitor
    received_t got;
    if (rst_n && done) begin
      got.reason = 32'(reason);
      got.kind = 32'(rx_type);
      got.words = {32'd0, rx_words};
      received.push_back(got);
    end
  end

  // Transmit model: a build goes out at once when nothing is in flight or the last beat is
  // taken on that clock, waits behind one in flight otherwise, and replaces a waiting one. A
  // build gets the slot that the telegram sent after this clock does not hold.

  telegram_bits_t expected[$];
  telegram_bits_t loop_expected[$];
  telegram_t   waiting;
  bit          waiting_valid;
  bit          waiting_slot;
  bit          sending;
  bit          send_slot;
  logic [31:0] model_seq;
  int unsigned model_replaced;
  int unsigned model_sent;
  int unsigned built_of_type[NumTypes];
  int unsigned builds_idle;
  int unsigned builds_sending;
  int unsigned builds_as_queue_starts;
  int unsigned mirror_loads;
  int unsigned mirror_loads_on_start;
  int unsigned slot_writes;
  bit          scribble;
  telegram_t   built_now;

  always_comb begin : built_words
    words_t words;
    words = '0;
    words[0] = {TypeCodes[8*build_type+:8], header};
    words[2] = echo;
    for (int w = 0; w < BodyWords; w++) begin
      if (w + SafetyLeadWords < length_of(32'(build_type)) - 1) words[w+SafetyLeadWords] = body[w];
    end
    built_now.kind = 32'(build_type);
    built_now.length = length_of(32'(build_type));
    built_now.words = words;
  end

  always @(posedge clk) begin : transmit_model
    bit          free;
    bit          take;
    bit          want_slot;
    logic [31:0] seq_base;
    telegram_t   loaded;
    words_t      words;
    if (!rst_n) begin
      waiting_valid = 1'b0;
      waiting_slot = 1'b0;
      sending = 1'b0;
      send_slot = 1'b0;
      model_seq = '0;
      model_replaced = 0;
    end else begin
      free = !sending || (m_tvalid && m_tready && m_tlast);
      take = free && (waiting_valid || build);
      seq_base = tx_mirror_load ? tx_mirror.next_seq : model_seq;
      if (!sending) want_slot = 1'b0;
      else if (free && waiting_valid) want_slot = send_slot;
      else want_slot = !send_slot;
      check32("build slot", 32'(build_slot), 32'(want_slot));
      check32("next sequence number", next_seq, model_seq);
      if (take) check32("sequence number at the start", load_seq, seq_base);
      if (build) begin
        if (!sending) builds_idle++;
        else if (free && waiting_valid) builds_as_queue_starts++;
        else builds_sending++;
      end
      if (tx_mirror_load) begin
        mirror_loads++;
        if (take) mirror_loads_on_start++;
      end

      if (take) begin
        loaded = waiting_valid ? waiting : built_now;
        words = loaded.words;
        words[1] = seq_base;
        words[loaded.length-1] = crc_words(words, loaded.length - 1);
        loaded.words = words;
        expected.push_back(loaded);
        send_slot = waiting_valid ? waiting_slot : want_slot;
      end
      model_seq = seq_base + 32'(take);
      if (build && (waiting_valid || !free)) begin
        if (waiting_valid && !free) model_replaced++;
        waiting = built_now;
        waiting_valid = 1'b1;
        waiting_slot = want_slot;
      end else if (take) begin
        waiting_valid = 1'b0;
      end
      sending = take || (sending && !free);

      // The user writes a body into the slot the transmitter names on the build. The bench also
      // fills every slot that no telegram holds with other words, so a read of a free slot shows.
      for (int slot = 0; slot < 2; slot++) begin
        if (build && build_slot == 1'(slot)) begin
          for (int w = 0; w < BodyWords; w++) slot_words[slot][w] <= body[w];
          slot_writes++;
        end else if (scribble && !(sending && send_slot == 1'(slot)) &&
                     !(waiting_valid && waiting_slot == 1'(slot))) begin
          for (int w = 0; w < BodyWords; w++) slot_words[slot][w] <= $urandom;
        end
      end
    end
  end

  // mirror loads of the next sequence number, at random clocks of the loop test
  bit mirror_loads_on;

  always @(negedge clk) begin : mirror_driver
    #1;
    tx_mirror_load = mirror_loads_on && $urandom_range(60) == 0;
    tx_mirror.held = {$urandom, $urandom};
    tx_mirror.mark_seq = $urandom;
    tx_mirror.next_seq = $urandom;
    tx_mirror.rt_count = PeerWdogWidth'($urandom);
    tx_mirror.marked = 1'($urandom);
    tx_mirror.state = peer_state_e'(2'($urandom));
  end

  // transmit monitor against the model

  words_t      beats;
  int unsigned beat_count;

  always @(posedge clk) begin : transmit_monitor
    telegram_t want;
    words_t    want_words;
    if (rst_n && m_tvalid && m_tready) begin
      if (beat_count < MaxWords) beats[beat_count] = m_tdata;
      beat_count++;
      if (m_tlast) begin
        if (expected.size() == 0) begin
          fail("a telegram was sent that was never built");
        end else begin
          want = expected.pop_front();
          want_words = want.words;
          if (loop) loop_expected.push_back(want);
          checks++;
          if (beat_count != want.length) begin
            fail($sformatf("type %0d sent in %0d beats, want %0d", want.kind, beat_count,
                           want.length));
          end
          for (int w = 0; w < want.length && w < beat_count; w++) begin
            check32($sformatf("type %0d beat %0d", want.kind, w), beats[w], want_words[w]);
          end
        end
        model_sent++;
        beat_count = 0;
      end
    end
  end

  // driven telegrams

  task automatic drive(telegram_t telegram, int unsigned beats_sent);
    words_t words;
    words = telegram.words;
    for (int w = 0; w < beats_sent; w++) begin
      while ($urandom_range(3) == 0) next_clock();
      drive_valid = 1'b1;
      drive_data = w < MaxWords ? words[w] : $urandom;
      drive_last = w == beats_sent - 1;
      @(posedge clk);
      expect_true("receiver ready", s_tready);
      next_clock();
      drive_valid = 1'b0;
      drive_last = 1'b0;
    end
  endtask

  task automatic expect_received(string what, peer_reason_e want_reason, int unsigned want_kind,
                                 telegram_t telegram);
    received_t got;
    words_t    got_words;
    words_t    want_words;
    next_clock();
    next_clock();
    checks++;
    if (received.size() != 1) begin
      fail($sformatf("%s: %0d verdicts, want 1", what, received.size()));
      received.delete();
      return;
    end
    got = received.pop_front();
    check32({what, ": reason"}, 32'(got.reason), 32'(want_reason));
    if (want_reason == PR_NONE || want_reason == PR_TYPE) begin
      check32({what, ": type"}, 32'(got.kind), 32'(want_kind));
    end
    if (want_reason == PR_NONE) begin
      got_words = got.words;
      want_words = telegram.words;
      for (int w = 0; w < telegram.length - 1; w++) begin
        check32($sformatf("%s: word %0d", what, w), got_words[w], want_words[w]);
      end
    end
  endtask

  task automatic test_framing();
    telegram_t   telegram;
    int unsigned length;
    int unsigned flip;
    words_t      words;
    $display("test: framing by type");
    loop = 1'b0;

    // the first beat after reset only finds the frame
    drive(make(0, TypeCodes[7:0], 1, '0), 1);
    next_clock();
    expect_true("no verdict on the sync beat", received.size() == 0);

    for (int round = 0; round < 4; round++) begin
      for (int unsigned kind = 0; kind < NumTypes; kind++) begin
        length = length_of(kind);
        telegram = make(kind, TypeCodes[8*kind+:8], length, $urandom);
        drive(telegram, length);
        expect_received($sformatf("type %0d whole", kind), PR_NONE, kind, telegram);
        drive(telegram, length - 1);
        expect_received($sformatf("type %0d short", kind), PR_SHORT, kind, telegram);
        drive(telegram, length + 1 + $urandom_range(2));
        expect_received($sformatf("type %0d long", kind), PR_LONG, kind, telegram);
        // a flipped code bit would change the length, so the code is kept
        flip = $urandom_range(length - 1);
        words = telegram.words;
        words[flip] = words[flip] ^ (32'(1) << $urandom_range(flip == 0 ? 23 : 31));
        telegram.words = words;
        drive(telegram, length);
        expect_received($sformatf("type %0d corrupted", kind), PR_CRC, kind, telegram);
      end

      // a code of no type takes the length of the first type
      telegram = make(0, UnknownCode, length_of(0), $urandom);
      drive(telegram, length_of(0));
      expect_received("unknown code", PR_TYPE, 0, telegram);
      drive(telegram, length_of(0) + 1 + $urandom_range(2));
      expect_received("unknown code, longer", PR_LONG, 0, telegram);
      for (int unsigned other = 1; other < NumTypes; other++) begin
        telegram = make(other, UnknownCode, length_of(other), $urandom);
        drive(telegram, length_of(other));
        expect_received($sformatf("unknown code in the length of type %0d", other),
                        verdict_of_length(length_of(other), length_of(0)), 0, telegram);
      end

      // each code against the lengths of the others, whole where two types share a length
      for (int unsigned kind = 0; kind < NumTypes; kind++) begin
        for (int unsigned other = 0; other < NumTypes; other++) begin
          if (other == kind) continue;
          telegram = make(kind, TypeCodes[8*kind+:8], length_of(other), $urandom);
          drive(telegram, length_of(other));
          expect_received($sformatf("type %0d in the length of type %0d", kind, other),
                          verdict_of_length(length_of(other), length_of(kind)), kind, telegram);
        end
      end

      // a single beat
      flip = $urandom_range(NumTypes - 1);
      drive(make(0, TypeCodes[8*flip+:8], 1, '0), 1);
      expect_received("single beat", PR_SHORT, 0, telegram);
    end
  endtask

  // one build clock, with other words before and after it
  task automatic build_one(int unsigned kind);
    build = 1'b1;
    build_type = SafetyTypeWidth'(kind);
    header = 24'($urandom);
    echo = $urandom;
    for (int w = 0; w < BodyWords; w++) body[w] = $urandom;
    built_of_type[build_type]++;
    next_clock();
    build = 1'b0;
    header = 24'($urandom);
    echo = $urandom;
    for (int w = 0; w < BodyWords; w++) body[w] = $urandom;
  endtask

  task automatic wait_sent();
    for (int w = 0; w < 400 && (m_tvalid || expected.size() != 0); w++) next_clock();
  endtask

  task automatic test_loop(int unsigned builds);
    int unsigned gap;
    received_t   got;
    $display("test: %0d telegrams from the transmitter", builds);
    loop = 1'b1;
    scribble = 1'b1;
    mirror_loads_on = 1'b1;
    for (int n = 0; n < builds; n++) begin
      next_clock();
      build_one($urandom_range(NumTypes - 1));
      // bursts of builds make some wait and some be replaced
      gap = ($urandom_range(3) == 0) ? $urandom_range(2) : $urandom_range(4, 30);
      repeat (gap) next_clock();
      accept = $urandom_range(4) != 0;
      while ($urandom_range(7) == 0) begin
        accept = !accept;
        next_clock();
      end
      accept = 1'b1;
    end
    wait_sent();

    // A third build at every offset from the start of the first, with the second waiting,
    // meets the first in flight, on its last beat and after it.
    for (int unsigned kind = 0; kind < NumTypes; kind++) begin
      for (int unsigned offset = 0; offset <= length_of(kind) + 1; offset++) begin
        build_one(kind);
        build_one($urandom_range(NumTypes - 1));
        repeat (offset) next_clock();
        build_one($urandom_range(NumTypes - 1));
        wait_sent();
      end
    end
    mirror_loads_on = 1'b0;
    repeat (2) next_clock();
    idle_checks();

    checks++;
    if (received.size() != model_sent) begin
      fail($sformatf("%0d telegrams received, %0d sent", received.size(), model_sent));
    end
    while (received.size() != 0) begin
      got = received.pop_front();
      check32("loop reason", 32'(got.reason), 32'(PR_NONE));
    end
    check32("sent count", sent, 32'(model_sent));
    check32("replaced count", replaced, 32'(model_replaced));
    check32("next sequence number", next_seq, model_seq);
    for (int unsigned kind = 0; kind < NumTypes; kind++) begin
      expect_true($sformatf("type %0d built", kind), built_of_type[kind] != 0);
    end
    expect_true("a waiting telegram replaced", model_replaced != 0);
    expect_true("a build while idle", builds_idle != 0);
    expect_true("a build while one is sent", builds_sending != 0);
    expect_true("a build as a waiting telegram starts", builds_as_queue_starts != 0);
    expect_true("a mirror load", mirror_loads != 0);
    expect_true("a mirror load as a telegram starts", mirror_loads_on_start != 0);
    $display("builds: %0d idle, %0d while sending, %0d as a waiting one starts; %0d mirror loads",
             builds_idle, builds_sending, builds_as_queue_starts, mirror_loads);
  endtask

  task automatic idle_checks();
    expect_true("transmitter idle", !m_tvalid);
    expect_true("nothing left to send", expected.size() == 0);
  endtask

  // words of each telegram received in the loop, checked against the transmit model
  always @(posedge clk) begin : loop_monitor
    telegram_t want;
    words_t    want_words;
    if (rst_n && loop && done) begin
      if (loop_expected.size() == 0) begin
        fail("a telegram was received that was not sent");
      end else begin
        want = loop_expected.pop_front();
        want_words = want.words;
        checks++;
        if (32'(rx_type) != want.kind) begin
          fail($sformatf("received type %0d, sent %0d", rx_type, want.kind));
        end
        for (int w = 0; w < want.length - 1; w++) begin
          if (rx_words[w] !== want_words[w]) begin
            fail($sformatf("type %0d word %0d: got 0x%08h, sent 0x%08h", want.kind, w,
                           rx_words[w], want_words[w]));
          end
        end
      end
    end
  end

  // Link state model. A valid telegram acts when the link was OK before it or it brings the
  // link to OK. A mirror load replaces the state, the mark and the watchdog count on a clock
  // where the link stays enabled and enters no STARTUP, and the receiver keeps its own sequence
  // number and count of consecutive valid telegrams.

  bit           m_enabled;
  logic [31:0]  m_tx_id;
  logic [31:0]  m_rx_id;
  peer_state_e  m_state;
  bit           m_relearn;
  logic [31:0]  m_seq;
  logic [7:0]   m_run;
  bit           m_refused;
  peer_reason_e m_last_reason;
  bit           m_mark_valid;
  logic [31:0]  m_mark_seq;
  logic [WdogWidth-1:0] m_count;
  bit           m_echo_seen;
  logic [7:0]   m_epoch;

  int unsigned cover_loads;
  int unsigned cover_loads_dropped;
  int unsigned cover_load_of[4];
  int unsigned cover_load_with_valid;
  int unsigned cover_load_with_invalid;
  int unsigned cover_load_with_start;
  int unsigned cover_load_with_tick;
  int unsigned cover_load_over_expiry;
  int unsigned cover_acting_to_ok;
  int unsigned cover_acting_in_ok;
  int unsigned cover_acting_at_expiry;
  int unsigned cover_valid_in_startup;
  int unsigned cover_valid_in_failed;
  int unsigned cover_to_ok_lost_to_expiry;
  int unsigned cover_relearn_in_ok;
  int unsigned cover_expiry;
  int unsigned cover_epoch_relearn;
  int unsigned cover_epoch_drop;
  int unsigned cover_epoch_lower_in_relearn;

  always @(posedge clk) begin : state_model
    bit           enable_event;
    bit           disable_event;
    bit           id_event;
    bit           restart_taken;
    bit           entry;
    bit           relink;
    bit           loaded;
    bit           decided;
    bit           valid;
    bit           invalid;
    bit           expiry;
    bit           echo_restart;
    bit           completes;
    bit           acting;
    bit           higher;
    bit           stale;
    logic [7:0]   epoch_step;
    peer_reason_e reason;
    peer_state_e  next;
    logic [7:0]   run_next;
    if (!rst_n) begin
      m_enabled = 1'b0;
      m_tx_id = '0;
      m_rx_id = '0;
      m_state = PEER_DISABLED;
      m_relearn = 1'b1;
      m_seq = '0;
      m_run = '0;
      m_refused = 1'b0;
      m_last_reason = PR_NONE;
      m_mark_valid = 1'b0;
      m_mark_seq = '0;
      m_count = '0;
      m_echo_seen = 1'b0;
      m_epoch = '0;
    end else begin
      // events of the configuration and restarts
      enable_event = st_enable && !m_enabled;
      disable_event = !st_enable && m_enabled;
      id_event = st_enable && m_enabled && (st_tx_id != m_tx_id || st_rx_id != m_rx_id);
      restart_taken = st_restart && m_state == PEER_FAILED;
      entry = !disable_event && (enable_event || id_event || restart_taken ||
                                 st_restart_point && st_auto_restart && m_state == PEER_FAILED);
      relink = enable_event || disable_event || entry;
      loaded = st_mirror_load && m_enabled && st_enable && !entry;

      // verdict with the epoch and sequence checks
      epoch_step = st_rx_epoch - m_epoch;
      higher = epoch_step != 0 && !epoch_step[7];
      stale = st_rx_reason == PR_NONE && !m_relearn && epoch_step[7];
      decided = st_done && !relink && m_state != PEER_DISABLED && !stale;
      if (st_rx_reason != PR_NONE) reason = st_rx_reason;
      else if (!m_relearn && !higher && st_rx_seq != m_seq + 32'd1) reason = PR_SEQUENCE;
      else reason = PR_NONE;
      valid = decided && reason == PR_NONE;
      invalid = decided && reason != PR_NONE;

      // round-trip watchdog
      expiry = m_state != PEER_DISABLED && !disable_event && !entry && !loaded && st_tick &&
          {1'b0, m_count} + 1 >= {1'b0, st_wdog};
      echo_restart = valid && m_mark_valid && st_rx_echo - m_mark_seq < 32'h8000_0000;

      // link state
      run_next = m_run == 8'hFF ? m_run : m_run + 8'd1;
      completes = m_state == PEER_STARTUP && valid && run_next >= st_startup_count &&
          (m_echo_seen || echo_restart);
      next = m_state;
      if (disable_event) next = PEER_DISABLED;
      else if (entry) next = PEER_STARTUP;
      else if (loaded && st_mirror.state == PEER_DISABLED) next = PEER_STARTUP;
      else if (loaded) next = st_mirror.state;
      else if (m_state == PEER_STARTUP || m_state == PEER_OK) begin
        if (expiry || invalid) next = PEER_FAILED;
        else if (completes) next = PEER_OK;
      end
      acting = valid && (m_state == PEER_OK || next == PEER_OK);

      // outputs of this clock
      check32("link state", 32'(st_state), 32'(m_state));
      check32("next link state", 32'(st_state_next), 32'(next));
      check32("enable event", 32'(st_enable_event), 32'(enable_event));
      check32("disable event", 32'(st_disable_event), 32'(disable_event));
      check32("startup entry", 32'(st_startup_entry), 32'(entry));
      check32("relink", 32'(st_relink), 32'(relink));
      check32("valid verdict", 32'(st_take_valid), 32'(valid));
      check32("invalid verdict", 32'(st_take_invalid), 32'(invalid));
      check32("acting", 32'(st_take_acting), 32'(acting));
      check32("expiry", 32'(st_expiry), 32'(expiry));
      if (decided) check32("check reason", 32'(st_reason), 32'(reason));
      if (expiry || invalid) begin
        check32("fault reason", 32'(st_fault_reason), 32'(expiry ? PR_WATCHDOG : reason));
      end
      check32("latest sequence number", st_seq, m_seq);
      check32("echo", st_echo, enable_event ? '0 : m_seq);
      check32("consecutive count", 32'(st_run), 32'(m_run));
      check32("restart refused", 32'(st_refused), 32'(m_refused));
      check32("last fault reason", 32'(st_last_reason), 32'(m_last_reason));
      check32("mark flag", 32'(st_mark_valid), 32'(m_mark_valid));
      check32("marked number", st_mark_seq, m_mark_seq);
      check32("watchdog count", 32'(st_wdog_count), 32'(m_count));

      // coverage of the acting flag and the load
      if (st_mirror_load && !loaded) cover_loads_dropped++;
      if (loaded) begin
        cover_loads++;
        cover_load_of[st_mirror.state]++;
        if (valid) cover_load_with_valid++;
        if (invalid) cover_load_with_invalid++;
        if (st_tx_load) cover_load_with_start++;
        if (st_tick) cover_load_with_tick++;
        if (st_tick && m_state != PEER_DISABLED && {1'b0, m_count} + 1 >= {1'b0, st_wdog}) begin
          cover_load_over_expiry++;
        end
      end
      if (acting && m_state == PEER_STARTUP) cover_acting_to_ok++;
      if (acting && m_state == PEER_OK) cover_acting_in_ok++;
      if (acting && expiry) cover_acting_at_expiry++;
      if (valid && !acting && m_state == PEER_STARTUP) cover_valid_in_startup++;
      if (valid && m_state == PEER_FAILED) cover_valid_in_failed++;
      if (completes && expiry) cover_to_ok_lost_to_expiry++;
      if (valid && m_state == PEER_OK && m_relearn) cover_relearn_in_ok++;
      if (expiry) cover_expiry++;
      if (valid && !m_relearn && higher && st_rx_seq != m_seq + 32'd1) cover_epoch_relearn++;
      if (st_done && !relink && m_state != PEER_DISABLED && stale) cover_epoch_drop++;
      if (valid && m_relearn && epoch_step[7]) cover_epoch_lower_in_relearn++;

      // registers
      if (next == PEER_STARTUP && m_state != PEER_STARTUP ||
          next == PEER_FAILED && m_state != PEER_FAILED) begin
        m_relearn = 1'b1;
      end else if (valid && m_state != PEER_FAILED) begin
        m_relearn = 1'b0;
      end
      if (enable_event) begin
        m_seq = '0;
        m_epoch = '0;
      end else if (valid) begin
        m_seq = st_rx_seq;
        m_epoch = st_rx_epoch;
      end
      if (entry || disable_event) m_run = '0;
      else if (valid && m_state != PEER_FAILED) m_run = run_next;
      if (restart_taken) m_refused = 1'b0;
      else if (st_restart) m_refused = 1'b1;
      if (expiry || invalid) m_last_reason = expiry ? PR_WATCHDOG : reason;
      if (disable_event || m_state == PEER_DISABLED && !entry) begin
        m_count = '0;
        m_mark_valid = 1'b0;
      end else if (loaded) begin
        m_count = WdogWidth'(st_mirror.rt_count);
        m_mark_valid = st_mirror.marked;
        m_mark_seq = st_mirror.mark_seq;
      end else if (entry || expiry || echo_restart) begin
        m_count = '0;
        m_mark_valid = st_tx_load;
        if (st_tx_load) m_mark_seq = st_tx_load_seq;
      end else begin
        if (st_tick) m_count = m_count + 1'b1;
        if (!m_mark_valid && st_tx_load) begin
          m_mark_valid = 1'b1;
          m_mark_seq = st_tx_load_seq;
        end
      end
      if (entry || loaded) m_echo_seen = 1'b0;
      else if (echo_restart) m_echo_seen = 1'b1;
      m_enabled = st_enable;
      m_tx_id = st_tx_id;
      m_rx_id = st_rx_id;
      m_state = next;
    end
  end

  // A remote side that echoes the numbers sent here and now and then loses, repeats or spoils a
  // telegram, with mirror loads of any state between its telegrams and on their clocks.
  task automatic test_state(int unsigned clock_count, bit epochs = 1'b0);
    logic [7:0]  remote_epoch;
    logic [31:0] remote_seq;
    logic [31:0] local_seq;
    int unsigned gap;
    int unsigned off_clocks;
    int unsigned pick;
    $display("test: link state over %0d clocks, epochs %0d", clock_count, epochs);
    remote_epoch = '0;
    remote_seq = $urandom;
    local_seq = $urandom;
    gap = 10;
    off_clocks = 0;
    st_enable = 1'b1;
    st_startup_count = 8'd2;
    st_wdog = WdogWidth'(40);
    for (int clock = 0; clock < clock_count; clock++) begin
      next_clock();
      st_tick = clock % 4 == 0;
      st_restart_point = $urandom_range(399) == 0;
      st_restart = $urandom_range(1499) == 0;
      if ($urandom_range(4999) == 0) st_auto_restart = !st_auto_restart;
      if ($urandom_range(3999) == 0) st_rx_id = st_rx_id ^ 32'h1;
      if ($urandom_range(19_999) == 0) st_startup_count = 8'($urandom_range(3));

      // the link is disabled now and then for a while
      if (off_clocks != 0) begin
        off_clocks--;
        st_enable = off_clocks == 0;
      end else if ($urandom_range(4999) == 0) begin
        off_clocks = $urandom_range(10, 60);
        st_enable = 1'b0;
      end

      // telegrams sent here, each one numbered
      st_tx_load = $urandom_range(11) == 0;
      st_tx_load_seq = local_seq;
      if (st_tx_load) local_seq++;

      // telegrams received, mostly in sequence and echoing a recent number
      st_done = 1'b0;
      if (gap != 0) begin
        gap--;
      end else begin
        st_done = 1'b1;
        pick = $urandom_range(99);
        if (pick < 3) st_rx_seq = remote_seq;
        else if (pick < 6) st_rx_seq = remote_seq + 32'd2;
        else st_rx_seq = remote_seq + 32'd1;
        remote_seq = st_rx_seq;
        st_rx_epoch = remote_epoch;

        // a takeover raises the epoch and may jump the numbers, and a late telegram of an
        // earlier sender comes at a lower epoch with any number
        pick = epochs ? $urandom_range(99) : 99;
        if (pick < 4) begin
          remote_epoch = remote_epoch + 8'($urandom_range(1, 127));
          if ($urandom_range(1) == 0) remote_seq = $urandom;
          st_rx_epoch = remote_epoch;
          st_rx_seq = remote_seq;
        end else if (pick < 9) begin
          st_rx_epoch = remote_epoch - 8'($urandom_range(1, 128));
          st_rx_seq = $urandom;
        end
        st_rx_reason = PR_NONE;
        if ($urandom_range(99) >= 93) st_rx_reason = peer_reason_e'($urandom_range(1, 4));
        pick = $urandom_range(99);
        if (pick < 80) st_rx_echo = local_seq - 32'd1;
        else if (pick < 90) st_rx_echo = local_seq - 32'($urandom_range(2, 20));
        else st_rx_echo = $urandom;
        gap = $urandom_range(99) < 98 ? $urandom_range(3, 40) : $urandom_range(150, 300);
      end

      // mirror loads, some on the clock of a verdict or a start
      st_mirror_load = $urandom_range(149) == 0 || st_done && $urandom_range(19) == 0 ||
          st_tx_load && $urandom_range(29) == 0;
      st_mirror.held = {$urandom, $urandom};
      st_mirror.state = peer_state_e'($urandom_range(3));
      st_mirror.marked = 1'($urandom);
      st_mirror.mark_seq = local_seq - 32'($urandom_range(4));
      st_mirror.rt_count = PeerWdogWidth'($urandom_range(41));
      st_mirror.next_seq = $urandom;
    end
    next_clock();
    st_done = 1'b0;
    st_mirror_load = 1'b0;
    st_tx_load = 1'b0;

    $display("link state: %0d loads (%0d dropped), %0d acting on the way to OK, %0d in OK",
             cover_loads, cover_loads_dropped, cover_acting_to_ok, cover_acting_in_ok);
    expect_true("acting telegram that brings the link to OK", cover_acting_to_ok != 0);
    expect_true("acting telegram in OK", cover_acting_in_ok != 0);
    expect_true("acting telegram in OK on an expiry", cover_acting_at_expiry != 0);
    expect_true("valid telegram in STARTUP that does not act", cover_valid_in_startup != 0);
    expect_true("valid telegram in FAILED", cover_valid_in_failed != 0);
    expect_true("completion of STARTUP lost to an expiry", cover_to_ok_lost_to_expiry != 0);
    expect_true("relearn in OK after a load", cover_relearn_in_ok != 0);
    expect_true("watchdog expiry", cover_expiry != 0);
    expect_true("load dropped for a configuration event", cover_loads_dropped != 0);
    for (int state = 0; state < 4; state++) begin
      expect_true($sformatf("load of state %0d", state), cover_load_of[state] != 0);
    end
    expect_true("load on the clock of a valid telegram", cover_load_with_valid != 0);
    expect_true("load on the clock of an invalid telegram", cover_load_with_invalid != 0);
    expect_true("load on the clock of a start", cover_load_with_start != 0);
    expect_true("load on a tick", cover_load_with_tick != 0);
    expect_true("load over an expiry", cover_load_over_expiry != 0);
    if (epochs) begin
      $display("epochs: %0d relearns, %0d drops, %0d lower taken in a relearn",
               cover_epoch_relearn, cover_epoch_drop, cover_epoch_lower_in_relearn);
      expect_true("relearn on a higher epoch", cover_epoch_relearn != 0);
      expect_true("drop of a lower epoch", cover_epoch_drop != 0);
      expect_true("lower epoch taken while relearning", cover_epoch_lower_in_relearn != 0);
    end else begin
      expect_true("no epoch effect at epoch 0", cover_epoch_relearn + cover_epoch_drop == 0);
    end
  endtask

  int unsigned seed;
  int unsigned builds;
  int unsigned clock_count;
  int unsigned epoch_clocks;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("builds=%d", builds)) builds = 600;
    if (!$value$plusargs("state_clocks=%d", clock_count)) clock_count = 200_000;
    if (!$value$plusargs("epoch_clocks=%d", epoch_clocks)) epoch_clocks = 60_000;
    void'($urandom(seed));
    rst_n = 1'b0;
    loop = 1'b0;
    accept = 1'b1;
    drive_valid = 1'b0;
    drive_data = '0;
    drive_last = 1'b0;
    build = 1'b0;
    build_type = '0;
    header = '0;
    echo = '0;
    body = '0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int w = 0; w < BodyWords; w++) slot_words[slot][w] = '0;
    end
    scribble = 1'b0;
    mirror_loads_on = 1'b0;
    tx_mirror_load = 1'b0;
    tx_mirror = '0;
    model_sent = 0;
    beat_count = 0;
    for (int unsigned kind = 0; kind < NumTypes; kind++) built_of_type[kind] = 0;
    st_enable = 1'b0;
    st_tx_id = 32'h0BAD_F00D;
    st_rx_id = 32'h0BAD_F00C;
    st_auto_restart = 1'b1;
    st_restart_point = 1'b0;
    st_restart = 1'b0;
    st_startup_count = 8'd2;
    st_wdog = '1;
    st_tick = 1'b0;
    st_done = 1'b0;
    st_rx_reason = PR_NONE;
    st_rx_seq = '0;
    st_rx_echo = '0;
    st_rx_epoch = '0;
    st_tx_load = 1'b0;
    st_tx_load_seq = '0;
    st_mirror_load = 1'b0;
    st_mirror = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) next_clock();

    test_framing();
    test_loop(builds);
    test_state(clock_count);
    test_state(epoch_clocks, 1'b1);

    $display("%0d checks, %0d errors, %0d clocks, %0d telegrams sent, %0d replaced", checks,
             errors, clocks, model_sent, model_replaced);
    print_verdict();
    $finish;
  end

endmodule
