  // safety peer link of a pair

  localparam int unsigned PeerCoreCtrl = 13;
  localparam int unsigned PeerCoreMap = 14;
  localparam int unsigned PeerCoreWdog = 15;
  localparam int unsigned PeerCoreTxId = 16;
  localparam int unsigned PeerCoreRxId = 17;

  localparam logic [31:0] PeerHubId = 32'h0000_CAFE;
  localparam logic [31:0] PeerRemoteId = 32'h0000_BEEF;
  localparam logic [31:0] PeerCtrlEnable = 32'h0000_0301;
  localparam logic [31:0] PeerCtrlTrip = 32'h0000_0303;
  localparam logic [31:0] PeerWdogUs = 32'd20_000;
  localparam int unsigned PeerTripBit = 9;

  // Entry 0 targets a group the demand energizes and de-energizes it while the link is not OK.
  // Entry 1 is disabled, so the pattern the remote sends in word 1 shows in the held word only.
  localparam int unsigned PeerMappedGroup = 5;
  localparam int unsigned PeerHeldGroup = 6;
  localparam int unsigned PeerTxGroup0 = 7;
  localparam int unsigned PeerTxGroup1 = 8;
  localparam logic [31:0] PeerWord1 = 32'h5A5A_F00F;
  localparam int unsigned PeerReadyCycles = 24;

  bit peer_watch = 1'b0;
  logic [NumOutputs-1:0] peer_watch_plant;

  function automatic logic [31:0] peer_map(bit deenergize);
    return {3'b0, 5'(PeerTxGroup1), 3'b0, 5'(PeerTxGroup0), 1'b0, 7'(PeerHeldGroup), 1'b0,
            deenergize, 1'b1, 5'(PeerMappedGroup)};
  endfunction

  // followed outputs, from the test's chosen point on, must hold while no trip is expected
  always @(posedge clk_ref) begin
    if (peer_watch && !trip_allowed && (plant !== peer_watch_plant || !plant_enable)) begin
      pb_fail($sformatf("followed outputs changed, %0d of them, enable %0b",
                        $countones(plant ^ peer_watch_plant), plant_enable));
      peer_watch_plant = plant;
    end
  end

  task automatic peer_watch_start();
    peer_watch_plant = plant;
    peer_watch = 1'b1;
    if (plant[32*PeerMappedGroup+:32] == '0) pb_fail("the peer-mapped group is not energized");
  endtask

  task automatic peer_commit_side(int unsigned side);
    for (int i = PeerCoreCtrl; i <= PeerCoreRxId; i++) begin
      reg_write(side, ery_tb_pkg::RegCoreShadow + 16'(4 * i), core_words[i]);
    end
    reg_write(side, ery_tb_pkg::RegCoreCrc, core_crc());
    reg_write(side, ery_tb_pkg::RegCommitCtrl, 32'h1);
  endtask

  task automatic peer_commit(logic [31:0] ctrl, logic [31:0] map);
    core_words[PeerCoreCtrl] = ctrl;
    core_words[PeerCoreMap] = map;
    core_words[PeerCoreWdog] = PeerWdogUs;
    core_words[PeerCoreTxId] = PeerHubId;
    core_words[PeerCoreRxId] = PeerRemoteId;
    fork
      peer_commit_side(SideA);
      peer_commit_side(SideB);
    join
    $display("%0d: peer link committed, PEER_CTRL %08h PEER_MAP %08h", ref_clock, ctrl, map);
    wait_cycles(3);
    for (int s = 0; s < NumSides; s++) begin
      reg_check(s, "COMMIT_STATUS core", ery_tb_pkg::RegCommitStatus, 32'h4, 32'hF);
      reg_check(s, "PEER_CTRL active", ery_tb_pkg::RegCoreActive + 16'(4 * PeerCoreCtrl), ctrl);
    end
  endtask

  // The link is enabled first with the loss ignored, so that STARTUP neither trips the primary
  // nor de-energizes the mapped group, and both are set once the link is OK at both ends.
  task automatic peer_bring_up();
    logic [31:0] status;
    u_peer.send_id = PeerRemoteId;
    u_peer.expect_id = PeerHubId;
    u_peer.wdog_us = PeerWdogUs;
    u_peer.word[0] = '1;
    u_peer.word[1] = PeerWord1;
    u_peer.start();
    peer_commit(PeerCtrlEnable, peer_map(1'b0));
    status = '0;
    for (int i = 0; i < 40 && !(status[1:0] == PEER_OK && u_peer.state == PEER_OK); i++) begin
      wait_clocks(core_words[CorePeriod] / 4);
      reg_read(SideA, ery_tb_peer_pkg::RegPeerStatus, status);
    end
    if (status[1:0] != PEER_OK || u_peer.state != PEER_OK) begin
      pb_fail($sformatf("peer link not up: side A state %0d, remote %s", status[1:0],
                        u_peer.state.name()));
    end
    peer_commit(PeerCtrlTrip, peer_map(1'b1));
    wait_ready(SideB, ReadyCycles);
    $display("%0d: peer link OK, lost link trips and de-energizes group %0d", ref_clock,
             PeerMappedGroup);
  endtask

  // the link of a hub as the primary or a mirroring standby has it
  task automatic peer_check_hub(int unsigned side, string when);
    logic [31:0] data;
    string name;
    name = {"peer ", when, ": "};
    reg_check(side, {name, "PEER_STATUS state"}, ery_tb_peer_pkg::RegPeerStatus, PEER_OK, 32'h3);
    reg_check(side, {name, "TRIP_PRESENT peer"}, ery_tb_pkg::RegTripPresent, 32'h0,
              32'h1 << PeerTripBit);
    reg_check(side, {name, "TRIP_CAUSE peer"}, ery_tb_pkg::RegTripCause, 32'h0,
              32'h1 << PeerTripBit);
    reg_check(side, {name, "PEER_APPLIED0"}, ery_tb_peer_pkg::RegPeerApplied, 32'hFFFF_FFFF);
    reg_check(side, {name, "PEER_APPLIED1"}, ery_tb_peer_pkg::RegPeerApplied + 16'h4,
              32'hFFFF_FFFF);
    reg_check(side, {name, "PEER_HELD0"}, ery_tb_peer_pkg::RegPeerHeld, 32'hFFFF_FFFF);
    reg_check(side, {name, "PEER_HELD1"}, ery_tb_peer_pkg::RegPeerHeld + 16'h4, PeerWord1);
    reg_check(side, {name, "PEER_ERR_LEN"}, ery_tb_peer_pkg::RegPeerErrLen, 32'h0);
    reg_check(side, {name, "PEER_ERR_CHECK"}, ery_tb_peer_pkg::RegPeerErrCheck, 32'h0);
    reg_check(side, {name, "PEER_ERR_SEQ"}, ery_tb_peer_pkg::RegPeerErrSeq, 32'h0);
    reg_read(side, ery_tb_peer_pkg::RegPeerValid, data);
    if (data == 0) pb_fail($sformatf("side %s %s: no valid peer telegram counted", side_name(side), when));
  endtask

  task automatic peer_check_remote(int unsigned epoch, int unsigned relearns, string when);
    if (u_peer.state != PEER_OK || u_peer.left_ok != 0) begin
      pb_fail($sformatf("peer %s: remote link %s, left OK %0d times", when, u_peer.state.name(),
                        u_peer.left_ok));
    end
    if (u_peer.last_epoch != 8'(epoch)) begin
      pb_fail($sformatf("peer %s: remote took epoch byte %0d last, expected %0d", when,
                        u_peer.last_epoch, epoch));
    end
    if (u_peer.relearns != relearns) begin
      pb_fail($sformatf("peer %s: remote relearned %0d times, expected %0d", when, u_peer.relearns,
                        relearns));
    end
    if (u_peer.epoch_drops != 0 || u_peer.expiries != 0) begin
      pb_fail($sformatf("peer %s: remote dropped %0d telegrams for their epoch, %0d expiries", when,
                        u_peer.epoch_drops, u_peer.expiries));
    end
  endtask

  // the cross-trip words the remote must get from the local groups while the demand is held
  task automatic peer_expect_cross();
    u_peer.cross_expected[0] = demand_word(demand_frozen, PeerTxGroup0);
    u_peer.cross_expected[1] = demand_word(demand_frozen, PeerTxGroup1);
    u_peer.cross_check = 1'b1;
  endtask

  task automatic peer_report();
    $display("remote solver: %0d built, %0d taken from A, %0d from B, %0d valid, %0d relearns, %0d dropped for epoch, %0d cross-trip checked, %0d errors",
             u_peer.built, u_peer.telegrams[SideA], u_peer.telegrams[SideB], u_peer.valid,
             u_peer.relearns, u_peer.epoch_drops, u_peer.cross_checked, u_peer.check_errors);
    if (!u_peer.ever_ok) pb_fail("remote solver link never OK");
  endtask

  task automatic test_peer_ready();
    logic [31:0] status;
    logic [31:0] seq_a;
    logic [31:0] seq_b;
    int unsigned sent_b;
    int unsigned valid_b;
    logic [31:0] data;
    pair_start();
    peer_bring_up();
    freeze_demand();
    peer_expect_cross();
    peer_watch_start();
    sent_b = u_peer.telegrams[SideB];
    reg_read(SideB, ery_tb_peer_pkg::RegPeerValid, valid_b);

    for (int i = 0; i < PeerReadyCycles; i++) begin
      wait_cycles(1);
      reg_read(SideB, RegPairStatus, status);
      if (!status[PsReady]) pb_fail($sformatf("standby not ready %0d cycles after the peer link came up", i + 1));
      expect_tripped(SideA, 1'b0);
      expect_tripped(SideB, 1'b0);
      reg_check(SideB, "TRIP_PRESENT peer", ery_tb_pkg::RegTripPresent, 32'h0, 32'h1 << PeerTripBit);
      reg_check(SideB, "PEER_STATUS state", ery_tb_peer_pkg::RegPeerStatus, PEER_OK, 32'h3);
    end
    peer_check_hub(SideA, "primary");
    peer_check_hub(SideB, "standby");
    peer_check_remote(1, 0, "standing by");
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);

    // the standby takes the remote's telegrams, sends none and mirrors the sequence
    if (u_peer.telegrams[SideB] != sent_b) pb_fail("the standby sent peer telegrams");
    reg_read(SideB, ery_tb_peer_pkg::RegPeerValid, data);
    if (data - valid_b < (PeerReadyCycles * core_words[CorePeriod]) / u_peer.period - 1) begin
      pb_fail($sformatf("standby counted %0d valid peer telegrams in %0d cycles", data - valid_b,
                        PeerReadyCycles));
    end
    reg_read(SideA, ery_tb_peer_pkg::RegPeerTxSeq, seq_a);
    reg_read(SideB, ery_tb_peer_pkg::RegPeerTxSeq, seq_b);
    if (seq_a - seq_b > 1 && seq_b - seq_a > 1) begin
      pb_fail($sformatf("standby's next peer sequence %0d, primary's %0d", seq_b, seq_a));
    end
    peer_watch = 1'b0;
    peer_report();
    report_takeover(0);
  endtask

  task automatic peer_handover(int unsigned from, int unsigned epoch_from, int unsigned epoch_to,
                               int unsigned relearns);
    int unsigned to;
    int unsigned sent_from;
    to = 1 - from;
    u_model.expect_next(from, ROLE_STANDBY, epoch_from);
    u_model.expect_next(from, ROLE_STANDBY, epoch_to);
    u_model.expect_next(to, ROLE_PRIMARY, epoch_to);
    reg_write(from, RegPairCmd, 32'h1);
    wait_role(to, 4, $sformatf("PRIMARY/%0d after the handover", epoch_to));
    wait_role(from, 4, $sformatf("STANDBY/%0d after the handover", epoch_to));
    sent_from = u_peer.telegrams[from];
    wait_cycles(3);
    if (u_peer.telegrams[from] != sent_from) begin
      pb_fail($sformatf("side %s sent peer telegrams after its release", side_name(from)));
    end
    if (u_peer.telegrams[to] == 0) pb_fail($sformatf("side %s sent no peer telegram as PRIMARY", side_name(to)));
    expect_tripped(from, 1'b0);
    expect_tripped(to, 1'b0);
    peer_check_hub(to, "new primary");
    peer_check_hub(from, "released");
    peer_check_remote(epoch_to, relearns, "after the handover");
  endtask

  task automatic test_peer_handover();
    pair_start();
    peer_bring_up();
    freeze_demand();
    peer_expect_cross();
    peer_watch_start();
    peer_handover(SideA, 1, 2, 1);
    wait_ready(SideA, ReadyCycles);
    peer_handover(SideB, 2, 3, 2);
    wait_ready(SideB, ReadyCycles);
    expect_pair_status(SideA, ROLE_PRIMARY, 3);
    expect_pair_status(SideB, ROLE_STANDBY, 3);
    peer_watch = 1'b0;
    peer_report();
    report_takeover(2);
  endtask

  // The primary's clock stops on odd seeds and its reset is held on even ones. A reset
  // de-energizes its enable pair, so that run expects the plant tripped and the new primary
  // tripped by its readback check until it is acknowledged.
  task automatic test_peer_primary_loss();
    bit by_reset;
    by_reset = seed % 2 == 0;
    pair_start();
    peer_bring_up();
    freeze_demand();
    peer_expect_cross();
    peer_watch_start();
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    if (by_reset) begin
      trip_allowed = 1'b1;
      rst_n[SideA] = 1'b0;
      $display("%0d: reset of side A held", ref_clock);
    end else begin
      stop_clock(SideA);
    end
    wait_role(SideB, 10, "PRIMARY/2 after the loss of A");
    wait_cycles(3);
    if (u_peer.telegrams[SideB] == 0) pb_fail("side B sent no peer telegram as PRIMARY");
    peer_check_remote(2, 1, "after the takeover");

    // The outputs that the reset de-energized show in the readback of the standby's next frame,
    // well before its pair watchdog expires, so B latches TC_PAIR as a standby and its takeover
    // counts as one while not ready.
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, by_reset ? 32'h0001_0000 : 32'h0000_0001);

    if (by_reset) begin
      expect_tripped(SideB, 1'b1);
      reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
                32'h1 << TcPairBit);
      if (plant_enable && plant != '0) pb_fail("plant energized after the reset of the primary");
      acknowledge(SideB);
      u_model.release_plant();
      wait_cycles(3);
      trip_allowed = 1'b0;
      if (!plant_enable || followed_side != SideB) pb_fail("plant not energized from side B after the acknowledge");
      if (plant != peer_watch_plant) pb_fail("plant after the acknowledge differs from before the loss");
    end else begin
      expect_tripped(SideB, 1'b0);
      reg_check(SideB, "TRIP_CAUSE pair bits", ery_tb_pkg::RegTripCause, 32'h0,
                32'h1 << TcPairBit | 32'h1 << TcPairPrimaryBit);
    end
    peer_check_hub(SideB, "new primary");
    wait_cycles(4);
    peer_check_remote(2, 1, "four cycles later");
    peer_watch = 1'b0;
    peer_report();
    report_takeover(1);
  endtask
