  string test_name;
  int unsigned seed = 1;
  int unsigned seed_state = 1;
  longint unsigned clock_limit = 0;

  localparam logic [31:0] PairCtrlTest = 32'h1004_0301;
  localparam int unsigned StartCycles = 40;
  localparam int unsigned ReadyCycles = 30;

  // clocks and cycles of the reference clock

  task automatic wait_clocks(longint unsigned clocks);
    repeat (clocks) @(posedge clk_ref);
  endtask

  task automatic wait_cycles(int unsigned cycles);
    wait_clocks(longint'(cycles) * core_words[CorePeriod]);
  endtask

  // register access, one APB master per hub

  task automatic reg_access(int unsigned side, bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    if (!hub_clock_run[side]) begin
      pb_fail($sformatf("register access to side %s while its clock is stopped", side_name(side)));
      rdata = '0;
      error = 1'b1;
      return;
    end
    if (side == SideA) begin
      if (write) g_hub[0].u_apb.write(addr, wdata, error);
      else g_hub[0].u_apb.read(addr, rdata, error);
    end else begin
      if (write) g_hub[1].u_apb.write(addr, wdata, error);
      else g_hub[1].u_apb.read(addr, rdata, error);
    end
  endtask

  task automatic reg_write(int unsigned side, logic [15:0] addr, logic [31:0] data,
                           bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    reg_access(side, 1'b1, addr, data, rdata, error);
    if (error != expect_error) begin
      pb_fail($sformatf("side %s write %04h: pslverr %0b, expected %0b", side_name(side), addr,
                        error, expect_error));
    end
  endtask

  task automatic reg_read(int unsigned side, logic [15:0] addr, output logic [31:0] data);
    bit error;
    reg_access(side, 1'b0, addr, '0, data, error);
    if (error) pb_fail($sformatf("side %s read %04h: pslverr", side_name(side), addr));
  endtask

  task automatic reg_check(int unsigned side, string name, logic [15:0] addr,
                           logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(side, addr, data);
    if ((data & mask) !== (expected & mask)) begin
      pb_fail($sformatf("side %s %s is %08h, expected %08h (mask %08h)", side_name(side), name,
                        data, expected, mask));
    end
  endtask

  // the same core bank on both hubs, pairing fields only
  task automatic configure(int unsigned side);
    for (int i = CorePairCtrl; i < PairCoreWords; i++) begin
      reg_write(side, ery_tb_pkg::RegCoreShadow + 16'(4 * i), core_words[i]);
    end
    reg_write(side, ery_tb_pkg::RegCoreCrc, core_crc());
    reg_write(side, ery_tb_pkg::RegCommitCtrl, 32'h1);
  endtask

  // the two-step acknowledge, repeated once a cycle deadline the hub is no longer tripped
  task automatic acknowledge(int unsigned side, int unsigned attempts = 8);
    logic [31:0] status;
    for (int i = 0; i < attempts; i++) begin
      reg_write(side, ery_tb_pkg::RegAckArm, ery_tb_pkg::AckArmKey);
      reg_write(side, ery_tb_pkg::RegAckConfirm, ery_tb_pkg::AckConfirmKey);
      reg_read(side, ery_tb_pkg::RegStatus, status);
      if (!status[0]) return;
      wait_cycles(1);
    end
    pb_fail($sformatf("side %s still tripped after %0d acknowledges", side_name(side), attempts));
  endtask

  task automatic wait_role(int unsigned side, int unsigned cycles, string what);
    longint unsigned deadline;
    deadline = ref_clock + longint'(cycles) * core_words[CorePeriod];
    while (!u_model.reached(side) && ref_clock < deadline) wait_clocks(256);
    if (!u_model.reached(side)) begin
      pb_fail($sformatf("side %s: %s not reached within %0d cycles", side_name(side), what, cycles));
      if (hub_clock_run[side]) show_hub(side);
    end
  endtask

  task automatic wait_ready(int unsigned side, int unsigned cycles);
    logic [31:0] status;
    for (int i = 0; i < 4 * cycles; i++) begin
      reg_read(side, RegPairStatus, status);
      if (status[PsReady]) return;
      wait_clocks(core_words[CorePeriod] / 4);
    end
    pb_fail($sformatf("side %s: standby not ready within %0d cycles", side_name(side), cycles));
    show_hub(side);
  endtask

  task automatic expect_pair_status(int unsigned side, pair_role_e role, int unsigned epoch);
    reg_check(side, "PAIR_STATUS role and side", RegPairStatus, {29'b0, 1'(side), 2'(role)},
              32'h7);
    reg_check(side, "PAIR_EPOCH", RegPairEpoch, epoch, 32'hFFFF);
  endtask

  // channel verdicts and states, shown when a step fails
  task automatic show_hub(int unsigned side);
    logic [31:0] data;
    string text;
    text = $sformatf("side %s:", side_name(side));
    for (int c = 0; c < NumChan; c++) begin
      reg_read(side, ery_tb_pkg::RegRxStatus + 16'(4 * c), data);
      text = {text, $sformatf(" RX_STATUS[%0d] %03h", c, data[11:0])};
    end
    reg_read(side, ery_tb_pkg::RegChanState, data);
    text = {text, $sformatf(" CHAN_STATE %04h", data[15:0])};
    reg_read(side, ery_tb_pkg::RegTripCause, data);
    text = {text, $sformatf(" TRIP_CAUSE %03h", data[11:0])};
    reg_read(side, RegPairStatus, data);
    text = {text, $sformatf(" PAIR_STATUS %08h", data)};
    $display("%0d: %s", ref_clock, text);
  endtask

  task automatic expect_tripped(int unsigned side, bit tripped);
    reg_check(side, "STATUS tripped", ery_tb_pkg::RegStatus, 32'(tripped), 32'h1);
  endtask

  task automatic software_trip(int unsigned side);
    reg_write(side, ery_tb_pkg::RegSwTrip, 32'h1);
  endtask

  // the demand holds from two cycles ahead, and the plant shows it before the next step
  task automatic freeze_demand();
    demand_frozen = u_model.sync_cycle[SideA] + 2;
    $display("%0d: demand held from cycle %0d", ref_clock, demand_frozen);
    wait_cycles(4);
  endtask

  task automatic stop_clock(int unsigned side);
    $display("%0d: clock of side %s stopped", ref_clock, side_name(side));
    hub_clock_run[side] = 1'b0;
  endtask

  task automatic start_clock(int unsigned side);
    $display("%0d: clock of side %s running again", ref_clock, side_name(side));
    hub_clock_run[side] = 1'b1;
  endtask

  // Both hubs leave reset together, pairing is committed on both, side A claims epoch 1 and
  // side B follows it. The plant is energized once both are acknowledged.
  task automatic pair_start();
    int unsigned voting;
    logic [31:0] data;
    core_words[CorePairCtrl] = PairCtrlTest;
    core_words[CorePairLatency] = link_latency;
    u_om.hold_clocks = takeover_bound() + 64;
    trip_allowed = 1'b1;

    wait_clocks(8);
    rst_n = '1;
    $display("%0d: both hubs leave reset", ref_clock);
    wait_clocks(64);
    u_model.expect_next(SideA, ROLE_STANDBY, 0);
    u_model.expect_next(SideA, ROLE_PRIMARY, 1);
    u_model.expect_next(SideB, ROLE_STANDBY, 0);
    u_model.expect_next(SideB, ROLE_STANDBY, 1);
    fork
      configure(SideA);
      configure(SideB);
    join
    wait_cycles(2);
    for (int s = 0; s < NumSides; s++) reg_check(s, "COMMIT_STATUS core", ery_tb_pkg::RegCommitStatus, 32'h4, 32'hF);

    wait_role(SideA, 12, "PRIMARY/1 after the cold start");
    wait_role(SideB, 4, "STANDBY/1 after the cold start");
    if (!u_model.reached(SideA) || !u_model.reached(SideB)) begin
      $display("no pair formed, the test stops here");
      end_test();
    end

    // start-up probation, then the acknowledge of the primary first
    voting = 0;
    for (int i = 0; i < 4 * StartCycles && voting == 0; i++) begin
      wait_clocks(core_words[CorePeriod] / 4);
      reg_read(SideA, ery_tb_pkg::RegVoting, data);
      voting = data[3:0];
    end
    if (voting == 0) begin
      pb_fail("no channel voting after start-up");
      show_hub(SideA);
      show_hub(SideB);
    end

    // the cold start is a takeover while not ready, beside the trip of the reset
    reg_check(SideA, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
              32'h1 << TcPairBit);
    acknowledge(SideA);
    u_model.release_plant();
    acknowledge(SideB);
    wait_ready(SideB, ReadyCycles);
    wait_cycles(2);
    if (!plant_enable || !following || followed_side != SideA) begin
      pb_fail("plant not energized from side A after the start");
    end
    trip_allowed = 1'b0;
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    $display("%0d: pair running, A PRIMARY and B STANDBY ready", ref_clock);
  endtask

  task automatic report_takeover(int unsigned expected);
    longint unsigned bound;
    bound = takeover_bound();
    if (u_om.takeovers == 0) begin
      $display("TAKEOVER none");
    end else begin
      $display("TAKEOVER %0d change(s) of the followed hub, last %0d clocks, longest %0d clocks, bound %0d",
               u_om.takeovers, u_om.takeover_clocks, u_om.takeover_max, bound);
    end
    if (u_om.takeovers != expected) begin
      pb_fail($sformatf("the output module changed hubs %0d times, expected %0d", u_om.takeovers,
                        expected));
    end
    if (u_om.takeover_max > bound) pb_fail("takeover time over its bound");
  endtask

  // tests

  task automatic test_cold_start();
    logic [31:0] data;
    pair_start();
    wait_cycles(6);
    reg_check(SideB, "PAIR_STATUS locked", RegPairStatus, 32'h1 << PsLocked, 32'h1 << PsLocked);
    reg_read(SideB, RegPairTickError, data);
    if ($signed(data) > $signed(core_words[CorePairLock]) || $signed(data) < -$signed(core_words[CorePairLock])) begin
      pb_fail($sformatf("tick error %0d outside the lock range", $signed(data)));
    end
    if (u_model.sync_cycle[SideA] != u_model.sync_cycle[SideB] &&
        u_model.sync_cycle[SideA] != u_model.sync_cycle[SideB] + 1 &&
        u_model.sync_cycle[SideA] + 1 != u_model.sync_cycle[SideB]) begin
      pb_fail($sformatf("cycle numbers apart, A %0d and B %0d", u_model.sync_cycle[SideA],
                        u_model.sync_cycle[SideB]));
    end
    if (u_model.telegrams[SideA][0] == 0 || u_model.telegrams[SideB][2] == 0) begin
      pb_fail("no decision telegram from A or no status telegram from B");
    end
    if (u_model.telegrams[SideB][0] != 0) pb_fail("the standby sent decision telegrams");
    reg_check(SideA, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0);
    report_takeover(0);
  endtask

  // handover from A to B and back
  task automatic test_handover();
    pair_start();
    u_model.expect_next(SideA, ROLE_STANDBY, 1);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    reg_write(SideA, RegPairCmd, 32'h1);
    wait_role(SideB, 4, "PRIMARY/2 after the handover");
    wait_role(SideA, 4, "STANDBY/2 after the handover");
    wait_cycles(2);
    reg_check(SideA, "PAIR_HANDOVERS releases", RegPairHandovers, 32'h1, 32'hFF);
    reg_check(SideB, "PAIR_HANDOVERS claims", RegPairHandovers, 32'h0100_0000, 32'hFF00_0000);
    expect_tripped(SideA, 1'b0);
    expect_tripped(SideB, 1'b0);

    wait_ready(SideA, ReadyCycles);
    u_model.expect_next(SideB, ROLE_STANDBY, 2);
    u_model.expect_next(SideB, ROLE_STANDBY, 3);
    u_model.expect_next(SideA, ROLE_PRIMARY, 3);
    reg_write(SideB, RegPairCmd, 32'h1);
    wait_role(SideA, 4, "PRIMARY/3 after the handover back");
    wait_role(SideB, 4, "STANDBY/3 after the handover back");
    wait_cycles(3);
    expect_pair_status(SideA, ROLE_PRIMARY, 3);
    expect_pair_status(SideB, ROLE_STANDBY, 3);
    expect_tripped(SideA, 1'b0);
    expect_tripped(SideB, 1'b0);
    report_takeover(2);
  endtask

  // the primary's clock stops; the standby takes over ready, then the old primary returns
  task automatic test_primary_stop();
    pair_start();
    freeze_demand();
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    stop_clock(SideA);
    wait_role(SideB, 10, "PRIMARY/2 after the loss of A");
    wait_cycles(3);
    expect_tripped(SideB, 1'b0);
    reg_check(SideB, "TRIP_CAUSE pair bits", ery_tb_pkg::RegTripCause, 32'h0,
              32'h1 << TcPairBit | 32'h1 << TcPairPrimaryBit);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0000_0001);

    // both claim deadline A takes the first decision telegram of B
    split_allowed = 1'b1;
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    start_clock(SideA);
    wait_role(SideA, 6, "STANDBY/2 after the return of A");
    split_allowed = 1'b0;
    wait_cycles(3);
    expect_pair_status(SideA, ROLE_STANDBY, 2);
    expect_pair_status(SideB, ROLE_PRIMARY, 2);
    show_hub(SideB);
    report_takeover(1);
  endtask

  // a trip of the primary reaches the standby, and the standby keeps it through a takeover
  task automatic test_trip_primary();
    pair_start();
    freeze_demand();
    trip_allowed = 1'b1;
    software_trip(SideA);
    wait_clocks(2 * OutWords + 256);
    if (plant_enable) pb_fail("plant still energized after the trip of the primary");
    wait_cycles(2);
    expect_tripped(SideB, 1'b1);
    reg_check(SideB, "TRIP_PRESENT pair primary", ery_tb_pkg::RegTripPresent,
              32'h1 << TcPairPrimaryBit, 32'h1 << TcPairPrimaryBit);

    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    stop_clock(SideA);
    wait_role(SideB, 10, "PRIMARY/2 after the loss of the tripped A");
    wait_cycles(3);
    expect_tripped(SideB, 1'b1);
    if (plant_enable && plant != '0) pb_fail("plant energized after the takeover from a tripped primary");

    // the new primary can be acknowledged and energizes the plant again
    acknowledge(SideB);
    u_model.release_plant();
    wait_cycles(3);
    trip_allowed = 1'b0;
    if (!plant_enable || followed_side != SideB) pb_fail("plant not energized from side B after the acknowledge");
    report_takeover(1);
  endtask

  // a trip of the standby leaves the plant alone and blocks a handover deadline acknowledged
  task automatic test_trip_standby();
    pair_start();
    software_trip(SideB);
    wait_cycles(2);
    expect_tripped(SideA, 1'b0);
    expect_tripped(SideB, 1'b1);
    reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h0, 32'h1 << PsReady);
    reg_check(SideA, "PAIR_STATUS other tripped", RegPairStatus, 32'h1 << PsOtherTripped,
              32'h1 << PsOtherTripped);
    reg_write(SideA, RegPairCmd, 32'h1);
    reg_check(SideA, "PAIR_STATUS refused", RegPairStatus, 32'h1 << PsRefused, 32'h1 << PsRefused);
    wait_cycles(2);
    expect_pair_status(SideA, ROLE_PRIMARY, 1);

    acknowledge(SideB);
    wait_ready(SideB, ReadyCycles);
    u_model.expect_next(SideA, ROLE_STANDBY, 1);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    reg_write(SideA, RegPairCmd, 32'h1);
    wait_role(SideB, 4, "PRIMARY/2 after the handover");
    wait_role(SideA, 4, "STANDBY/2 after the handover");
    wait_cycles(3);
    expect_tripped(SideB, 1'b0);
    report_takeover(1);
  endtask

  // the pair link fails both ways, B claims beside A, and A steps down when the link returns
  task automatic test_link_split();
    pair_start();
    freeze_demand();
    split_allowed = 1'b1;
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    link_cut[SideA] = 1'b1;
    link_cut[SideB] = 1'b1;
    $display("%0d: pair link cut", ref_clock);
    wait_role(SideB, 10, "PRIMARY/2 in the split");
    wait_cycles(2);
    if (u_model.role_of(SideA) != ROLE_PRIMARY || u_model.epoch_of(SideA) != 1) begin
      pb_fail("side A gave up PRIMARY/1 without a telegram");
    end
    if (!following || followed_side != SideB) pb_fail("the output module does not follow the higher epoch");
    expect_tripped(SideA, 1'b0);
    expect_tripped(SideB, 1'b0);

    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    link_cut[SideA] = 1'b0;
    link_cut[SideB] = 1'b0;
    $display("%0d: pair link back", ref_clock);
    wait_role(SideA, 10, "STANDBY/2 after the link returned");
    split_allowed = 1'b0;
    wait_ready(SideA, ReadyCycles);
    expect_pair_status(SideA, ROLE_STANDBY, 2);
    expect_pair_status(SideB, ROLE_PRIMARY, 2);
    report_takeover(1);
  endtask

  // frames of one channel withheld from the standby leave it unready, and its takeover trips
  task automatic test_unready_takeover();
    int unsigned chan;
    int unsigned from;
    pair_start();
    freeze_demand();
    chan = seed % NumChan;
    from = u_model.sync_cycle[SideA] + 2;
    drop_from[SideB][chan] = from;
    drop_to[SideB][chan] = from + 1;
    $display("%0d: channel %0d frames of cycles %0d and %0d withheld from side B", ref_clock,
             chan, from, from + 1);
    while (u_model.sync_cycle[SideB] < from + 2) wait_clocks(1024);
    wait_clocks(core_words[CoreWinClose]);
    reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h0, 32'h1 << PsReady);

    trip_allowed = 1'b1;
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    stop_clock(SideA);
    wait_role(SideB, 10, "PRIMARY/2 after the loss of A");
    wait_cycles(3);
    expect_tripped(SideB, 1'b1);
    reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit, 32'h1 << TcPairBit);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
    if (plant_enable && plant != '0) pb_fail("plant energized after an unready takeover");
    if (!following || followed_side != SideB) pb_fail("the output module does not follow side B");

    acknowledge(SideB);
    u_model.release_plant();
    wait_cycles(3);
    trip_allowed = 1'b0;
    if (!plant_enable) pb_fail("plant not energized from side B after the acknowledge");
    report_takeover(1);
  endtask

  task automatic end_test();
    int unsigned errors;
    $display("pair link A to B: %0d sent, %0d lost, %0d corrupted, %0d repeated", u_link_ab.sent,
             u_link_ab.lost, u_link_ab.corrupted, u_link_ab.repeated);
    $display("pair link B to A: %0d sent, %0d lost, %0d corrupted, %0d repeated", u_link_ba.sent,
             u_link_ba.lost, u_link_ba.corrupted, u_link_ba.repeated);
    $display("output frames acted on: A %0d, B %0d", u_om.frames_acted[SideA], u_om.frames_acted[SideB]);
    errors = error_count + ery_tb_pkg::error_count;
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s, %0d errors", test_name, errors);
    $finish;
  endtask

  // run limit
  always @(posedge clk_ref) begin
    if (clock_limit != 0 && ref_clock > clock_limit) begin
      pb_fail($sformatf("run limit of %0d clocks reached", clock_limit));
      $display("TEST FAILED: %s", test_name);
      $finish;
    end
  end

  initial begin
    rst_n = '1;
    #1 rst_n = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pair_cold_start";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_state = seed;
    void'($urandom(seed_state));
    clock_limit = 200 * longint'(core_words[CorePeriod]);
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "pair_cold_start": test_cold_start();
      "pair_handover": test_handover();
      "pair_primary_stop": test_primary_stop();
      "pair_trip_primary": test_trip_primary();
      "pair_trip_standby": test_trip_standby();
      "pair_link_split": test_link_split();
      "pair_unready_takeover": test_unready_takeover();
      "pair_peer_ready": test_peer_ready();
      "pair_peer_handover": test_peer_handover();
      "pair_peer_primary_loss": test_peer_primary_loss();
      "pair_loss_ready": test_loss_ready();
      "pair_cable_cut": test_cable_cut();
      "pair_takeover_readback": test_takeover_readback();
      "pair_return_of_primary": test_return_of_primary();
      "pair_handover_trip_tick": test_handover_trip_tick();
      "pair_handover_lost": test_handover_lost();
      "pair_handover_release_late": test_handover_release_late();
      "pair_handover_refused_loss": test_handover_refused_loss();
      "pair_standby_chan_fault": test_standby_chan_fault();
      "pair_link_noise": test_link_noise();
      "pair_reset_primary": test_reset_primary();
      "pair_reset_standby": test_reset_standby();
      "pair_start_together": test_start_together();
      "pair_start_alone_a": test_start_alone(SideA);
      "pair_start_alone_b": test_start_alone(SideB);
      "pair_sides_misset": test_sides_misset();
      "pair_ack_both": test_ack_both();
      "pair_commit": test_commit();
      "pair_tick_error": test_tick_error();
      default: pb_fail($sformatf("no test named %s", test_name));
    endcase
    end_test();
  end
