module pair_seq_run
  import ery_pkg::*;
#(
    parameter int unsigned Period = 4000,
    parameter int unsigned WinOpen = 100,
    parameter int unsigned WinClose = 1300,
    parameter int unsigned Slew = 256,
    parameter int unsigned Lock = 16,
    parameter int unsigned Cycles = 40,
    parameter int unsigned LockedAfter = 10,
    // primary ticks after LockedAfter at which the link holds back two decision telegrams, or 0
    parameter int unsigned HoldAfter = 0
) (
    output bit done_o,
    output int errors_o,
    output int checks_o
);

  localparam int unsigned WdogUs = (3 * Period + 4096) / 64 + 1;
  localparam int unsigned PassClocks = 12;
  localparam int unsigned ReadbackAfterVote = 200;
  localparam logic [7:0] DecisionCode = PairTypeCodes[7:0];

  // The first held telegram reaches the standby HoldEnd clocks before its tick is due, too late
  // to move that tick, and the second one HoldExtra clocks after a tick error of a whole slew.
  localparam int unsigned HoldEnd = 40;
  localparam int unsigned HoldExtra = 100;
  // The tick that ends the interval lengthened by the second one is late by a whole slew and the
  // drift of the held cycles, so the one after it is still off by that drift.
  localparam int unsigned RecoverTicks = 3;

  // hub B runs 100 ppm slower than hub A and leaves reset earlier
  localparam longint unsigned ClockA = 10_000;
  localparam longint unsigned ClockB = 10_001;
  localparam longint unsigned LeadB = 700 * ClockA;

  // the link takes LinkDelay on top of the receiving clock, which PAIR_LATENCY takes off
  localparam longint unsigned LinkDelay = 3 * ClockA;
  localparam int unsigned Latency = 4;

  // The standby counts its own clocks, 100 ppm slower, from its tick to the telegram, so its
  // tick error can fall short of the offset by one clock in 10,000 of that span.
  localparam longint FirstTolerance = 1 + (longint'(WinClose) + 1000) / 5000;

  logic [1:0] clk;
  logic [1:0] rst_n;

  initial begin
    clk = '0;
    forever begin
      #(ClockA / 2) clk[0] = !clk[0];
    end
  end

  initial begin
    forever begin
      #(ClockB / 2) clk[1] = 1'b1;
      #(ClockB - ClockB / 2) clk[1] = 1'b0;
    end
  end

  `include "tb_checks.svh"

  assign errors_o = errors;
  assign checks_o = checks;

  always @(posedge clk[0]) clocks <= clocks + 1;

  pair_cfg_t cfg;
  bit        trace;

  initial trace = $test$plusargs("trace");


  // pair link streams
  logic [1:0]       m_tvalid;
  logic [1:0][31:0] m_tdata;
  logic [1:0]       m_tlast;
  logic [1:0]       s_tvalid;
  logic [1:0]       s_tready;
  logic [1:0][31:0] s_tdata;
  logic [1:0]       s_tlast;

  // hub signals
  pair_role_e [1:0]                   role;
  logic [1:0]                         tick;
  logic [1:0][31:0]                   cycle;
  logic [1:0]                         adjust_valid;
  logic signed [1:0][PairAdjustWidth-1:0] adjust;
  logic [1:0]                         load_valid;
  logic [1:0][31:0]                   load_cycle;

  // telegrams held back on the link into the standby: 1 and 2 for the first and second, 3 after
  int unsigned hold_stage = 0;
  int unsigned hold_hub;
  int unsigned recover_tick;

  // intervals with a carried remainder and a correction, and the largest pulse
  int unsigned carried_corrected = 0;
  longint signed largest_pulse = 0;

  always @(role[0] or role[1]) if (trace) $display("[%0d] roles %0d %0d", clocks, role[0], role[1]);

  // ticks of both hubs in time

  longint unsigned tick_time[2];
  logic [31:0]     tick_cycle[2];
  int unsigned     ticks[2];
  int unsigned     settled_ticks = 0;
  int unsigned     followed = 0;
  int unsigned     skipped = 0;
  longint signed   worst = 0;
  bit              first_seen = 1'b0;
  bit              first_ok = 1'b0;
  int unsigned     primary_pulses = 0;
  int unsigned     standby_pulses = 0;
  bit              paired;

  assign paired = role[0] == ROLE_PRIMARY && role[1] == ROLE_STANDBY ||
      role[1] == ROLE_PRIMARY && role[0] == ROLE_STANDBY;

  for (genvar h = 0; h < 2; h++) begin : g_hub
    logic        us_tick;
    logic [31:0] since;
    logic        eval_start;
    logic [31:0] eval_cycle;
    logic        sweep_start;
    pass_e       sweep_pass;
    logic        decide;
    logic        vote_ready;
    logic        vote_wait;
    logic        vote_go;
    logic        vote_start;
    logic        boundary;
    logic        readback;
    logic [31:0] readback_cycle;
    logic        pass_done;
    logic        decide_done;
    logic        vote_done;
    int unsigned pass_count;
    int unsigned decide_count;
    int unsigned vote_count;
    int unsigned readback_count;
    health_result_t health;
    logic [NumAnalog-1:0] analog;

    // pass and decision responders
    always @(posedge clk[h] or negedge rst_n[h]) begin
      if (!rst_n[h]) begin
        pass_count     <= 0;
        decide_count   <= 0;
        vote_count     <= 0;
        readback_count <= 0;
        pass_done      <= 1'b0;
        decide_done    <= 1'b0;
        vote_done      <= 1'b0;
        readback       <= 1'b0;
        readback_cycle <= '0;
      end else begin
        pass_done   <= 1'b0;
        decide_done <= 1'b0;
        vote_done   <= 1'b0;
        readback    <= 1'b0;
        if (sweep_start && sweep_pass != PASS_VOTE) pass_count <= PassClocks;
        if (pass_count > 1) pass_count <= pass_count - 1;
        if (pass_count == 1) begin
          pass_done  <= 1'b1;
          pass_count <= 0;
        end
        if (decide) decide_count <= PassClocks;
        if (decide_count > 1) decide_count <= decide_count - 1;
        if (decide_count == 1) begin
          decide_done  <= 1'b1;
          decide_count <= 0;
        end
        if (vote_start) vote_count <= PassClocks;
        if (vote_count > 1) vote_count <= vote_count - 1;
        if (vote_count == 1) begin
          vote_done      <= 1'b1;
          vote_count     <= 0;
          readback_count <= ReadbackAfterVote;
          readback_cycle <= eval_cycle;
        end
        if (readback_count > 1) readback_count <= readback_count - 1;
        if (readback_count == 1) begin
          readback       <= 1'b1;
          readback_count <= 0;
        end
      end
    end

    assign vote_start = sweep_start && sweep_pass == PASS_VOTE;

    always_comb begin
      health = '0;
      health.health.voting = 4'hF;
      health.health.mode = MODE_2OO4;
      health.remaining = eval_cycle;
      analog = {8{eval_cycle}};
    end

    ery_cycle_seq u_seq (
        .clk_i              (clk[h]),
        .rst_ni             (rst_n[h]),
        .period_i           (Period),
        .win_open_i         (WinOpen),
        .win_close_i        (WinClose),
        .rx_done_i          ('0),
        .expected_i         ('0),
        .tick_adjust_valid_i(adjust_valid[h]),
        .tick_adjust_i      (adjust[h]),
        .cycle_load_valid_i (load_valid[h]),
        .cycle_load_i       (load_cycle[h]),
        .tick_o             (tick[h]),
        .cycle_o            (cycle[h]),
        .since_tick_o       (since),
        .win_active_o       (),
        .win_close_o        (),
        .win_bank_o         (),
        .eval_start_o       (eval_start),
        .eval_cycle_o       (eval_cycle),
        .eval_bank_o        (),
        .eval_busy_o        (),
        .sweep_start_o      (sweep_start),
        .sweep_pass_o       (sweep_pass),
        .compare_done_i     (pass_done),
        .xcheck_done_i      (pass_done),
        .analog_done_i      (pass_done),
        .decide_o           (decide),
        .decide_done_i      (decide_done),
        .vote_done_i        (vote_done),
        .vote_wait_i        (vote_wait),
        .vote_go_i          (vote_go),
        .vote_ready_o       (vote_ready),
        .cfg_boundary_o     (boundary),
        .idle_o             (),
        .idle_left_o        (),
        .out_frame_start_i  (1'b0),
        .eval_latency_o     (),
        .eval_latency_max_o (),
        .us_tick_o          (us_tick),
        .sec_tick_o         (),
        .usec_o             (),
        .sec_o              ()
    );

    ery_pair_ctrl u_pair (
        .clk_i               (clk[h]),
        .rst_ni              (rst_n[h]),
        .s_tvalid_i          (s_tvalid[h]),
        .s_tready_o          (s_tready[h]),
        .s_tdata_i           (s_tdata[h]),
        .s_tlast_i           (s_tlast[h]),
        .m_tvalid_o          (m_tvalid[h]),
        .m_tready_i          (1'b1),
        .m_tdata_o           (m_tdata[h]),
        .m_tlast_o           (m_tlast[h]),
        .side_i              (1'(h)),
        .cfg_i               (cfg),
        .period_i            (Period),
        .cfg_boundary_i      (boundary),
        .us_tick_i           (us_tick),
        .tick_i              (tick[h]),
        .cycle_i             (cycle[h]),
        .since_tick_i        (since),
        .eval_start_i        (eval_start),
        .eval_cycle_i        (eval_cycle),
        .vote_ready_i        (vote_ready),
        .vote_start_i        (vote_start),
        .vote_wait_o         (vote_wait),
        .vote_go_o           (vote_go),
        .tick_adjust_valid_o (adjust_valid[h]),
        .tick_adjust_o       (adjust[h]),
        .cycle_load_valid_o  (load_valid[h]),
        .cycle_load_o        (load_cycle[h]),
        .health_i            (health),
        .health_load_o       (),
        .health_load_result_o(),
        .analog_trip_i       (analog),
        .analog_group_trip_i ('0),
        .analog_load_o       (),
        .analog_trip_o       (),
        .primary_valid_o     (),
        .primary_group_trip_o(),
        .primary_applied_o   (),
        .primary_pulse_o     (),
        .peer_mirror_i       ('0),
        .peer_applied_i      ('1),
        .peer_mirror_load_o  (),
        .peer_mirror_o       (),
        .payload_crc_i       (eval_cycle ^ 32'h5EED),
        .pulse_i             ('0),
        .readback_good_i     (readback),
        .readback_cycle_i    (readback_cycle),
        .readback_checked_i  (1'b0),
        .readback_fault_i    (1'b0),
        .tripped_i           (1'b0),
        .trip_new_i          (1'b0),
        .trip_latched_i      ('0),
        .crc_active_i        ({32'h3, 32'h2, 32'h1}),
        .crc_pending_i       ('0),
        .matched_i           ('0),
        .swap_allow_o        (),
        .swap_reject_o       (),
        .skip_pulse_i        (1'b0),
        .skip_loopback_i     (1'b0),
        .role_o              (role[h]),
        .epoch_o             (),
        .side_o              (),
        .out_role_o          (),
        .standby_o           (),
        .leave_primary_o     (),
        .isolate_resync_o    (),
        .trip_primary_o      (),
        .trip_pair_o         (),
        .win_req_i           ('0),
        .win_rsp_o           (),
        .event_valid_o       (),
        .event_o             (),
        .irq_o               ()
    );

    // link into this hub: beats of the other hub, each shown LinkDelay after it was sent
    logic [31:0]     link_data[$];
    bit              link_last[$];
    bit              link_first[$];
    longint unsigned link_time[$];
    bit              sent_last = 1'b1;

    always @(posedge clk[1-h]) begin
      if (m_tvalid[1-h]) begin
        link_data.push_back(m_tdata[1-h]);
        link_last.push_back(m_tlast[1-h]);
        link_first.push_back(sent_last);
        link_time.push_back($time + LinkDelay);
        sent_last = m_tlast[1-h];
      end
    end

    // Icarus 13 takes no part select of a queue entry
    function automatic bit head_is_decision();
      logic [31:0] word;
      word = link_data[0];
      return link_first[0] && word[31:24] == DecisionCode;
    endfunction

    // A held decision telegram waits whole at the head of the link, and word 4 gives the
    // primary's clocks from its tick to the first beat.
    function automatic bit held();
      if (hold_stage == 0 || hold_stage == 3 || hold_hub != h) return 1'b0;
      if (!head_is_decision()) return 1'b0;
      if (hold_stage == 1) return since < Period - HoldEnd;
      if (link_data.size() <= 4) return 1'b1;
      return since < link_data[4] + Latency + Slew + HoldExtra;
    endfunction

    always @(posedge clk[h] or negedge rst_n[h]) begin
      if (!rst_n[h]) begin
        s_tvalid[h] <= 1'b0;
        s_tdata[h]  <= '0;
        s_tlast[h]  <= 1'b0;
      end else begin
        if (s_tvalid[h] && s_tready[h]) begin
          if (head_is_decision() && hold_hub == h && (hold_stage == 1 || hold_stage == 2)) begin
            $display("[%0d] hub %0d takes held decision telegram %0d at %0d", clocks, h,
                     hold_stage, since);
            hold_stage++;
            if (hold_stage == 3) recover_tick = ticks[h] + RecoverTicks;
          end
          void'(link_data.pop_front());
          void'(link_last.pop_front());
          void'(link_first.pop_front());
          void'(link_time.pop_front());
        end
        if (link_time.size() > 0 && link_time[0] <= $time && !held()) begin
          s_tvalid[h] <= 1'b1;
          s_tdata[h]  <= link_data[0];
          s_tlast[h]  <= link_last[0];
        end else begin
          s_tvalid[h] <= 1'b0;
        end
      end
    end

    // The interval model takes the correction c of the first decision telegram after each tick
    // from its first beat and word 4, and the remainder that a late tick carries. The pulses of
    // an interval must add up to exactly its c, and the tick must come PERIOD + c clocks after
    // the one before, or on the second clock after a pulse that came later.
    longint unsigned own_clocks;
    longint unsigned tick_clock;
    bit              have_tick;
    bit              active;
    bit              corrected;
    bit              pending;
    bit              carried;
    longint signed   target;
    longint signed   interval_sum;
    longint signed   interval_end;
    longint signed   latest_c;
    int unsigned     rx_word;
    longint signed   rx_since;
    logic [31:0]     rx_header;
    logic [31:0]     rx_primary_since;
    int unsigned     intervals;

    function automatic longint signed correction(longint signed s, longint signed p);
      longint signed e;
      e = s - p - longint'(Latency);
      if (e >= longint'(Period) / 2) begin
        e = e - longint'(Period);
      end else if (e < -(longint'(Period) / 2)) begin
        e = e + longint'(Period);
      end
      if (e > longint'(Slew)) return longint'(Slew);
      if (e < -longint'(Slew)) return -longint'(Slew);
      return e;
    endfunction

    always @(posedge clk[h]) begin
      longint signed length;
      if (!rst_n[h]) begin
        own_clocks = 0;
        have_tick  = 1'b0;
        active     = 1'b0;
        corrected  = 1'b0;
        pending    = 1'b0;
        carried    = 1'b0;
        target     = 0;
        interval_sum = 0;
        interval_end = longint'(Period);
        latest_c   = 0;
        rx_word    = 0;
        intervals  = 0;
      end else begin
        own_clocks++;
        if (role[h] != ROLE_STANDBY) active = 1'b0;

        // end of an interval
        if (tick[h]) begin
          length = longint'(own_clocks - tick_clock);
          if (active && have_tick) begin
            intervals++;
            checks += 2;
            if (interval_sum != target) begin
              fail($sformatf("hub %0d corrects its interval by %0d, want %0d", h, interval_sum,
                             target));
            end
            if (length != interval_end) begin
              fail($sformatf("hub %0d ticks %0d clocks after its tick before, want %0d", h,
                             length, interval_end));
            end
            if (carried && corrected) carried_corrected++;
          end
          carried = 1'b0;
          if (pending && length > longint'(Period) + target) begin
            target  = longint'(Period) + target - length;
            target  = target < -longint'(Slew) ? -longint'(Slew) : target;
            carried = 1'b1;
          end else begin
            target  = 0;
            pending = 1'b0;
          end
          corrected    = 1'b0;
          interval_sum = 0;
          interval_end = longint'(Period);
          tick_clock   = own_clocks;
          have_tick    = 1'b1;
        end

        // pulses, each moving the tick by its value but to no earlier than the second clock
        if (adjust_valid[h]) begin
          if (trace) $display("[%0d] hub %0d correction %0d at %0d", clocks, h, $signed(adjust[h]), since);
          if (!active && role[h] == ROLE_STANDBY && paired) begin
            active    = 1'b1;
            corrected = 1'b1;
            pending   = 1'b1;
            target    = latest_c;
          end
          interval_sum = interval_sum + longint'($signed(adjust[h]));
          interval_end = interval_end + longint'($signed(adjust[h]));
          if (interval_end < longint'(since) + 2) interval_end = longint'(since) + 2;
          if (longint'($signed(adjust[h])) > largest_pulse) begin
            largest_pulse = longint'($signed(adjust[h]));
          end
          if (-longint'($signed(adjust[h])) > largest_pulse) begin
            largest_pulse = -longint'($signed(adjust[h]));
          end
          checks++;
          if (interval_sum > longint'(Slew) || interval_sum < -longint'(Slew)) begin
            fail($sformatf("hub %0d corrects its interval by %0d, beyond the slew", h,
                           interval_sum));
          end
        end

        // decision telegrams taken, the outcome on the clock after the last beat
        if (s_tvalid[h] && s_tready[h]) begin
          if (rx_word == 0) begin
            rx_since  = longint'(since);
            rx_header = s_tdata[h];
          end
          if (rx_word == 4) rx_primary_since = s_tdata[h];
          rx_word++;
          if (s_tlast[h]) begin
            if (rx_header[31:24] == DecisionCode && rx_word == PairDecisionWords) begin
              latest_c = correction(rx_since, longint'(rx_primary_since));
              if (active && !corrected) begin
                if (carried) begin
                  $display("[%0d] hub %0d carried %0d into its interval, then corrects it by %0d",
                           clocks, h, target, latest_c);
                end
                target    = latest_c;
                corrected = 1'b1;
                pending   = 1'b1;
              end
            end
            rx_word = 0;
          end
        end
      end
    end
  end

  // the link needs the receiving side's ready, which the units give high outside reset
  always @(posedge clk[0]) begin
    if (rst_n[0] && s_tvalid[0] && !s_tready[0]) fail("hub A not ready for a beat");
  end

  always @(posedge clk[1]) begin
    if (rst_n[1] && s_tvalid[1] && !s_tready[1]) fail("hub B not ready for a beat");
  end

  always @(role[0] or role[1]) settled_ticks = 0;

  function automatic longint signed offset_clocks(longint signed picoseconds);
    return picoseconds >= 0 ? (picoseconds + ClockA / 2) / ClockA :
        -((-picoseconds + ClockA / 2) / ClockA);
  endfunction

  function automatic longint signed magnitude(longint signed value);
    return value < 0 ? -value : value;
  endfunction

  for (genvar h = 0; h < 2; h++) begin : g_follow
    // A standby's tick is held against the nearer of the primary's latest tick and the one due
    // after it. A positive offset means that the standby ticked late.
    always @(posedge clk[h]) begin
      longint signed since_primary;
      longint signed until_primary;
      longint signed offset;
      logic [31:0]   want_cycle;
      if (rst_n[h] && tick[h]) begin
        tick_time[h]  = $time;
        tick_cycle[h] = cycle[h];
        ticks[h]++;
        if (paired && role[h] == ROLE_PRIMARY) settled_ticks++;
        if (paired && role[h] == ROLE_PRIMARY && HoldAfter != 0 && hold_stage == 0 &&
            settled_ticks == LockedAfter + HoldAfter) begin
          hold_stage = 1;
          hold_hub   = 1 - h;
        end
        if (paired && role[h] == ROLE_STANDBY && ticks[1-h] != 0) begin
          since_primary = longint'($time) - longint'(tick_time[1-h]);
          until_primary = since_primary - longint'(Period) * longint'(ClockA);
          offset = since_primary <= -until_primary ? since_primary : until_primary;
          want_cycle = since_primary <= -until_primary ? tick_cycle[1-h] : tick_cycle[1-h] + 1;
          if (settled_ticks > LockedAfter && (hold_stage == 1 || hold_stage == 2 ||
                                              hold_stage == 3 && ticks[h] < recover_tick)) begin
            skipped++;
          end else if (settled_ticks > LockedAfter) begin
            followed++;
            if (magnitude(offset_clocks(offset)) > worst) worst = magnitude(offset_clocks(offset));
            checks++;
            if (magnitude(offset_clocks(offset)) > longint'(Lock)) begin
              fail($sformatf("hub %0d ticks %0d clocks off the primary", h, offset_clocks(offset)));
            end
            check32($sformatf("cycle of hub %0d's tick", h), cycle[h], want_cycle);
          end
        end
      end
    end

    // The first correction of the standby after the claim comes from the first decision
    // telegram it keeps, and must follow the offset of its latest tick from the primary's.
    always @(posedge clk[h]) begin
      longint signed first_offset;
      longint signed error;
      longint signed want;
      if (rst_n[h] && adjust_valid[h] && role[h] == ROLE_PRIMARY) primary_pulses++;
      if (rst_n[h] && adjust_valid[h] && role[h] == ROLE_STANDBY && paired) standby_pulses++;
      if (rst_n[h] && adjust_valid[h] && paired && role[h] == ROLE_STANDBY && !first_seen) begin
        first_seen = 1'b1;
        first_offset = offset_clocks(longint'(tick_time[h]) - longint'(tick_time[1-h]));
        error = -first_offset;
        if (error > longint'(Period) / 2) error = error - longint'(Period);
        if (error < -longint'(Period) / 2) error = error + longint'(Period);
        want = error > longint'(Slew) ? longint'(Slew) : error < -longint'(Slew) ?
            -longint'(Slew) : error;
        $display("[%0d] hub %0d's first correction %0d, ticks %0d clocks off the primary", clocks,
                 h, $signed(adjust[h]), first_offset);
        checks++;
        first_ok = magnitude(longint'($signed(adjust[h])) - want) <= FirstTolerance;
        if (!first_ok) fail($sformatf("first correction %0d, want %0d", $signed(adjust[h]), want));
      end
    end
  end

  initial begin
    done_o            = 1'b0;
    cfg               = '0;
    cfg.enable        = 1'b1;
    cfg.startup_count = 8'd2;
    cfg.ready_count   = 8'd2;
    cfg.commit_wait   = 8'd16;
    cfg.wdog          = PairWdogWidth'(WdogUs);
    cfg.id            = 32'h0BAD_CAFE;
    cfg.latency       = PairTickWidth'(Latency);
    cfg.slew          = PairTickWidth'(Slew);
    cfg.lock          = PairTickWidth'(Lock);
    cfg.decide_limit  = 14'd1024;
    rst_n = '0;
    #(LeadB);
    rst_n[1] = 1'b1;
    #(LeadB);
    rst_n[0] = 1'b1;
    wait (settled_ticks == LockedAfter + Cycles);
    $display("[%0d] slew %0d: %0d and %0d ticks, %0d followed, %0d skipped, worst %0d clocks off, %0d corrections, %0d intervals checked, largest pulse %0d",
             clocks, Slew, ticks[0], ticks[1], followed, skipped, worst, standby_pulses,
             g_hub[0].intervals + g_hub[1].intervals, largest_pulse);
    expect_true("one primary and one standby", paired);
    expect_true("the standby corrected its ticks", standby_pulses > 0 && first_seen);
    expect_true("the standby followed the primary", followed + skipped + 2 >= Cycles);
    expect_true("no correction on a primary", primary_pulses == 0);
    expect_true("the intervals of the standby checked",
                g_hub[0].intervals + g_hub[1].intervals + 2 >= Cycles);
    if (HoldAfter != 0) begin
      expect_true("both held telegrams taken", hold_stage == 3);
      expect_true("a carried remainder and a correction in one interval", carried_corrected > 0);
      expect_true("a pulse beyond +/-65,535", largest_pulse > 65_535);
    end
    done_o = 1'b1;
  end

  initial begin
    #((longint'(LockedAfter) + longint'(Cycles) + 40) * longint'(Period) * ClockB + 8192 * ClockB);
    if (!done_o) begin
      fail("time-out");
      done_o = 1'b1;
    end
  end

endmodule
