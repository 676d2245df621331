module tb_loopback;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h100B_0001;
  localparam longint unsigned WatchdogClocks = 2_000_000;
  localparam int unsigned CycleClocks = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [31:0] cycle = 32'h1234_0000;
  logic cfg_boundary = 1'b0;
  logic start = 1'b0;
  job_entry_t entry = '0;
  logic [JobIndexWidth-1:0] job = '0;
  logic [11:0] budget_left = '0;
  logic report_ready = 1'b0;
  logic [NumChan-1:0] cmd_ready = '0;
  logic [NumChan-1:0] side_valid = '0;
  frame_type_e [NumChan-1:0] side_type = {NumChan{FT_STATE}};
  logic [NumChan-1:0][31:0] side_data = '0;
  logic [NumChan-1:0] side_last = '0;
  logic [NumChan-1:0] side_ok = '0;

  logic done;
  job_result_e result;
  logic [1:0] chan;
  logic [NumChan-1:0] busy;
  job_report_t report;
  logic [NumChan-1:0] cmd_valid;
  cmd_hdr_t [NumChan-1:0] cmd_hdr;
  logic [NumChan-1:0][31:0] cmd_data;
  logic [NumChan-1:0] cmd_last;

  ery_loopback dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_i       (cycle),
      .cfg_boundary_i(cfg_boundary),
      .start_i       (start),
      .entry_i       (entry),
      .job_i         (job),
      .budget_left_i (budget_left),
      .done_o        (done),
      .result_o      (result),
      .chan_o        (chan),
      .busy_o        (busy),
      .report_o      (report),
      .report_ready_i(report_ready),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_hdr_o     (cmd_hdr),
      .cmd_data_o    (cmd_data),
      .cmd_last_o    (cmd_last),
      .side_valid_i  (side_valid),
      .side_type_i   (side_type),
      .side_data_i   (side_data),
      .side_last_i   (side_last),
      .side_ok_i     (side_ok)
  );

  int errors = 0;
  int unsigned seed_value = Seed;
  int unsigned now = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", now, msg);
  endtask

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  function automatic logic [31:0] pattern(logic [31:0] c, int i);
    int r;
    r = i % 32;
    return ((r == 0) ? c : ((c << r) | (c >> (32 - r)))) ^ 32'(i);
  endfunction

  // echo behaviours of the channel model
  typedef enum int {
    ECHO_GOOD,
    ECHO_WORD,
    ECHO_LENGTH,
    ECHO_CRC,
    ECHO_CYCLE,
    ECHO_NONE,
    ECHO_LATE,
    ECHO_STATE
  } echo_e;

  // per channel job of the bench
  bit queued[NumChan];
  logic [31:0] job_cycle[NumChan];
  int job_length[NumChan];
  int job_index[NumChan];
  echo_e behaviour[NumChan];
  bit expect_pass[NumChan];
  bit resolved[NumChan];
  // the words of every channel's frame in one list, each with its channel, because Icarus has
  // no arrays of queues
  typedef struct packed {
    logic [7:0]  chan;
    logic [31:0] word;
  } frame_word_t;
  logic [$bits(frame_word_t)-1:0] frame_words[$];

  function automatic int frame_size(int chan);
    frame_word_t entry;
    int size;
    size = 0;
    for (int i = 0; i < frame_words.size(); i++) begin
      entry = frame_words[i];
      if (entry.chan == 8'(chan)) size++;
    end
    return size;
  endfunction

  function automatic void frame_push(int chan, logic [31:0] word);
    frame_word_t entry;
    entry.chan = 8'(chan);
    entry.word = word;
    frame_words.push_back(entry);
  endfunction

  function automatic void frame_clear(int chan);
    frame_word_t entry;
    for (int i = frame_words.size() - 1; i >= 0; i--) begin
      entry = frame_words[i];
      if (entry.chan == 8'(chan)) frame_words.delete(i);
    end
  endfunction
  bit frame_done[NumChan];
  int reports_seen = 0;
  int pass_seen = 0;
  int fail_seen = 0;

  // transmitter model: random ready, frame checked beat by beat
  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      for (int c = 0; c < NumChan; c++) begin
        if (cmd_valid[c] && cmd_ready[c]) begin
          if (!queued[c] || frame_done[c]) begin
            fail($sformatf("beat on channel %0d with no frame", c));
          end else begin
            int i;
            i = frame_size(c);
            if (cmd_hdr[c].ftype != FT_LOOP_PAT || cmd_hdr[c].word1 != job_cycle[c] ||
                cmd_hdr[c].word2 != 32'(job_length[c])) begin
              fail($sformatf("header %p on channel %0d", cmd_hdr[c], c));
            end
            if (cmd_data[c] != pattern(job_cycle[c], i)) begin
              fail($sformatf("word %0d is %08x on channel %0d", i, cmd_data[c], c));
            end
            if (cmd_last[c] != (i == job_length[c] - 1)) begin
              fail($sformatf("last flag on word %0d of %0d", i, job_length[c]));
            end
            frame_push(c, cmd_data[c]);
            if (cmd_last[c]) frame_done[c] = 1'b1;
          end
        end
      end
      if (report.valid && report_ready) begin
        int c;
        c = int'(report.chan);
        reports_seen++;
        if (!queued[c] || int'(report.job) != job_index[c] ||
            report.result != (expect_pass[c] ? JR_PASS : JR_FAIL) ||
            (report.result == JR_FAIL && !resolved[c])) begin
          fail($sformatf("report %p, channel %0d expects pass %0b", report, c, expect_pass[c]));
        end
        if (report.result == JR_PASS) pass_seen++;
        else fail_seen++;
        queued[c] = 1'b0;
      end
      cmd_ready    <= 4'($urandom);
      report_ready <= ($urandom_range(2) != 0);
    end
  end

  task automatic clock(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // The echo is built from the channel's frame words with its change applied (a flipped bit in
  // word flip_index, or an extra word), because Icarus crashes on queue arguments and on the
  // size of an automatic queue.
  task automatic send_side(int c, frame_type_e ftype, logic [31:0] word1, int flip_index,
                           bit extra_word, bit good);
    logic [31:0] beats[$];
    int length;
    int total;
    int index;
    length = frame_size(c) + int'(extra_word);
    beats.push_back({ftype, 8'(c), 16'($urandom)});
    beats.push_back(word1);
    beats.push_back(32'(length));
    index = 0;
    for (int i = 0; i < frame_words.size(); i++) begin
      frame_word_t entry;
      entry = frame_words[i];
      if (entry.chan == 8'(c)) begin
        beats.push_back((index == flip_index) ? entry.word ^ 32'h0000_0100 : entry.word);
        index++;
      end
    end
    if (extra_word) beats.push_back(32'hDEAD_BEEF);
    beats.push_back($urandom);
    total = length + 4;
    for (int i = 0; i < total; i++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        side_valid[c] = 1'b0;
        clock();
      end
      side_valid[c] = 1'b1;
      side_type[c]  = ftype;
      side_data[c]  = beats[i];
      side_last[c]  = (i == total - 1);
      side_ok[c]    = side_last[c] && good;
      clock();
    end
    side_valid[c] = 1'b0;
    side_last[c]  = 1'b0;
    side_ok[c]    = 1'b0;
  endtask

  // channel model: echoes once the frame has arrived, as its behaviour says
  task automatic channel(int c, int unsigned boundary_time);
    while (!frame_done[c]) clock();
    clock($urandom_range(0, 30));
    case (behaviour[c])
      ECHO_GOOD: begin
        if ($urandom_range(1) == 0) begin
          send_side(c, FT_STATE, job_cycle[c], -1, 1'b0, 1'b1);
        end
        send_side(c, FT_LOOPBACK, job_cycle[c], -1, 1'b0, 1'b1);
        if (now <= boundary_time) expect_pass[c] = 1'b1;
      end
      ECHO_WORD: begin
        send_side(c, FT_LOOPBACK, job_cycle[c], int'($urandom_range(frame_size(c) - 1)), 1'b0,
                  1'b1);
      end
      ECHO_LENGTH: send_side(c, FT_LOOPBACK, job_cycle[c], -1, 1'b1, 1'b1);
      ECHO_CRC: send_side(c, FT_LOOPBACK, job_cycle[c], -1, 1'b0, 1'b0);
      ECHO_CYCLE: send_side(c, FT_LOOPBACK, job_cycle[c] + 1, -1, 1'b0, 1'b1);
      ECHO_LATE: begin
        while (now <= boundary_time + 2) clock();
        send_side(c, FT_LOOPBACK, job_cycle[c], -1, 1'b0, 1'b1);
      end
      ECHO_STATE: send_side(c, FT_STATE, job_cycle[c], -1, 1'b0, 1'b1);
      default: ;
    endcase
  endtask

`ifdef __ICARUS__
  // Icarus gives every forked call the channel number of the last one, so each channel model
  // runs in a process of its own
  logic [NumChan-1:0] channel_running = '0;
  int unsigned channel_boundary[NumChan];

  for (genvar g = 0; g < NumChan; g++) begin : g_channel
    always begin
      wait (channel_running[g]);
      channel(g, channel_boundary[g]);
      channel_running[g] = 1'b0;
    end
  end
`endif

  task automatic start_job(int c, int job_budget, int length, output job_result_e answer);
    entry        = job_entry_t'({$urandom, $urandom});
    entry.jtype  = JOB_LOOPBACK;
    entry.target = {6'($urandom), 2'(c)};
    entry.param  = {10'($urandom), 6'(length - 1)};
    entry.budget = 12'(job_budget);
    job          = 7'($urandom);
    budget_left  = 12'(job_budget);
    start        = 1'b1;
    clock();
    start = 1'b0;
    if (!done || chan != 2'(c)) fail("no answer one clock after the start");
    answer = result;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed_value)) begin
      seed_value = seed_value ^ Seed;
    end
    void'($urandom(seed_value));
    for (int c = 0; c < NumChan; c++) begin
      queued[c] = 1'b0;
      frame_done[c] = 1'b0;
    end
    clock(4);
    rst_n = 1'b1;
    clock(2);

    for (int round = 0; round < 60; round++) begin
      int unsigned boundary_time;
      cycle = cycle + 1;
      clock(3);
      while (report.valid) clock();
      boundary_time = now + CycleClocks;

      for (int c = 0; c < NumChan; c++) begin
        job_result_e answer;
        int budget;
        int length;
        if (busy[c]) fail($sformatf("channel %0d busy at the start of a cycle", c));
        if ($urandom_range(4) == 0) continue;
        budget = ($urandom_range(7) == 0) ? 0 : int'($urandom_range(1, 50));
        length = ($urandom_range(3) == 0) ? 64 : int'($urandom_range(1, 64));
        start_job(c, budget, length, answer);
        if (budget == 0) begin
          if (answer != JR_OVERRUN || busy[c]) fail("budget zero not an overrun");
          continue;
        end
        if (answer != JR_PASS || !busy[c]) begin
          fail($sformatf("loopback on channel %0d not queued: %s", c, answer.name()));
        end
        queued[c]     = 1'b1;
        resolved[c]   = 1'b0;
        job_cycle[c]  = cycle;
        job_length[c] = length;
        job_index[c]  = int'(job);
        behaviour[c]  = echo_e'($urandom_range(0, 7));
        if ($urandom_range(1) == 0) behaviour[c] = ECHO_GOOD;
        expect_pass[c] = 1'b0;
        frame_done[c]  = 1'b0;
        frame_clear(c);

        // a second job for a busy channel is not run
        if ($urandom_range(5) == 0) begin
          start_job(c, 10, 4, answer);
          if (answer != JR_NOT_RUN) fail("second job on a busy channel queued");
        end
      end

`ifdef __ICARUS__
      for (int c = 0; c < NumChan; c++) begin
        if (queued[c]) begin
          channel_boundary[c] = boundary_time;
          channel_running[c]  = 1'b1;
        end
      end
`else
      for (int c = 0; c < NumChan; c++) begin
        automatic int channel_index = c;
        if (queued[channel_index]) begin
          fork
            channel(channel_index, boundary_time);
          join_none
        end
      end
`endif
      while (now < boundary_time) clock();
      cfg_boundary = 1'b1;
      for (int c = 0; c < NumChan; c++) resolved[c] = queued[c];
      clock();
      cfg_boundary = 1'b0;
`ifdef __ICARUS__
      wait (channel_running == '0);
`else
      wait fork;
`endif
      for (int c = 0; c < NumChan; c++) begin
        if (queued[c] && !frame_done[c]) fail($sformatf("frame on channel %0d never sent", c));
      end
    end
    clock(50);
    for (int c = 0; c < NumChan; c++) begin
      if (queued[c] || busy[c]) fail($sformatf("channel %0d never answered", c));
    end

    $display("%0d answers: %0d pass, %0d fail", reports_seen, pass_seen, fail_seen);
    if (pass_seen < 40 || fail_seen < 40) fail("coverage short");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
