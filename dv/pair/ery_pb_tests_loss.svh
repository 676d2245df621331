  // telegrams, SYNC and output frames as they leave each hub
  longint unsigned tg_begin[NumSides][PairTypes] = '{default: '{default: 0}};
  int unsigned tg_sent[NumSides][PairTypes] = '{default: '{default: 0}};
  int unsigned announces[NumSides] = '{default: 0};
  int unsigned acknowledges[NumSides] = '{default: 0};
  int unsigned refusals[NumSides] = '{default: 0};
  int unsigned tripped_releases[NumSides] = '{default: 0};
  longint unsigned sync_begin[NumSides] = '{default: 0};
  int unsigned sync_count[NumSides] = '{default: 0};
  longint unsigned frame_begin[NumSides] = '{default: 0};
  longint unsigned frame_end[NumSides] = '{default: 0};
  int unsigned frame_count[NumSides] = '{default: 0};

  for (genvar s = 0; s < NumSides; s++) begin : g_loss_watch
    int unsigned tg_beat = 0;
    logic [31:0] tg_head = '0;
    bit tg_flag = 1'b0;
    bit tg_refuse = 1'b0;
    int unsigned sync_beat = 0;
    int unsigned om_beat = 0;

    always @(posedge clk[s]) begin
      if (!rst_n[s]) begin
        tg_beat = 0;
        sync_beat = 0;
        om_beat = 0;
      end else begin
        if (pair_tx_tvalid[s] && pair_tx_tready[s]) begin
          if (tg_beat == 0) begin
            tg_head = pair_tx_tdata[s];
            tg_flag = 1'b0;
            tg_refuse = 1'b0;
            if (tg_head[31:24] >= TgDecision && tg_head[31:24] <= TgRelease) begin
              tg_begin[s][tg_head[31:24]-TgDecision] = ref_clock;
            end
            if (tg_head[31:24] == TgRelease && tg_head[4]) tg_flag = 1'b1;
          end
          if (tg_head[31:24] == TgDecision && tg_beat == 5) tg_flag = pair_tx_tdata[s][0];
          if (tg_head[31:24] == TgStatus && tg_beat == 4) begin
            tg_flag = pair_tx_tdata[s][3];
            tg_refuse = pair_tx_tdata[s][4];
          end
          if (tg_head[31:24] == TgRelease && tg_beat == 4 && pair_tx_tdata[s][0]) tg_flag = 1'b1;
          if (pair_tx_tlast[s]) begin
            if (tg_head[31:24] >= TgDecision && tg_head[31:24] <= TgRelease) begin
              tg_sent[s][tg_head[31:24]-TgDecision]++;
            end
            if (tg_head[31:24] == TgDecision && tg_flag) announces[s]++;
            if (tg_head[31:24] == TgStatus && tg_flag) acknowledges[s]++;
            if (tg_head[31:24] == TgStatus && tg_refuse) refusals[s]++;
            if (tg_head[31:24] == TgRelease && tg_flag) tripped_releases[s]++;
          end
          tg_beat = pair_tx_tlast[s] ? 0 : tg_beat + 1;
        end

        if (ch_tx_tvalid[s][0] && ch_tx_tready[s][0]) begin
          if (sync_beat == 0 && ch_tx_tdata[s][0][31:24] == FT_SYNC) begin
            sync_begin[s] = ref_clock;
            sync_count[s]++;
          end
          sync_beat = ch_tx_tlast[s][0] ? 0 : sync_beat + 1;
        end

        if (om_tx_tvalid[s] && om_tx_tready[s]) begin
          if (om_beat == 0) frame_begin[s] = ref_clock;
          if (om_tx_tlast[s]) begin
            frame_end[s] = ref_clock;
            frame_count[s]++;
          end
          om_beat = om_tx_tlast[s] ? 0 : om_beat + 1;
        end
      end
    end
  end

  // a trip once seen at the plant must hold there until the test acknowledges it
  longint unsigned deenergize_by = 0;

  always @(posedge clk_ref) begin
    if (deenergize_by != 0 && ref_clock > deenergize_by && plant_enable && plant != '0) begin
      pb_fail("trip lost: plant energized after the trip of the primary");
      deenergize_by = 0;
    end
  end

  task automatic wait_until(longint unsigned clock);
    while (ref_clock < clock) @(posedge clk_ref);
  endtask

  task automatic wait_sync(int unsigned side);
    int unsigned count;
    count = sync_count[side];
    while (sync_count[side] == count) @(posedge clk_ref);
  endtask

  // offsets from the first SYNC beat of a hub to its decision telegram and its output frame
  typedef struct {
    longint unsigned sync;
    longint unsigned decision;
    longint unsigned frame;
    longint unsigned frame_last;
  } cycle_times_t;

  task automatic measure_cycle(int unsigned side, output cycle_times_t times);
    int unsigned decisions;
    int unsigned frames;
    wait_sync(side);
    times.sync = sync_begin[side];
    decisions = tg_sent[side][0];
    frames = frame_count[side];
    while (tg_sent[side][0] == decisions || frame_count[side] == frames) @(posedge clk_ref);
    times.decision = tg_begin[side][0] - times.sync;
    times.frame = frame_begin[side] - times.sync;
    times.frame_last = frame_end[side] - times.sync;
    $display("%0d: side %s cycle times: decision telegram at %0d, output frame %0d to %0d", ref_clock,
             side_name(side), times.decision, times.frame, times.frame_last);
  endtask

  task automatic hub_reset(int unsigned side, bit hold);
    $display("%0d: side %s reset%s", ref_clock, side_name(side), hold ? " and held" : "");
    rst_n[side] = 1'b0;
    // a hub that returns from reset starts a new run, whose epoch starts at 0
    u_model.highest_epoch[side] = 0;
  endtask

  task automatic hub_release(int unsigned side);
    $display("%0d: side %s leaves reset", ref_clock, side_name(side));
    rst_n[side] = 1'b1;
  endtask

  task automatic cut_link(bit a_to_b, bit b_to_a);
    link_cut[SideA] = a_to_b;
    link_cut[SideB] = b_to_a;
    $display("%0d: pair link cut A to B %0b, B to A %0b", ref_clock, a_to_b, b_to_a);
  endtask

  function automatic int unsigned primary_side();
    for (int s = 0; s < NumSides; s++) begin
      if (u_model.role_of(s) == ROLE_PRIMARY && hub_clock_run[s] && rst_n[s]) return s;
    end
    return NumSides;
  endfunction

  // the trip has reached the plant and the running PRIMARY holds it
  task automatic expect_trip_kept(string what);
    int unsigned side;
    if (plant_enable && plant != '0) pb_fail($sformatf("%s: plant energized", what));
    side = primary_side();
    if (side == NumSides) pb_fail($sformatf("%s: no running PRIMARY", what));
    else expect_tripped(side, 1'b1);
  endtask

  task automatic expect_no_pair_trip(int unsigned side);
    expect_tripped(side, 1'b0);
    reg_check(side, "TRIP_CAUSE pair bits", ery_tb_pkg::RegTripCause, 32'h0,
              32'h1 << TcPairBit | 32'h1 << TcPairPrimaryBit);
  endtask

  task automatic handover_request(int unsigned side, output int unsigned cycle);
    int unsigned count;
    logic [31:0] data;
    count = announces[side];
    reg_write(side, RegPairCmd, 32'h1);
    reg_check(side, "PAIR_STATUS refused", RegPairStatus, 32'h0, 32'h1 << PsRefused);
    while (announces[side] == count) @(posedge clk_ref);
    reg_read(side, RegPairHandover, data);
    cycle = data;
    $display("%0d: side %s announced a handover at tick %0d", ref_clock, side_name(side), cycle);
  endtask

  // Loss of a primary with a ready standby at one phase of its cycle, by a stopped clock, a held
  // reset or a cut pair link. The seed picks both.
  task automatic test_loss_ready();
    string phase_names[4] = '{"before its decision", "between its decision and its telegram",
                              "in its vote pass", "in its output frame"};
    string how_names[3] = '{"clock stopped", "reset held", "pair link cut"};
    int unsigned phase;
    int unsigned how;
    cycle_times_t times;
    longint unsigned tick;
    longint unsigned at;
    logic [31:0] takeovers;

    phase = (seed - 1) % 4;
    how = ((seed - 1) / 4) % 3;
    pair_start();
    freeze_demand();
    measure_cycle(SideA, times);
    tick = times.sync + core_words[CorePeriod];
    case (phase)
      0: at = tick + $urandom_range(3000, 0);
      // the agreed pass reads at least the 64 input words between the decision and the vote
      1: at = tick + times.decision - $urandom_range(48, 1);
      2: at = tick + times.decision + $urandom_range(times.frame - times.decision, 0);
      default: at = tick + times.frame + $urandom_range(times.frame_last - times.frame, 0);
    endcase
    $display("%0d: side A lost %s, %s, %0d clocks after its tick", ref_clock, phase_names[phase],
             how_names[how], at - tick);
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    if (how == 2) u_model.expect_next(SideA, ROLE_STANDBY, 2);
    if (how == 1) trip_allowed = 1'b1;
    if (how == 2) split_allowed = 1'b1;
    wait_until(at);
    case (how)
      0: stop_clock(SideA);
      1: hub_reset(SideA, 1'b1);
      default: cut_link(1'b1, 1'b1);
    endcase

    wait_role(SideB, 10, "PRIMARY/2 after the loss of A");
    wait_cycles(3);
    reg_read(SideB, RegPairTakeovers, takeovers);
    if (how == 1 ? takeovers[15:0] + takeovers[31:16] != 1 : takeovers != 32'h0000_0001) begin
      pb_fail($sformatf("side B PAIR_TAKEOVERS is %08h", takeovers));
    end
    if (!following || followed_side != SideB) pb_fail("the output module does not follow side B");
    if (how == 1) begin
      // a reset primary de-energizes its enable pair, and the readback trips the new primary
      if (plant_enable && plant != '0) pb_fail("plant energized after the reset of the primary");
      expect_tripped(SideB, 1'b1);
      reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
                32'h1 << TcPairBit);
    end else begin
      expect_no_pair_trip(SideB);
      if (!plant_enable) pb_fail("plant de-energized after a ready takeover");
    end
    if (how == 2) begin
      expect_no_pair_trip(SideA);
      cut_link(1'b0, 1'b0);
      wait_role(SideA, 10, "STANDBY/2 after the link returned");
      split_allowed = 1'b0;
      wait_ready(SideA, ReadyCycles);
      expect_pair_status(SideB, ROLE_PRIMARY, 2);
    end
    report_takeover(1);
  endtask

  // the pair cable alone is cut, both ways or one way by the seed, and later restored
  task automatic test_cable_cut();
    string names[3] = '{"both ways", "from A to B", "from B to A"};
    int unsigned way;
    way = (seed - 1) % 3;
    pair_start();
    freeze_demand();
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    split_allowed = 1'b1;
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    $display("%0d: pair cable cut %s", ref_clock, names[way]);
    cut_link(way != 2, way != 1);

    wait_role(SideB, 16, "PRIMARY/2 with the cable cut");
    wait_cycles(4);
    expect_no_pair_trip(SideA);
    expect_no_pair_trip(SideB);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0000_0001);
    if (!following || followed_side != SideB) pb_fail("the output module does not follow the higher epoch");
    if (!plant_enable) pb_fail("plant de-energized with the cable cut");

    cut_link(1'b0, 1'b0);
    wait_role(SideA, 10, "STANDBY/2 after the cable returned");
    split_allowed = 1'b0;
    wait_ready(SideA, ReadyCycles);
    wait_cycles(2);
    expect_pair_status(SideA, ROLE_STANDBY, 2);
    expect_pair_status(SideB, ROLE_PRIMARY, 2);
    expect_no_pair_trip(SideA);
    expect_no_pair_trip(SideB);
    report_takeover(1);
  endtask

  // the primary trips and is lost before its trip telegram arrives
  task automatic test_takeover_readback();
    pair_start();
    freeze_demand();
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    trip_allowed = 1'b1;
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    cut_link(1'b1, 1'b0);
    software_trip(SideA);
    wait_clocks(2 * OutWords + 256);
    if (plant_enable && plant != '0) pb_fail("plant energized after the trip of the primary");
    deenergize_by = ref_clock;
    stop_clock(SideA);

    wait_role(SideB, 10, "PRIMARY/2 after the loss of the tripped A");
    wait_cycles(3);
    expect_trip_kept("after the takeover");
    reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
              32'h1 << TcPairBit | 32'h1 << TcPairPrimaryBit);
    if (!following || followed_side != SideB) pb_fail("the output module does not follow side B");

    deenergize_by = 0;
    acknowledge(SideB);
    u_model.release_plant();
    wait_cycles(3);
    trip_allowed = 1'b0;
    if (!plant_enable || followed_side != SideB) pb_fail("plant not energized from side B after the acknowledge");
    report_takeover(1);
  endtask

  // Side A is lost and reset, after the module follows side B (odd seeds) or before (even
  // seeds), and then runs paired again.
  task automatic test_return_of_primary();
    bit early;
    early = seed % 2 == 0;
    pair_start();
    freeze_demand();
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    stop_clock(SideA);
    if (early) begin
      wait_role(SideB, 10, "PRIMARY/2 after the loss of A");
      if (u_om.takeovers != 0) pb_fail("the module followed side B before the reset of A");
      trip_allowed = 1'b1;
    end else begin
      while (u_om.takeovers == 0 && ref_clock < 200 * longint'(core_words[CorePeriod])) wait_clocks(256);
    end

    u_model.expect_next(SideA, ROLE_ALONE, 0);
    u_model.expect_next(SideA, ROLE_STANDBY, 0);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    hub_reset(SideA, 1'b0);
    start_clock(SideA);
    wait_clocks(64);
    hub_release(SideA);
    wait_clocks(64);
    configure(SideA);
    wait_role(SideA, 12, "STANDBY/2 after the return of A");
    wait_cycles(2);
    if (u_model.role_of(SideB) != ROLE_PRIMARY) pb_fail("side B is no longer PRIMARY");
    expect_pair_status(SideA, ROLE_STANDBY, 2);
    reg_check(SideA, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0);
    if (!following || followed_side != SideB) pb_fail("the output module does not follow side B");

    if (early) begin
      // the reset de-energized the enable pair that the module still followed
      if (plant_enable && plant != '0) pb_fail("plant energized after the reset of the followed hub");
      reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
                32'h1 << TcPairBit);
      acknowledge(SideB);
      u_model.release_plant();
    end else begin
      expect_no_pair_trip(SideB);
    end
    acknowledge(SideA);
    wait_cycles(3);
    trip_allowed = 1'b0;
    if (!plant_enable || followed_side != SideB) pb_fail("plant not energized from side B");
    report_takeover(1);
  endtask

  // A software trip of the primary at an offset from the handover tick, picked by the seed.
  task automatic test_handover_trip_tick();
    int unsigned h;
    int offset;
    longint unsigned tick_sync;
    longint unsigned tripped_at;
    logic [31:0] counts;
    pair_start();
    freeze_demand();
    trip_allowed = 1'b1;
    u_model.expect_next(SideA, ROLE_STANDBY, 1);
    u_model.expect_next(SideA, ROLE_PRIMARY, 1);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    wait_sync(SideA);
    handover_request(SideA, h);
    tick_sync = sync_begin[SideA] + core_words[CorePeriod];
    offset = int'($urandom_range(128, 0)) - 48;
    wait_until(tick_sync + offset);
    software_trip(SideA);
    tripped_at = ref_clock;
    $display("%0d: trip written on side A %0d clocks from its SYNC of tick %0d", ref_clock,
             longint'(tripped_at) - longint'(tick_sync), h);
    deenergize_by = tripped_at + 3 * core_words[CorePeriod];

    wait_cycles(8);
    expect_trip_kept("after the trip around the handover tick");
    reg_read(SideA, RegPairHandovers, counts);
    $display("side A releases %0d, cancelled %0d", counts[7:0], counts[23:16]);
    if (counts[7:0] == 0 && counts[23:16] != 1) pb_fail("handover neither released nor cancelled");
    if (primary_side() == SideB) begin
      reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
                32'h1 << TcPairBit);
    end
    report_takeover(counts[7:0] != 0);
  endtask

  // The announcing, the acknowledging or the release telegram is lost, by the seed.
  task automatic test_handover_lost();
    string names[3] = '{"announcing", "acknowledging", "release"};
    int unsigned lost;
    int unsigned h;
    int unsigned count;
    logic [31:0] counts;
    lost = (seed - 1) % 3;
    pair_start();
    freeze_demand();
    u_model.expect_next(SideA, ROLE_STANDBY, 1);
    u_model.expect_next(SideA, ROLE_PRIMARY, 1);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    wait_sync(SideA);
    count = acknowledges[SideB];
    if (lost == 0) begin
      reg_write(SideA, RegPairCmd, 32'h1);
      u_link_ab.drop_next(TgDecision, 1);
      while (announces[SideA] == 0) @(posedge clk_ref);
    end else begin
      handover_request(SideA, h);
      if (lost == 1) u_link_ba.drop_next(TgStatus, 1);
      else u_link_ab.drop_next(TgRelease, 1);
    end
    $display("%0d: the %s telegram is dropped", ref_clock, names[lost]);

    wait_cycles(12);
    if (u_link_ab.dropped_by_type + u_link_ba.dropped_by_type != 1) pb_fail("no telegram dropped");
    if (lost == 1 && acknowledges[SideB] == count) pb_fail("side B sent no acknowledgement");
    reg_read(SideA, RegPairHandovers, counts);
    $display("side A releases %0d, cancelled %0d; side B claims %0d", counts[7:0], counts[23:16],
             u_model.role_of(SideB) == ROLE_PRIMARY);
    if (lost != 2 && (counts[7:0] != 0 || counts[23:16] != 1)) pb_fail("handover not cancelled");
    if (primary_side() == NumSides) pb_fail("no PRIMARY after the lost telegram");
    expect_no_pair_trip(SideA);
    expect_no_pair_trip(SideB);
    if (!plant_enable || !following) pb_fail("plant not energized and followed");
    report_takeover(counts[7:0] != 0);
  endtask

  // The release is held in the link past the standby's window, the standby refuses and the
  // released hub claims again, and a trip on it then holds the plant de-energized.
  task automatic test_handover_release_late();
    int unsigned h;
    logic [31:0] counts;
    pair_start();
    freeze_demand();
    u_model.expect_next(SideA, ROLE_STANDBY, 1);
    u_model.expect_next(SideA, ROLE_PRIMARY, 1);
    wait_sync(SideA);
    handover_request(SideA, h);
    u_link_ab.hold_next(TgRelease, 1, core_words[CorePeriod] + core_words[CorePeriod] / 4);
    wait_role(SideA, 8, "PRIMARY/1 again after the late release");
    wait_cycles(2);
    if (refusals[SideB] == 0) pb_fail("side B refused no release");
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    expect_no_pair_trip(SideA);
    expect_no_pair_trip(SideB);
    reg_read(SideA, RegPairHandovers, counts);
    if (counts[7:0] != 1) pb_fail($sformatf("side A shows %0d releases", counts[7:0]));
    reg_read(SideB, RegPairHandovers, counts);
    if (counts[31:24] != 0) pb_fail("side B claimed on the late release");
    if (!plant_enable || !following || followed_side != SideA) pb_fail("plant not energized from side A");

    trip_allowed = 1'b1;
    software_trip(SideA);
    deenergize_by = ref_clock + 2 * OutWords + 256;
    wait_cycles(6);
    expect_trip_kept("after the trip of the reclaimed primary");
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    report_takeover(1);
  endtask

  // The standby acknowledges and is tripped by software before the release, so it refuses it
  // and the released hub claims again. With the cable from A cut the standby takes over tripped,
  // is acknowledged, tripped and lost, and the last hub claims tripped from the readback.
  task automatic test_handover_refused_loss();
    int unsigned h;
    int unsigned count;
    pair_start();
    freeze_demand();
    u_model.expect_next(SideA, ROLE_STANDBY, 1);
    u_model.expect_next(SideA, ROLE_PRIMARY, 1);
    wait_sync(SideA);
    count = tg_sent[SideB][2];
    handover_request(SideA, h);
    while (tg_sent[SideB][2] == count) @(posedge clk_ref);
    if (acknowledges[SideB] == 0) pb_fail("side B did not acknowledge the handover");
    software_trip(SideB);
    $display("%0d: side B tripped after its acknowledgement", ref_clock);
    wait_role(SideA, 6, "PRIMARY/1 again after the refusal");
    if (refusals[SideB] == 0) pb_fail("side B refused no release");
    expect_tripped(SideA, 1'b0);
    expect_pair_status(SideB, ROLE_STANDBY, 1);

    // the standby takes over while not ready
    trip_allowed = 1'b1;
    split_allowed = 1'b1;
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    cut_link(1'b1, 1'b0);
    wait_role(SideB, 12, "PRIMARY/2 with the cable from A cut");
    cut_link(1'b0, 1'b0);
    wait_role(SideA, 10, "STANDBY/2 after the cable returned");
    split_allowed = 1'b0;
    wait_cycles(3);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
    if (plant_enable && plant != '0) pb_fail("plant energized after an unready takeover");
    acknowledge(SideB);
    u_model.release_plant();
    acknowledge(SideA);
    wait_cycles(3);
    if (!plant_enable || followed_side != SideB) pb_fail("plant not energized from side B");

    // trip of the new primary, lost before its trip telegram
    u_model.expect_next(SideA, ROLE_PRIMARY, 3);
    cut_link(1'b0, 1'b1);
    software_trip(SideB);
    wait_clocks(2 * OutWords + 256);
    deenergize_by = ref_clock;
    stop_clock(SideB);
    wait_role(SideA, 12, "PRIMARY/3 after the loss of B");
    wait_cycles(3);
    expect_trip_kept("after the loss of the tripped B");
    reg_check(SideA, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit, 32'h1 << TcPairBit);
    report_takeover(3);
  endtask

  // Frames of one channel reach the standby corrupted for some cycles: it is not ready meanwhile,
  // the plant is untouched, and it is ready again after the matched cycles.
  task automatic test_standby_chan_fault();
    int unsigned chan;
    int unsigned from;
    chan = (seed - 1) % NumChan;
    pair_start();
    freeze_demand();
    from = u_model.sync_cycle[SideA] + 2;
    case (chan)
      0: begin g_chan[0].u_chan.corrupt_from[SideB] = from; g_chan[0].u_chan.corrupt_to[SideB] = from + 2; end
      1: begin g_chan[1].u_chan.corrupt_from[SideB] = from; g_chan[1].u_chan.corrupt_to[SideB] = from + 2; end
      2: begin g_chan[2].u_chan.corrupt_from[SideB] = from; g_chan[2].u_chan.corrupt_to[SideB] = from + 2; end
      default: begin g_chan[3].u_chan.corrupt_from[SideB] = from; g_chan[3].u_chan.corrupt_to[SideB] = from + 2; end
    endcase
    $display("%0d: channel %0d frames of cycles %0d to %0d corrupted to side B", ref_clock, chan,
             from, from + 2);
    while (u_model.sync_cycle[SideB] < from + 2) wait_clocks(1024);
    wait_clocks(core_words[CoreWinClose]);
    reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h0, 32'h1 << PsReady);
    expect_no_pair_trip(SideA);
    expect_no_pair_trip(SideB);
    wait_cycles(2);
    wait_ready(SideB, ReadyCycles);
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    expect_no_pair_trip(SideB);
    if (!plant_enable || followed_side != SideA) pb_fail("plant not energized from side A");
    report_takeover(0);
  endtask
