module tb_safety;
  import ery_pkg::*;

  localparam longint unsigned WatchdogClocks = 2_000_000;

  // three types, the first neither the shortest nor the longest
  localparam int unsigned NumTypes = 3;
  localparam int unsigned MaxWords = 10;
  localparam logic [8*NumTypes-1:0] TypeCodes = {8'h53, 8'h52, 8'h51};
  localparam logic [8*NumTypes-1:0] TypeWords = {8'd10, 8'd4, 8'd7};
  localparam int unsigned BodyWords = MaxWords - SafetyMinWords;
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
      .words_i        (body),
      .load_o         (load),
      .load_seq_o     (load_seq),
      .next_seq_o     (next_seq),
      .sent_o         (sent),
      .replaced_o     (replaced)
  );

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
  // taken on that clock, waits behind one in flight otherwise, and replaces a waiting one.

  telegram_bits_t expected[$];
  telegram_bits_t loop_expected[$];
  telegram_t   waiting;
  bit          waiting_valid;
  bit          sending;
  logic [31:0] model_seq;
  int unsigned model_replaced;
  int unsigned model_sent;
  int unsigned built_of_type[NumTypes];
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
    bit        free;
    bit        take;
    telegram_t loaded;
    words_t    words;
    if (!rst_n) begin
      waiting_valid = 1'b0;
      sending = 1'b0;
      model_seq = '0;
      model_replaced = 0;
    end else begin
      free = !sending || (m_tvalid && m_tready && m_tlast);
      take = free && (waiting_valid || build);
      if (take) begin
        loaded = waiting_valid ? waiting : built_now;
        words = loaded.words;
        words[1] = model_seq;
        words[loaded.length-1] = crc_words(words, loaded.length - 1);
        loaded.words = words;
        expected.push_back(loaded);
        model_seq++;
      end
      if (build && (waiting_valid || !free)) begin
        if (waiting_valid && !free) model_replaced++;
        waiting = built_now;
        waiting_valid = 1'b1;
      end else if (take) begin
        waiting_valid = 1'b0;
      end
      sending = take || (sending && !free);
    end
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
      telegram = make(1, UnknownCode, length_of(1), $urandom);
      drive(telegram, length_of(1));
      expect_received("unknown code, shorter", PR_SHORT, 0, telegram);
      telegram = make(2, UnknownCode, length_of(2), $urandom);
      drive(telegram, length_of(2));
      expect_received("unknown code, longer", PR_LONG, 0, telegram);

      // each code against the lengths of the others
      for (int unsigned kind = 0; kind < NumTypes; kind++) begin
        for (int unsigned other = 0; other < NumTypes; other++) begin
          if (other == kind) continue;
          telegram = make(kind, TypeCodes[8*kind+:8], length_of(other), $urandom);
          drive(telegram, length_of(other));
          expect_received($sformatf("type %0d in the length of type %0d", kind, other),
                          length_of(other) < length_of(kind) ? PR_SHORT : PR_LONG, kind,
                          telegram);
        end
      end

      // a single beat
      flip = $urandom_range(NumTypes - 1);
      drive(make(0, TypeCodes[8*flip+:8], 1, '0), 1);
      expect_received("single beat", PR_SHORT, 0, telegram);
    end
  endtask

  task automatic test_loop(int unsigned builds);
    int unsigned gap;
    received_t   got;
    $display("test: %0d telegrams from the transmitter", builds);
    loop = 1'b1;
    for (int n = 0; n < builds; n++) begin
      next_clock();
      build = 1'b1;
      build_type = SafetyTypeWidth'($urandom_range(NumTypes - 1));
      header = 24'($urandom);
      echo = $urandom;
      for (int w = 0; w < BodyWords; w++) body[w] = $urandom;
      built_of_type[build_type]++;
      next_clock();
      build = 1'b0;
      header = 24'($urandom);
      echo = $urandom;
      for (int w = 0; w < BodyWords; w++) body[w] = $urandom;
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
    for (int w = 0; w < 200 && (m_tvalid || expected.size() != 0); w++) next_clock();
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

  int unsigned seed;
  int unsigned builds;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("builds=%d", builds)) builds = 600;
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
    model_sent = 0;
    beat_count = 0;
    for (int unsigned kind = 0; kind < NumTypes; kind++) built_of_type[kind] = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) next_clock();

    test_framing();
    test_loop(builds);

    $display("%0d checks, %0d errors, %0d clocks, %0d telegrams sent, %0d replaced", checks,
             errors, clocks, model_sent, model_replaced);
    print_verdict();
    $finish;
  end

endmodule
