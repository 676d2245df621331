module tb_chan_tx;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h0c4a_7e11;
  localparam int unsigned ChanId = 2;
  localparam int unsigned SyncWords = HeaderWords + SyncPayloadWords + 1;
  localparam int unsigned WatchdogClocks = 400_000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int errors;
  int checks;
  int clocks;

  // unit under test
  logic tick;
  logic [31:0] cycle;
  health_out_t health;
  logic tripped;
  pair_role_e role;
  logic side;
  logic [PairEpochWidth-1:0] epoch;
  logic agreed_req;
  logic [1:0] agreed_slot;
  logic [7:0] agreed_index;
  logic agreed_gnt;
  logic agreed_rvalid;
  logic [WordWidth-1:0] agreed_rdata;
  logic [AgreedSlots-1:0] agreed_flags;
  logic [NumCmdPorts-1:0] cmd_valid;
  logic [NumCmdPorts-1:0] cmd_ready;
  cmd_hdr_t [NumCmdPorts-1:0] cmd_hdr;
  logic [NumCmdPorts-1:0][WordWidth-1:0] cmd_data;
  logic [NumCmdPorts-1:0] cmd_last;
  logic [NumCmdPorts-1:0] cmd_sent;
  logic tvalid;
  logic tready;
  logic [WordWidth-1:0] tdata;
  logic tlast;
  logic [15:0] sync_skipped;

  ery_chan_tx #(
      .ChanId(ChanId)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tick_i         (tick),
      .cycle_i        (cycle),
      .health_i       (health),
      .tripped_i      (tripped),
      .role_i         (role),
      .side_i         (side),
      .epoch_i        (epoch),
      .agreed_req_o   (agreed_req),
      .agreed_slot_o  (agreed_slot),
      .agreed_index_o (agreed_index),
      .agreed_gnt_i   (agreed_gnt),
      .agreed_rvalid_i(agreed_rvalid),
      .agreed_rdata_i (agreed_rdata),
      .agreed_valid_i (agreed_flags),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_hdr_i      (cmd_hdr),
      .cmd_data_i     (cmd_data),
      .cmd_last_i     (cmd_last),
      .cmd_bad_i      ('0),
      .cmd_sent_o     (cmd_sent),
      .m_tvalid_o     (tvalid),
      .m_tready_i     (tready),
      .m_tdata_o      (tdata),
      .m_tlast_o      (tlast),
      .sync_skipped_o (sync_skipped)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // words of the frame being received
  logic [31:0] frame[$];

  // CRC-32C, one byte at a time, low byte of each word first
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int k = 0; k < 8; k++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] frame_crc(int count);
    logic [31:0] crc;
    logic [31:0] word;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      word = frame[i];
      for (int b = 0; b < 4; b++) crc = crc_byte(crc, word[8*b+:8]);
    end
    return ~crc;
  endfunction

  // shared agreed store, granting at random
  logic [WordWidth-1:0] store_mem[AgreedSlots][AgreedWords];
  int grant_percent;
  logic grant_enable;

  assign agreed_gnt = agreed_req && grant_enable;

  always @(posedge clk) begin
    agreed_rvalid <= agreed_gnt && rst_n;
    if (agreed_gnt) agreed_rdata <= store_mem[agreed_slot][agreed_index];
  end

  always @(negedge clk) begin
    grant_enable <= rand_range(1, 100) <= grant_percent;
  end

  // link sink with its backpressure modes
  int   ready_percent;
  int   stall_percent;
  int   stall_left;
  bit   manual_ready;
  logic manual_value;
  logic sink_ready;

  assign tready = manual_ready ? manual_value : sink_ready;

  always @(negedge clk) begin
    if (stall_left > 0) begin
      stall_left--;
      sink_ready <= 1'b0;
    end else if (rand_range(1, 1000) <= stall_percent) begin
      stall_left = int'(rand_range(50, 600));
      sink_ready <= 1'b0;
    end else begin
      sink_ready <= rand_range(1, 100) <= ready_percent;
    end
  end

  // tick records, oldest first
  logic [31:0] rec_cycle[$];
  logic [WordWidth-1:0] rec_status[$];
  logic [WordWidth-1:0] rec_states[$];
  bit rec_valid[$];
  bit rec_idle[$];
  int rec_clock[$];
  int sent_ticks;
  int skipped_ticks;
  int total_skipped;
  int sync_frames;
  int cmd_frames;
  int last_sync_start;

  // Command frames of each port in production order, header words 1 and 2 first. The frames
  // and words of both ports share one list each, every entry with its port, because Icarus
  // has no arrays of queues.
  typedef struct packed {
    logic [7:0]  port;
    logic [7:0]  ftype;
    logic [31:0] len;
  } expect_frame_t;
  typedef struct packed {
    logic [7:0]  port;
    logic [31:0] word;
  } expect_word_t;
  logic [$bits(expect_frame_t)-1:0] cmd_expect_frames[$];
  logic [ $bits(expect_word_t)-1:0] cmd_expect_words [$];

  // first expected frame of a port, or -1
  function automatic int expect_frame_of(int port);
    expect_frame_t entry;
    for (int i = 0; i < cmd_expect_frames.size(); i++) begin
      entry = cmd_expect_frames[i];
      if (entry.port == 8'(port)) return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] expect_word_of(int port, int index);
    expect_word_t entry;
    int seen;
    seen = 0;
    for (int i = 0; i < cmd_expect_words.size(); i++) begin
      entry = cmd_expect_words[i];
      if (entry.port == 8'(port)) begin
        if (seen == index) return entry.word;
        seen++;
      end
    end
    return '0;
  endfunction

  function automatic void expect_words_drop(int port, int count);
    expect_word_t entry;
    int dropped;
    dropped = 0;
    for (int i = 0; i < cmd_expect_words.size() && dropped < count; i++) begin
      entry = cmd_expect_words[i];
      if (entry.port == 8'(port)) begin
        cmd_expect_words.delete(i);
        i--;
        dropped++;
      end
    end
  endfunction

  function automatic void expect_push(int port, logic [31:0] word);
    expect_word_t entry;
    entry.port = 8'(port);
    entry.word = word;
    cmd_expect_words.push_back(entry);
  endfunction
  int port_frames[NumCmdPorts];
  int alternations;
  int previous_port;

  // pairing fields the header was built with, from the clock before the first beat shows
  pair_role_e role_seen;
  logic side_seen;
  logic [PairEpochWidth-1:0] epoch_seen;
  logic [2:0] frame_pair;
  logic [PairEpochWidth-1:0] frame_epoch;
  bit pair_wander;
  int paired_frames;

  function automatic logic [31:0] with_pair(logic [31:0] word2);
    word2[26:24] = frame_pair;
    return word2;
  endfunction

  // frame monitor
  logic [31:0] header_word;
  bit in_frame;
  int frame_start;
  int idle_run;
  int expect_seq;
  logic held_valid;
  logic [WordWidth-1:0] held_data;
  logic held_last;

  function automatic void check_sync();
    int rec;
    int slot;
    logic [31:0] expected;
    rec = -1;
    for (int i = 0; i < rec_cycle.size(); i++) begin
      if (rec_cycle[i] == frame[1]) rec = i;
    end
    checks++;
    if (rec < 0) begin
      errors++;
      $error("SYNC frame for cycle %0d that was never ticked", frame[1]);
      return;
    end
    if (frame.size() != int'(SyncWords) - 1 || frame[2] != with_pair(32'(SyncPayloadWords))) begin
      errors++;
      $error("SYNC frame of %0d frame, length field %0d", frame.size(), frame[2]);
      return;
    end
    expected = rec_status[rec];
    expected[31:16] = frame_epoch;
    if (frame[3] !== expected || frame[4] !== rec_states[rec]) begin
      errors++;
      $error("SYNC %0d status %h states %h, expected %h %h", frame[1], frame[3], frame[4],
             expected, rec_states[rec]);
    end
    slot = int'(frame[1] - 32'd2) & 3;
    for (int i = 0; i < int'(AgreedWords); i++) begin
      expected = rec_valid[rec] ? store_mem[slot][i] : '0;
      checks++;
      if (frame[5+i] !== expected) begin
        errors++;
        $error("SYNC %0d agreed word %0d is %h, expected %h", frame[1], i, frame[5+i], expected);
        break;
      end
    end
    sync_frames++;
  endfunction

  // port 1 carries loopback patterns only, so the type names the port
  function automatic void check_command(input logic [NumCmdPorts-1:0] sent);
    int len;
    int port;
    int frame_index;
    expect_frame_t expected_frame;
    logic [31:0] header;
    logic [31:0] first;
    first = frame[0];
    port  = (first[31:24] == FT_LOOP_PAT) ? 1 : 0;
    checks++;
    if (sent != NumCmdPorts'(1 << port)) begin
      errors++;
      $error("command frame of port %0d ended with sent flags %b", port, sent);
    end
    checks++;
    frame_index = expect_frame_of(port);
    if (frame_index < 0) begin
      errors++;
      $error("command frame on port %0d that was never produced", port);
      return;
    end
    expected_frame = cmd_expect_frames[frame_index];
    len = int'(expected_frame.len);
    header = {expected_frame.ftype, 8'(ChanId), first[15:0]};
    if (frame.size() != len + 1 || frame[0] !== header) begin
      errors++;
      $error("command frame of %0d words, header %h, expected %0d words, header %h", frame.size(),
             frame[0], len + 1, header);
    end else begin
      for (int i = 0; i < len; i++) begin
        logic [31:0] word;
        word = (i == 1) ? with_pair(expect_word_of(port, i)) : expect_word_of(port, i);
        if (frame[1+i] !== word) begin
          errors++;
          $error("command word %0d is %h, expected %h", i + 1, frame[1+i], word);
          break;
        end
      end
    end
    expect_words_drop(port, len);
    cmd_expect_frames.delete(frame_index);
    if (previous_port >= 0 && previous_port != port) alternations++;
    previous_port = port;
    port_frames[port]++;
    cmd_frames++;
  endfunction

  function automatic int commands_left();
    return cmd_expect_frames.size();
  endfunction

  always @(posedge clk) begin
    clocks++;
    if (!rst_n) begin
      frame.delete();
      in_frame   = 0;
      held_valid = 0;
      idle_run   = 0;
    end else begin
      // a source holds its beat until it is taken
      checks++;
      if (held_valid && (!tvalid || tdata !== held_data || tlast !== held_last)) begin
        errors++;
        $error("beat changed before it was taken");
      end
      checks++;
      if (cmd_sent != '0 && !(tvalid && tready && tlast)) begin
        errors++;
        $error("command sent flag %b outside a last beat", cmd_sent);
      end
      held_valid = tvalid && !tready;
      held_data  = tdata;
      held_last  = tlast;

      if (!tvalid && !in_frame) idle_run++;
      else idle_run = 0;
      if (idle_run >= 3 && rec_idle.size() != 0) rec_idle[rec_idle.size()-1] = 1;

      // first beat of a frame, on the clock it first shows
      if (tvalid && !in_frame && frame.size() == 0 && frame_start < 0) begin
        frame_start = clocks;
        frame_pair  = {side_seen && role_seen != ROLE_ALONE, role_seen};
        frame_epoch = epoch_seen;
        if (frame_pair != '0 || frame_epoch != '0) paired_frames++;
        if (tdata[31:24] == FT_SYNC) begin
          last_sync_start = clocks;
        end else if (rec_clock.size() != 0 && rec_clock[rec_clock.size()-1] <= clocks - 3 &&
                     rec_clock[rec_clock.size()-1] > last_sync_start) begin
          errors++;
          $error("command frame started ahead of a waiting SYNC frame");
        end
      end

      if (tvalid && tready) begin
        if (!in_frame) header_word = tdata;
        frame.push_back(tdata);
        in_frame = 1;
        if (tlast) begin
          checks++;
          if (frame[frame.size()-1] !== frame_crc(frame.size() - 1)) begin
            errors++;
            $error("frame CRC %h, expected %h", frame[frame.size()-1], frame_crc(frame.size() - 1));
          end
          if (header_word[23:16] != 8'(ChanId) || header_word[15:0] != 16'(expect_seq)) begin
            errors++;
            $error("header %h, expected id %0d sequence %0d", header_word, ChanId, expect_seq);
          end
          expect_seq = (expect_seq + 1) % 65536;
          void'(frame.pop_back());
          if (header_word[31:24] == FT_SYNC) begin
            checks++;
            if (cmd_sent != '0) begin
              errors++;
              $error("command sent flag at the end of a SYNC frame");
            end
            // every older tick still on record was replaced
            while (rec_cycle.size() != 0 && rec_cycle[0] != frame[1]) begin
              if (rec_idle[0]) begin
                errors++;
                $error("SYNC %0d replaced although the link was idle", rec_cycle[0]);
              end
              skipped_ticks++;
              total_skipped++;
              void'(rec_cycle.pop_front());
              void'(rec_status.pop_front());
              void'(rec_states.pop_front());
              void'(rec_valid.pop_front());
              void'(rec_idle.pop_front());
              void'(rec_clock.pop_front());
            end
            check_sync();
            if (rec_cycle.size() != 0) begin
              sent_ticks++;
              void'(rec_cycle.pop_front());
              void'(rec_status.pop_front());
              void'(rec_states.pop_front());
              void'(rec_valid.pop_front());
              void'(rec_idle.pop_front());
              void'(rec_clock.pop_front());
            end
          end else begin
            check_command(cmd_sent);
          end
          frame.delete();
          in_frame = 0;
          frame_start = -1;
        end
      end
      role_seen  = role;
      side_seen  = side;
      epoch_seen = epoch;
    end
  end

  // tick with a fresh cycle number and fresh status
  task automatic do_tick(input bit wait_clock = 1'b1);
    logic [WordWidth-1:0] status;
    logic [WordWidth-1:0] states;
    chan_state_e [NumChan-1:0] channel_state;
    int slot;
    if (wait_clock) @(negedge clk);
    #1;
    idle_run = 0;
    cycle = cycle + 32'd1;
    tick = 1'b1;
    slot = int'(cycle - 32'd2) & 3;
    status = '0;
    status[2:0] = health.mode;
    status[3] = tripped;
    status[4] = health.voting == '0;
    status[8] = agreed_flags[slot];
    states = '0;
    channel_state = health.state;
    for (int c = 0; c < int'(NumChan); c++) states[4*c+:3] = channel_state[c];
    rec_cycle.push_back(cycle);
    rec_status.push_back(status);
    rec_states.push_back(states);
    rec_valid.push_back(agreed_flags[slot]);
    rec_idle.push_back(0);
    rec_clock.push_back(clocks + 1);
    @(negedge clk);
    tick = 1'b0;
  endtask

  // status inputs wander between ticks
  always @(negedge clk) begin
    chan_state_e [NumChan-1:0] channel_state;
    if (rand_range(1, 100) <= 5) begin
      health.mode   = sys_mode_e'(rand_range(0, 4));
      health.voting = 4'($urandom);
      for (int c = 0; c < int'(NumChan); c++) channel_state[c] = chan_state_e'(rand_range(1, 5));
      health.state = channel_state;
      tripped = 1'($urandom);
      agreed_flags = 4'($urandom);
    end
    if (pair_wander && rand_range(1, 100) <= 3) begin
      role  = pair_role_e'(rand_range(0, 2));
      side  = 1'($urandom);
      epoch = PairEpochWidth'($urandom);
    end
  end

  // command producers, one per port
  logic [NumCmdPorts-1:0] cmd_ready_seen;
  // the beats still to offer on both ports, each with its port
  typedef struct packed {
    logic [7:0]  port;
    logic        last;
    cmd_hdr_t    hdr;
    logic [31:0] word;
  } produce_beat_t;
  logic [$bits(produce_beat_t)-1:0] produce_beats[$];

  // first beat still to offer on a port, or -1
  function automatic int produce_beat_of(int port);
    produce_beat_t beat;
    for (int i = 0; i < produce_beats.size(); i++) begin
      beat = produce_beats[i];
      if (beat.port == 8'(port)) return i;
    end
    return -1;
  endfunction
  int produce_gap;

  task automatic queue_command(input int port);
    int len;
    frame_type_e ftype;
    cmd_hdr_t hdr;
    logic [31:0] word;
    expect_frame_t frame;
    produce_beat_t beat;
    if (port == 1) begin
      ftype = FT_LOOP_PAT;
    end else begin
      case (rand_range(
          0, 3
      ))
        0: ftype = FT_CREDIT;
        1: ftype = FT_STATE_FWD;
        2: ftype = FT_COMMIT;
        default: ftype = FT_START;
      endcase
    end
    len = int'(rand_range(1, 12));
    hdr = '0;
    hdr.ftype = ftype;
    hdr.word1 = $urandom;
    hdr.word2.length = 16'(len);
    hdr.word2.chunk_index = 8'($urandom);
    hdr.word2.last_chunk = 1'($urandom);
    frame.port = 8'(port);
    frame.ftype = ftype;
    frame.len = 32'(len + 2);
    cmd_expect_frames.push_back(frame);
    expect_push(port, hdr.word1);
    expect_push(port, hdr.word2);
    for (int i = 0; i < len; i++) begin
      word = $urandom;
      expect_push(port, word);
      beat.port = 8'(port);
      beat.last = (i == len - 1);
      beat.hdr  = hdr;
      beat.word = word;
      produce_beats.push_back(beat);
    end
  endtask

  // the header stays put from the first offered beat to the last taken one
  for (genvar p = 0; p < NumCmdPorts; p++) begin : g_producer
    always @(negedge clk) begin
      produce_beat_t beat;
      int index;
      if (!rst_n) begin
        cmd_valid[p] <= 1'b0;
      end else begin
        index = produce_beat_of(p);
        if (cmd_valid[p] && cmd_ready_seen[p] && index >= 0) begin
          produce_beats.delete(index);
          index = produce_beat_of(p);
        end
        if (index >= 0 && (cmd_valid[p] && !cmd_ready_seen[p] || rand_range(
                1, 100
            ) > produce_gap)) begin
          beat = produce_beats[index];
          cmd_valid[p] <= 1'b1;
          cmd_data[p]  <= beat.word;
          cmd_last[p]  <= beat.last;
          cmd_hdr[p]   <= beat.hdr;
        end else begin
          cmd_valid[p] <= 1'b0;
          if (index >= 0) begin
            beat = produce_beats[index];
            cmd_hdr[p] <= beat.hdr;
          end
        end
      end
    end
  end

  always @(posedge clk) cmd_ready_seen <= cmd_ready;

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((rec_cycle.size() != 0 || commands_left() != 0 || in_frame || tvalid) &&
           waited < limit) begin
      @(negedge clk);
      waited++;
    end
    expect_true(waited < limit, "link did not drain");
    repeat (4) @(negedge clk);
  endtask

  task automatic fill_store();
    for (int s = 0; s < int'(AgreedSlots); s++) begin
      for (int i = 0; i < int'(AgreedWords); i++) store_mem[s][i] = $urandom;
    end
  endtask

  // back-to-back SYNC words with a free link and a free store
  task automatic test_throughput(input bit valid);
    int first;
    int beats;
    ready_percent = 100;
    stall_percent = 0;
    stall_left = 0;
    grant_percent = 100;
    repeat (2) @(negedge clk);
    agreed_flags = valid ? '1 : '0;
    do_tick();
    first = -1;
    beats = 0;
    while (beats < int'(SyncWords)) begin
      @(posedge clk);
      if (tvalid) begin
        if (first < 0) first = clocks;
        beats++;
      end else if (first >= 0) begin
        break;
      end
    end
    expect_true(beats == int'(SyncWords) && tlast, $sformatf("SYNC took gaps, %0d beats", beats));
    drain(1000);
  endtask

  // a tick on the clock at which the waiting SYNC frame starts replaces nothing
  task automatic test_tick_at_start();
    int previous;
    previous = skipped_ticks;
    grant_percent = 100;
    manual_value = 1'b1;
    manual_ready = 1;
    queue_command(0);
    do begin
      @(negedge clk);
    end while (!(tvalid && tlast));
    manual_value = 1'b0;
    do_tick();
    repeat (5) @(negedge clk);
    manual_value = 1'b1;
    do_tick(1'b0);
    @(negedge clk);
    manual_ready = 0;
    drain(2000);
    expect_true(skipped_ticks == previous && int'(sync_skipped) == skipped_ticks,
                "tick at the start of a waiting SYNC counted as replaced");
  endtask

  task automatic reset_state();
    rec_cycle.delete();
    rec_status.delete();
    rec_states.delete();
    rec_valid.delete();
    rec_idle.delete();
    rec_clock.delete();
    cmd_expect_frames.delete();
    cmd_expect_words.delete();
    produce_beats.delete();
    previous_port = -1;
    expect_seq = 0;
    skipped_ticks = 0;
    last_sync_start = -1;
    frame_start = -1;
  endtask

  initial begin : watchdog
    forever begin
      @(posedge clk);
      if (clocks > int'(WatchdogClocks)) begin
        $error("watchdog expired after %0d clocks", clocks);
        $fatal(1, "TEST FAILED");
      end
    end
  end

  initial begin
    logic [31:0] crc;
    string text;

    seed = Seed;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    clocks = 0;
    sent_ticks = 0;
    sync_frames = 0;
    cmd_frames = 0;
    total_skipped = 0;
    tick = 1'b0;
    cycle = '0;
    health = '0;
    tripped = 1'b1;
    role = ROLE_ALONE;
    side = 1'b0;
    epoch = '0;
    pair_wander = 1'b0;
    paired_frames = 0;
    agreed_flags = '0;
    cmd_valid = '0;
    cmd_hdr = '0;
    cmd_data = '0;
    cmd_last = '0;
    alternations = 0;
    for (int p = 0; p < int'(NumCmdPorts); p++) port_frames[p] = 0;
    produce_gap = 20;
    ready_percent = 100;
    stall_percent = 0;
    stall_left = 0;
    manual_ready = 0;
    grant_percent = 100;
    reset_state();
    fill_store();

    // check value of the CRC itself
    text = "123456789";
    crc  = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++) crc = crc_byte(crc, text[i]);
    expect_true(~crc == 32'hE306_9283, "CRC-32C check value");

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a tick in the first clock after reset
    do_tick();
    drain(2000);
    expect_true(sent_ticks == 1, "first SYNC after reset not sent");

    test_throughput(1'b1);
    test_throughput(1'b0);

    // ticks far apart under light backpressure, nothing is replaced
    ready_percent = 70;
    grant_percent = 50;
    for (int i = 0; i < 10; i++) begin
      do_tick();
      repeat (rand_range(700, 1200)) @(negedge clk);
    end
    drain(5000);
    expect_true(skipped_ticks == 0 && sync_skipped == 16'd0, "SYNC replaced under light load");

    // ticks close together under stalls, older SYNC frames are replaced
    ready_percent = 60;
    stall_percent = 3;
    grant_percent = 50;
    for (int i = 0; i < 60; i++) begin
      do_tick();
      repeat (rand_range(20, 800)) @(negedge clk);
    end
    stall_percent = 0;
    drain(20000);
    expect_true(skipped_ticks > 5, "no SYNC was replaced");
    expect_true(int'(sync_skipped) == skipped_ticks, $sformatf(
                "skip count %0d, expected %0d", sync_skipped, skipped_ticks));

    // command frames between SYNC frames
    ready_percent = 60;
    grant_percent = 60;
    for (int i = 0; i < 40; i++) begin
      queue_command(int'(rand_range(0, 1)));
      if (rand_range(1, 100) <= 40) do_tick();
      repeat (rand_range(5, 150)) @(negedge clk);
    end
    drain(20000);
    expect_true(int'(sync_skipped) == skipped_ticks, "skip count after commands");

    // both ports busy at once take turns frame by frame
    begin
      int first_changes;
      first_changes = alternations;
      previous_port = -1;
      for (int i = 0; i < 10; i++) begin
        queue_command(0);
        queue_command(1);
      end
      drain(20000);
      expect_true(alternations - first_changes >= 15, $sformatf(
                  "ports did not take turns, %0d changes in 20 frames", alternations - first_changes
                  ));
    end
    test_tick_at_start();
    expect_true(paired_frames == 0, "pairing fields set while pairing is off");

    // pairing fields that change between and during frames, each frame keeps those of its header
    pair_wander   = 1'b1;
    ready_percent = 60;
    grant_percent = 60;
    for (int i = 0; i < 40; i++) begin
      if (rand_range(1, 100) <= 60) queue_command(int'(rand_range(0, 1)));
      if (rand_range(1, 100) <= 50) do_tick();
      repeat (rand_range(5, 300)) @(negedge clk);
    end
    drain(20000);
    pair_wander = 1'b0;
    expect_true(paired_frames > 20, $sformatf("%0d frames with pairing fields", paired_frames));

    // a standby on side B with the largest epoch, then alone with the side still set
    @(negedge clk);
    role  = ROLE_STANDBY;
    side  = 1'b1;
    epoch = '1;
    do_tick();
    queue_command(0);
    drain(5000);
    role  = ROLE_ALONE;
    epoch = '0;
    do_tick();
    queue_command(1);
    drain(5000);
    side = 1'b0;

    // reset in the middle of a SYNC frame
    ready_percent = 50;
    do_tick();
    repeat (60) @(negedge clk);
    expect_true(in_frame, "no frame in flight before reset");
    rst_n = 1'b0;
    @(negedge clk);
    expect_true(!tvalid && sync_skipped == '0 && !agreed_req, "outputs not reset");
    reset_state();
    @(negedge clk);
    rst_n = 1'b1;
    do_tick(1'b0);
    queue_command(0);
    queue_command(1);
    do_tick();
    drain(5000);

    $display("checks %0d, errors %0d, SYNC frames %0d, replaced %0d, command frames %0d + %0d",
             checks, errors, sync_frames, total_skipped, port_frames[0], port_frames[1]);
    if (errors == 0 && sync_frames > 25 && total_skipped > 5 && port_frames[0] > 20 &&
        port_frames[1] > 20) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
