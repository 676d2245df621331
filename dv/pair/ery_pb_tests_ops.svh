  // pairing window registers not named in the package
  localparam logic [15:0] PairTickCorrAddr = RegPairWindow + 16'h1C;
  localparam logic [15:0] PairUnmatchedAddr = RegPairWindow + 16'h28;
  localparam logic [15:0] PairCommitAddr = RegPairWindow + 16'h30;
  localparam logic [15:0] PairValidAddr = RegPairWindow + 16'h4C;
  localparam logic [15:0] PairErrLenAddr = RegPairWindow + 16'h50;
  localparam logic [15:0] PairErrCheckAddr = RegPairWindow + 16'h54;
  localparam logic [15:0] PairErrSeqAddr = RegPairWindow + 16'h58;

  localparam int unsigned CorePosttrip = 7;
  localparam int unsigned TcResetBit = 8;
  localparam int unsigned StatusConfirmRefusedCause = 9;
  localparam int unsigned IrqCommitRejected = 5;
  localparam int unsigned PairLinkOk = 2;

  // fault kinds of the link model
  localparam int unsigned FaultLoss = 0;
  localparam int unsigned FaultCorrupt = 1;
  localparam int unsigned FaultRepeat = 2;

  function automatic string fault_name(int unsigned kind);
    case (kind)
      FaultLoss: return "lost";
      FaultCorrupt: return "corrupted";
      default: return "repeated";
    endcase
  endfunction

  function automatic int unsigned fault_count(int unsigned from, int unsigned kind);
    if (from == SideA) begin
      case (kind)
        FaultLoss: return u_link_ab.lost;
        FaultCorrupt: return u_link_ab.corrupted;
        default: return u_link_ab.repeated;
      endcase
    end
    case (kind)
      FaultLoss: return u_link_ba.lost;
      FaultCorrupt: return u_link_ba.corrupted;
      default: return u_link_ba.repeated;
    endcase
  endfunction

  function automatic logic [31:0] core_crc_posttrip(logic [31:0] posttrip);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < PairCoreWords; i++) begin
      crc = crc32c_next(crc, i == CorePosttrip ? posttrip : core_words[i]);
    end
    return ~crc;
  endfunction

  // resets

  // The first access is started from the clock edge on which the domain leaves reset, so its
  // setup phase is the first clock out of reset.
  task automatic leave_reset(int unsigned side);
    logic [31:0] data;
    @(negedge clk[side]);
    rst_n[side] = 1'b1;
    repeat (2) @(posedge clk[side]);
    if (side == SideA) g_hub[0].u_apb.start_now = 1'b1;
    else g_hub[1].u_apb.start_now = 1'b1;
    reg_read(side, RegPairStatus, data);
    $display("%0d: side %s out of reset, PAIR_STATUS %08h in its first clock", ref_clock,
             side_name(side), data);
    if (data[7:0] !== {5'b0, 1'(side_strap[side]), 2'(ROLE_ALONE)}) begin
      pb_fail($sformatf("side %s PAIR_STATUS %08h in the first clock after reset", side_name(side),
                        data));
    end
    reg_check(side, "TRIP_CAUSE after reset", ery_tb_pkg::RegTripCause, 32'h101, 32'hFFF);
  endtask

  task automatic hold_reset(int unsigned side, longint unsigned clocks);
    $display("%0d: side %s reset for %0d clocks", ref_clock, side_name(side), clocks);
    rst_n[side] = 1'b0;
    u_model.highest_epoch[side] = 0;
    wait_clocks(clocks);
    leave_reset(side);
  endtask

  // small register helpers

  task automatic link_errors(int unsigned side, output int unsigned count);
    logic [31:0] length;
    logic [31:0] check;
    logic [31:0] sequence_errors;
    reg_read(side, PairErrLenAddr, length);
    reg_read(side, PairErrCheckAddr, check);
    reg_read(side, PairErrSeqAddr, sequence_errors);
    count = length[15:0] + length[31:16] + check[15:0] + check[31:16] + sequence_errors[15:0];
  endtask

  task automatic link_state(int unsigned side, output logic [1:0] state);
    logic [31:0] status;
    reg_read(side, RegPairStatus, status);
    state = status[7:6];
  endtask

  task automatic try_acknowledge(int unsigned side, output logic [31:0] status);
    reg_write(side, ery_tb_pkg::RegAckArm, ery_tb_pkg::AckArmKey);
    reg_write(side, ery_tb_pkg::RegAckConfirm, ery_tb_pkg::AckConfirmKey);
    reg_read(side, ery_tb_pkg::RegStatus, status);
  endtask

  // polls readiness for a number of clocks and fails at the first poll that differs
  task automatic hold_ready(int unsigned side, longint unsigned clocks, bit ready, string what);
    logic [31:0] status;
    longint unsigned deadline;
    deadline = ref_clock + clocks;
    while (ref_clock < deadline) begin
      reg_read(side, RegPairStatus, status);
      if (status[PsReady] != ready) begin
        pb_fail($sformatf("side %s %s ready while %s", side_name(side), ready ? "not" : "", what));
        show_hub(side);
        return;
      end
      wait_clocks(core_words[CorePeriod] / 8);
    end
  endtask

  task automatic wait_link_ok(int unsigned side, int unsigned cycles);
    logic [1:0] state;
    for (int i = 0; i < 4 * cycles; i++) begin
      link_state(side, state);
      if (state == PairLinkOk) return;
      wait_clocks(core_words[CorePeriod] / 4);
    end
    pb_fail($sformatf("side %s: pair link not OK within %0d cycles", side_name(side), cycles));
  endtask

  task automatic handover(int unsigned from, int unsigned epoch);
    int unsigned to;
    int unsigned claim;
    to = 1 - from;
    claim = next_claim(to, epoch);
    u_model.expect_next(from, ROLE_STANDBY, epoch);
    u_model.expect_next(from, ROLE_STANDBY, claim);
    u_model.expect_next(to, ROLE_PRIMARY, claim);
    reg_write(from, RegPairCmd, 32'h1);
    wait_role(to, 4, $sformatf("PRIMARY/%0d after the handover", claim));
    wait_role(from, 4, $sformatf("STANDBY/%0d after the handover", claim));
    wait_cycles(2);
    expect_tripped(from, 1'b0);
    expect_tripped(to, 1'b0);
  endtask

  // configuration as pair_start sets it, before either hub leaves reset
  task automatic start_setup();
    core_words[CorePairCtrl] = PairCtrlTest;
    core_words[CorePairLatency] = link_latency;
    u_om.hold_clocks = takeover_bound() + 64;
    trip_allowed = 1'b1;
    wait_clocks(8);
  endtask

  task automatic wait_voting(int unsigned side);
    logic [31:0] data;
    for (int i = 0; i < 4 * StartCycles; i++) begin
      reg_read(side, ery_tb_pkg::RegVoting, data);
      if (data[3:0] != 0) return;
      wait_clocks(core_words[CorePeriod] / 4);
    end
    pb_fail($sformatf("side %s: no channel voting after start-up", side_name(side)));
    show_hub(side);
  endtask

  // a noisy pair link

  // One fault of the given kind on the next telegram from one side. The receiver counts it once,
  // and a fault on the telegrams to the standby clears its readiness.
  task automatic link_fault(int unsigned from, int unsigned kind);
    int unsigned to;
    int unsigned errors_before;
    int unsigned errors_after;
    int unsigned count;
    longint unsigned deadline;
    logic [31:0] status;
    to = 1 - from;
    link_errors(to, errors_before);
    count = fault_count(from, kind);
    case (kind)
      FaultLoss: link_loss_pct[from] = 100;
      FaultCorrupt: link_corrupt_pct[from] = 100;
      default: link_repeat_pct[from] = 100;
    endcase
    deadline = ref_clock + 2 * core_words[CorePeriod];
    while (fault_count(from, kind) == count && ref_clock < deadline) @(posedge clk_ref);
    link_loss_pct[from] = 0;
    link_corrupt_pct[from] = 0;
    link_repeat_pct[from] = 0;
    if (fault_count(from, kind) == count) begin
      pb_fail($sformatf("no telegram from side %s within two cycles", side_name(from)));
      return;
    end
    $display("%0d: telegram from side %s %s", ref_clock, side_name(from), fault_name(kind));

    // a lost telegram shows at the next one, as a sequence gap
    deadline = ref_clock + 3 * core_words[CorePeriod];
    errors_after = errors_before;
    while (errors_after == errors_before && ref_clock < deadline) begin
      wait_clocks(2048);
      link_errors(to, errors_after);
    end
    if (errors_after == errors_before) pb_fail($sformatf("side %s counted no invalid telegram", side_name(to)));

    if (u_model.role_of(to) == ROLE_STANDBY) begin
      reg_check(to, "PAIR_STATUS ready after an invalid telegram", RegPairStatus, 32'h0,
                32'h1 << PsReady);
    end else begin
      // the primary's link is not OK, so a handover is refused
      reg_write(to, RegPairCmd, 32'h1);
      reg_read(to, RegPairStatus, status);
      if (!status[PsRefused] || status[7:6] == PairLinkOk) begin
        pb_fail($sformatf("side %s: PAIR_STATUS %08h after an invalid status telegram",
                          side_name(to), status));
      end
    end

    wait_cycles(2);
    link_errors(to, errors_after);
    if (errors_after != errors_before + 1) begin
      pb_fail($sformatf("side %s counted %0d invalid telegrams for one %s telegram",
                        side_name(to), errors_after - errors_before, fault_name(kind)));
    end
  endtask

  task automatic test_link_noise();
    int unsigned jitter;
    int unsigned first;
    logic [31:0] data;
    pair_start();
    jitter = (seed % 2 == 1) ? 96 : 192;
    link_jitter[SideA] = jitter;
    link_jitter[SideB] = jitter;
    $display("%0d: pair link jitter of %0d clocks both ways", ref_clock, jitter);

    // readiness and a handover under jitter
    wait_cycles(6);
    reg_check(SideB, "PAIR_STATUS locked and ready", RegPairStatus,
              32'h1 << PsLocked | 32'h1 << PsReady, 32'h1 << PsLocked | 32'h1 << PsReady);
    handover(SideA, 1);
    wait_ready(SideA, ReadyCycles);

    // single faults, first on the status telegrams to the primary, then on the decision telegrams
    first = seed % 3;
    for (int i = 0; i < 3; i++) begin
      link_fault(SideA, (first + i) % 3);
      wait_link_ok(SideB, 8);
    end
    hold_ready(SideA, 2 * core_words[CorePeriod], 1'b1, "the primary's link recovers");
    for (int i = 0; i < 3; i++) begin
      link_fault(SideB, (first + i) % 3);
      wait_ready(SideA, ReadyCycles);
      if (u_model.role_of(SideA) != ROLE_STANDBY || u_model.role_of(SideB) != ROLE_PRIMARY) begin
        pb_fail($sformatf("roles changed after one %s decision telegram",
                          fault_name((first + i) % 3)));
        show_hub(SideA);
        show_hub(SideB);
        end_test();
      end
    end

    expect_pair_status(SideA, ROLE_STANDBY, 2);
    expect_pair_status(SideB, ROLE_PRIMARY, 2);
    expect_tripped(SideA, 1'b0);
    expect_tripped(SideB, 1'b0);
    reg_read(SideA, PairUnmatchedAddr, data);
    $display("side A: %0d cycles not matched, %0d voted alone", data[15:0], data[31:16]);
    reg_check(SideA, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0);
    report_takeover(1);
  endtask

  // reset of one hub in mid-traffic

  task automatic test_reset_standby();
    logic [31:0] refusals;
    logic [1:0] state;
    longint unsigned deadline;
    pair_start();
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    u_model.expect_next(SideB, ROLE_ALONE, 0);
    u_model.expect_next(SideB, ROLE_STANDBY, 0);
    u_model.expect_next(SideB, ROLE_STANDBY, 1);
    reg_read(SideA, RegPairHandovers, refusals);
    hold_reset(SideB, 16 + $urandom_range(4000, 0));

    // the primary keeps the plant, its link fails within the round-trip limit
    deadline = ref_clock + 6 * core_words[CorePeriod];
    state = PairLinkOk;
    while (state == PairLinkOk && ref_clock < deadline) begin
      wait_clocks(core_words[CorePeriod] / 4);
      link_state(SideA, state);
    end
    if (state == PairLinkOk) pb_fail("side A: pair link still OK after the reset of B");
    reg_write(SideA, RegPairCmd, 32'h1);
    reg_check(SideA, "PAIR_STATUS refused", RegPairStatus, 32'h1 << PsRefused, 32'h1 << PsRefused);
    reg_check(SideA, "PAIR_HANDOVERS refused", RegPairHandovers, refusals + 32'h100, 32'hFF00);
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_tripped(SideA, 1'b0);

    configure(SideB);
    wait_role(SideB, 8, "STANDBY/1 after the reset of B");
    acknowledge(SideB);
    wait_ready(SideB, ReadyCycles);
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    expect_tripped(SideA, 1'b0);
    reg_check(SideA, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0);
    report_takeover(0);
  endtask

  // Odd seeds reset the primary for a moment, even seeds hold it in reset past the takeover
  // time. The returning hub is enabled again only after B has claimed, so that it learns epoch 2.
  task automatic test_reset_primary();
    logic [31:0] data;
    longint unsigned clocks;
    pair_start();
    freeze_demand();
    trip_allowed = 1'b1;
    wait_clocks($urandom_range(core_words[CorePeriod] - 1, 0));
    u_model.expect_next(SideA, ROLE_ALONE, 0);
    u_model.expect_next(SideB, ROLE_PRIMARY, 2);
    clocks = (seed % 2 == 1) ? 64 + $urandom_range(4000, 0) : takeover_bound() + core_words[CorePeriod];
    hold_reset(SideA, clocks);
    wait_role(SideB, 10, "PRIMARY/2 after the reset of A");
    wait_cycles(3);

    // both hubs end tripped, and the plant stays de-energized
    expect_tripped(SideA, 1'b1);
    expect_tripped(SideB, 1'b1);
    reg_check(SideB, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit,
              32'h1 << TcPairBit);
    reg_read(SideB, RegPairTakeovers, data);
    if (data[15:0] + data[31:16] != 1) pb_fail($sformatf("side B PAIR_TAKEOVERS %08h", data));
    if (plant_enable && plant != '0) pb_fail("plant energized after the reset of the primary");
    if (!following || followed_side != SideB) pb_fail("the output module does not follow side B");

    u_model.expect_next(SideA, ROLE_STANDBY, 0);
    u_model.expect_next(SideA, ROLE_STANDBY, 2);
    configure(SideA);
    wait_role(SideA, 8, "STANDBY/2 after the reset of A");

    acknowledge(SideB);
    u_model.release_plant();
    wait_cycles(3);
    if (!plant_enable || followed_side != SideB) pb_fail("plant not energized from side B after the acknowledge");
    acknowledge(SideA);
    wait_ready(SideA, ReadyCycles);
    trip_allowed = 1'b0;
    expect_pair_status(SideA, ROLE_STANDBY, 2);
    expect_pair_status(SideB, ROLE_PRIMARY, 2);
    report_takeover(1);
  endtask

  // starts

  // Both hubs leave reset together and commit pairing within half a cycle of each other, in an
  // order the seed picks. Side A claims epoch 1 whichever was first.
  task automatic test_start_together();
    int unsigned first;
    longint unsigned offset;
    start_setup();
    rst_n = '1;
    wait_clocks(64);
    u_model.expect_next(SideA, ROLE_STANDBY, 0);
    u_model.expect_next(SideA, ROLE_PRIMARY, 1);
    u_model.expect_next(SideB, ROLE_STANDBY, 0);
    u_model.expect_next(SideB, ROLE_STANDBY, 1);
    first = (seed % 2 == 1) ? SideA : SideB;
    offset = $urandom_range(core_words[CorePeriod] / 2, 0);
    $display("%0d: side %s commits pairing first, the other %0d clocks later", ref_clock,
             side_name(first), offset);
    configure(first);
    wait_clocks(offset);
    configure(1 - first);
    wait_role(SideA, 12, "PRIMARY/1 after the start");
    wait_role(SideB, 4, "STANDBY/1 after the start");
    if (!u_model.reached(SideA) || !u_model.reached(SideB)) end_test();

    wait_voting(SideA);
    reg_check(SideA, "TRIP_CAUSE reset and pair", ery_tb_pkg::RegTripCause,
              32'h1 << TcPairBit | 32'h1 << TcResetBit, 32'h1 << TcPairBit | 32'h1 << TcResetBit);
    reg_check(SideA, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
    reg_check(SideB, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0);
    acknowledge(SideA);
    u_model.release_plant();
    acknowledge(SideB);
    wait_ready(SideB, ReadyCycles);
    wait_cycles(2);
    if (!plant_enable || !following || followed_side != SideA) pb_fail("plant not energized from side A");
    trip_allowed = 1'b0;
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    report_takeover(0);
  endtask

  // One hub runs alone and claims; the other leaves reset many cycles later, follows the running
  // primary's epoch, and takes the plant over by a handover.
  task automatic test_start_alone(int unsigned first);
    int unsigned late;
    int unsigned epoch;
    int unsigned delay;
    late = 1 - first;
    epoch = next_claim(first, 0);
    start_setup();
    rst_n[first] = 1'b1;
    wait_clocks(64);
    u_model.expect_next(first, ROLE_STANDBY, 0);
    u_model.expect_next(first, ROLE_PRIMARY, epoch);
    configure(first);
    wait_role(first, 12, $sformatf("PRIMARY/%0d alone", epoch));
    if (!u_model.reached(first)) end_test();

    wait_voting(first);
    reg_check(first, "TRIP_CAUSE reset and pair", ery_tb_pkg::RegTripCause,
              32'h1 << TcPairBit | 32'h1 << TcResetBit, 32'h1 << TcPairBit | 32'h1 << TcResetBit);
    reg_check(first, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
    acknowledge(first);
    u_model.release_plant();
    wait_cycles(3);
    if (!plant_enable || !following || followed_side != first) begin
      pb_fail($sformatf("plant not energized from side %s", side_name(first)));
    end
    trip_allowed = 1'b0;

    delay = 8 + seed % 5;
    wait_cycles(delay);
    u_model.expect_next(late, ROLE_STANDBY, 0);
    u_model.expect_next(late, ROLE_STANDBY, epoch);
    $display("%0d: side %s leaves reset %0d cycles after the claim", ref_clock, side_name(late), delay);
    leave_reset(late);
    configure(late);
    wait_role(late, 8, $sformatf("STANDBY/%0d after the late start", epoch));
    acknowledge(late);
    wait_ready(late, ReadyCycles);
    expect_pair_status(first, ROLE_PRIMARY, epoch);
    expect_pair_status(late, ROLE_STANDBY, epoch);
    reg_check(late, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0);

    handover(first, epoch);
    report_takeover(1);
  endtask

  // Both hubs strapped to one side: each expects the other under its own sending ID, so every
  // telegram fails its CRC, the link never reaches OK, and both claim one epoch while not ready.
  task automatic test_sides_misset();
    int unsigned strap;
    int unsigned epoch;
    logic [31:0] data;
    strap = (seed % 2 == 1) ? SideA : SideB;
    side_strap[SideA] = 1'(strap);
    side_strap[SideB] = 1'(strap);
    epoch = next_claim(strap, 0);
    $display("both hubs strapped to side %s", side_name(strap));
    start_setup();
    rst_n = '1;
    wait_clocks(64);
    for (int s = 0; s < NumSides; s++) begin
      u_model.expect_next(s, ROLE_STANDBY, 0);
      u_model.expect_next(s, ROLE_PRIMARY, epoch);
    end
    fork
      configure(SideA);
      configure(SideB);
    join
    wait_role(SideA, 12, $sformatf("PRIMARY/%0d on side A", epoch));
    wait_role(SideB, 4, $sformatf("PRIMARY/%0d on side B", epoch));
    wait_cycles(4);

    for (int s = 0; s < NumSides; s++) begin
      reg_read(s, RegPairStatus, data);
      $display("side %s: PAIR_STATUS %08h", side_name(s), data);
      if (data[1:0] != ROLE_PRIMARY || data[2] != strap || data[7:6] == PairLinkOk || data[PsReady]) begin
        pb_fail($sformatf("side %s: PAIR_STATUS %08h with both hubs strapped alike", side_name(s), data));
      end
      reg_check(s, "PAIR_VALID", PairValidAddr, 32'h0);
      reg_read(s, PairErrCheckAddr, data);
      if (data[15:0] == 0) pb_fail($sformatf("side %s counted no CRC failure", side_name(s)));
      reg_check(s, "PAIR_TAKEOVERS", RegPairTakeovers, 32'h0001_0000);
      expect_tripped(s, 1'b1);
      reg_check(s, "TRIP_CAUSE pair", ery_tb_pkg::RegTripCause, 32'h1 << TcPairBit, 32'h1 << TcPairBit);
    end
    if (plant_enable && plant != '0) pb_fail("plant energized with both hubs strapped alike");
    report_takeover(0);
  endtask

  // An acknowledge on both hubs after a trip of the primary. The standby's own acknowledge is
  // refused while the primary shows the trip, and only the primary's releases the plant.
  task automatic test_ack_both();
    logic [31:0] status_a;
    logic [31:0] status_b;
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

    if (seed % 2 == 1) begin
      try_acknowledge(SideB, status_b);
      wait_cycles(2);
      if (plant_enable && plant != '0) pb_fail("plant energized after the acknowledge of the standby");
      u_model.release_plant();
      try_acknowledge(SideA, status_a);
    end else begin
      u_model.release_plant();
      fork
        try_acknowledge(SideA, status_a);
        try_acknowledge(SideB, status_b);
      join
    end
    $display("%0d: STATUS after the acknowledge, A %08h, B %08h", ref_clock, status_a, status_b);
    if (status_a[0]) pb_fail("side A still tripped after its acknowledge");
    if (!status_b[0] || !status_b[StatusConfirmRefusedCause]) begin
      pb_fail("side B took its acknowledge while the primary was tripped");
    end

    // B keeps its latched trip once A is released, and is not ready until acknowledged
    wait_cycles(3);
    if (!plant_enable || !following || followed_side != SideA) pb_fail("plant not energized from side A");
    reg_check(SideB, "TRIP_PRESENT pair primary", ery_tb_pkg::RegTripPresent, 32'h0,
              32'h1 << TcPairPrimaryBit);
    expect_tripped(SideB, 1'b1);
    reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h0, 32'h1 << PsReady);
    reg_check(SideA, "PAIR_STATUS other tripped", RegPairStatus, 32'h1 << PsOtherTripped,
              32'h1 << PsOtherTripped);
    acknowledge(SideB);
    wait_ready(SideB, ReadyCycles);
    trip_allowed = 1'b0;
    expect_tripped(SideA, 1'b0);
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);
    report_takeover(0);
  endtask

  // configuration commits while paired

  task automatic commit_posttrip(int unsigned side, logic [31:0] value);
    reg_write(side, ery_tb_pkg::RegCoreShadow + 16'(4 * CorePosttrip), value);
    reg_write(side, ery_tb_pkg::RegCoreCrc, core_crc_posttrip(value));
    reg_write(side, ery_tb_pkg::RegCommitCtrl, 32'h1);
    $display("%0d: side %s commits POSTTRIP_RECORDS %0d", ref_clock, side_name(side), value);
  endtask

  task automatic active_posttrip(int unsigned side, output logic [31:0] value);
    reg_read(side, ery_tb_pkg::RegCoreActive + 16'(4 * CorePosttrip), value);
  endtask

  // Waits for the value to become active on the given hubs and returns the clock each took it.
  // The standby's swap must come at the boundary of the primary's cycle, so within half a cycle.
  task automatic await_swap(logic [31:0] value, int unsigned cycles, bit check_a, bit check_b,
                            bit ready_b);
    longint unsigned taken[NumSides];
    longint unsigned deadline;
    logic [31:0] data;
    bit want[NumSides];
    want[SideA] = check_a;
    want[SideB] = check_b;
    taken = '{default: 0};
    deadline = ref_clock + longint'(cycles) * core_words[CorePeriod];
    while (ref_clock < deadline && ((want[SideA] && taken[SideA] == 0) || (want[SideB] && taken[SideB] == 0))) begin
      for (int s = 0; s < NumSides; s++) begin
        if (want[s] && taken[s] == 0) begin
          active_posttrip(s, data);
          if (data == value) taken[s] = ref_clock;
        end
      end
      if (ready_b) begin
        reg_read(SideB, RegPairStatus, data);
        if (!data[PsReady]) begin
          pb_fail("side B not ready while its commit waits for the primary's");
          ready_b = 1'b0;
        end
      end
      wait_clocks(1000);
    end
    for (int s = 0; s < NumSides; s++) begin
      if (want[s] && taken[s] == 0) begin
        pb_fail($sformatf("side %s: POSTTRIP_RECORDS %0d not active within %0d cycles",
                          side_name(s), value, cycles));
      end
    end
    if (want[SideA] && want[SideB] && taken[SideA] != 0 && taken[SideB] != 0) begin
      $display("%0d: swapped on A at %0d, on B at %0d", ref_clock, taken[SideA], taken[SideB]);
      if (taken[SideB] + core_words[CorePeriod] / 2 < taken[SideA] ||
          taken[SideA] + core_words[CorePeriod] / 2 < taken[SideB]) begin
        pb_fail("the hubs swapped the core bank at the boundaries of different cycles");
      end
    end
  endtask

  task automatic expect_committed(int unsigned side);
    reg_check(side, "COMMIT_STATUS core", ery_tb_pkg::RegCommitStatus, 32'h4, 32'hF);
    reg_check(side, "PAIR_COMMIT waiting", PairCommitAddr, 32'h0, 32'h7);
  endtask

  // the standby's commit before, with and after the primary's, then one the primary never makes
  task automatic commit_in_order();
    logic [31:0] data;
    longint unsigned start;
    longint unsigned rejected;
    int unsigned waited;

    commit_posttrip(SideB, 65);
    wait_cycles(2);
    reg_check(SideB, "COMMIT_STATUS core waiting", ery_tb_pkg::RegCommitStatus, 32'h2, 32'h3);
    reg_check(SideB, "PAIR_COMMIT waiting", PairCommitAddr, 32'h1, 32'h7);
    active_posttrip(SideB, data);
    if (data != 64) pb_fail("side B swapped its bank without the primary");
    reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h1 << PsReady, 32'h1 << PsReady);
    commit_posttrip(SideA, 65);
    await_swap(65, 3, 1'b1, 1'b1, 1'b1);
    expect_committed(SideA);
    expect_committed(SideB);

    fork
      commit_posttrip(SideA, 66);
      commit_posttrip(SideB, 66);
    join
    await_swap(66, 3, 1'b1, 1'b1, 1'b1);
    expect_committed(SideA);
    expect_committed(SideB);
    hold_ready(SideB, core_words[CorePeriod], 1'b1, "both committed together");

    commit_posttrip(SideA, 67);
    await_swap(67, 3, 1'b1, 1'b0, 1'b0);
    wait_cycles(2);
    reg_check(SideB, "PAIR_STATUS ready and configuration equal", RegPairStatus, 32'h0,
              32'h1 << PsReady | 32'h1 << 5);
    commit_posttrip(SideB, 67);
    await_swap(67, 3, 1'b0, 1'b1, 1'b0);
    expect_committed(SideB);
    wait_ready(SideB, ReadyCycles);
    reg_check(SideB, "PAIR_STATUS configuration equal", RegPairStatus, 32'h1 << 5, 32'h1 << 5);

    // rejected after PAIR_CTRL bits 31:24 boundaries, and the bank unlocks
    commit_posttrip(SideB, 68);
    start = ref_clock;
    rejected = 0;
    waited = 0;
    while (rejected == 0 && ref_clock < start + 24 * longint'(core_words[CorePeriod])) begin
      wait_clocks(core_words[CorePeriod] / 4);
      reg_read(SideB, ery_tb_pkg::RegCommitStatus, data);
      if (data[1:0] == 0) begin
        rejected = ref_clock;
      end else begin
        reg_read(SideB, PairCommitAddr, data);
        if (data[15:8] > waited) waited = data[15:8];
        reg_read(SideB, RegPairStatus, data);
        if (!data[PsReady]) pb_fail("side B not ready while a commit the primary never makes waits");
      end
    end
    $display("measured rejection of a commit the primary never made: %0d clocks (%0d.%02d cycles) after the request, %0d boundaries waited at most",
             rejected - start, (rejected - start) / core_words[CorePeriod],
             ((rejected - start) % core_words[CorePeriod]) * 100 / core_words[CorePeriod], waited);
    if (rejected == 0) begin
      pb_fail("side B never rejected its commit");
    end else if (rejected - start < 15 * longint'(core_words[CorePeriod]) ||
                 rejected - start > 18 * longint'(core_words[CorePeriod])) begin
      pb_fail($sformatf("side B rejected after %0d clocks, %0d boundaries expected",
                        rejected - start, PairCtrlTest[31:24]));
    end
    reg_check(SideB, "COMMIT_STATUS core rejected", ery_tb_pkg::RegCommitStatus, 32'h8, 32'hF);
    reg_check(SideB, "PAIR_COMMIT rejection", PairCommitAddr, 32'h10, 32'h77);
    reg_check(SideB, "IRQ_STATUS commit", ery_tb_pkg::RegIrqStatus, 32'h1 << IrqCommitRejected,
              32'h1 << IrqCommitRejected);
    reg_write(SideB, ery_tb_pkg::RegCoreShadow + 16'(4 * CorePosttrip), 32'd67);
    active_posttrip(SideB, data);
    if (data != 67) pb_fail($sformatf("side B POSTTRIP_RECORDS %0d after the rejection", data));
    reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h1 << PsReady, 32'h1 << PsReady);
  endtask

  // the standby's commit waits, and the telegram that announces the primary's swap is lost
  task automatic commit_announce_lost();
    int unsigned decisions;
    commit_posttrip(SideB, 69);
    wait_cycles(1);
    decisions = u_model.telegrams[SideA][0];
    while (u_model.telegrams[SideA][0] == decisions) wait_clocks(64);
    u_link_ab.drop_next(TgDecision, 1);
    commit_posttrip(SideA, 69);
    await_swap(69, 2, 1'b1, 1'b0, 1'b0);
    await_swap(69, PairCtrlTest[31:24] - 2, 1'b0, 1'b1, 1'b0);
    if (u_link_ab.dropped_by_type != 1) pb_fail("the announcing telegram was not dropped");
    expect_committed(SideB);
    wait_ready(SideB, ReadyCycles);
    expect_pair_status(SideA, ROLE_PRIMARY, 1);
    expect_pair_status(SideB, ROLE_STANDBY, 1);
  endtask

  // different commits on the two hubs leave the standby unready until it commits the primary's
  task automatic commit_mismatch();
    logic [31:0] data;
    longint unsigned start;
    fork
      commit_posttrip(SideA, 70);
      commit_posttrip(SideB, 71);
    join
    await_swap(70, 3, 1'b1, 1'b0, 1'b0);
    wait_cycles(2);
    reg_check(SideB, "PAIR_STATUS ready and configuration equal", RegPairStatus, 32'h0,
              32'h1 << PsReady | 32'h1 << 5);
    start = ref_clock;
    data = 32'h2;
    while (data[1:0] != 0 && ref_clock < start + 24 * longint'(core_words[CorePeriod])) begin
      wait_clocks(core_words[CorePeriod] / 2);
      reg_read(SideB, ery_tb_pkg::RegCommitStatus, data);
      reg_check(SideB, "PAIR_STATUS ready", RegPairStatus, 32'h0, 32'h1 << PsReady);
    end
    reg_check(SideB, "COMMIT_STATUS core rejected", ery_tb_pkg::RegCommitStatus, 32'h8, 32'hF);
    active_posttrip(SideB, data);
    if (data == 71) pb_fail("side B swapped a bank the primary never announced");
    commit_posttrip(SideB, 70);
    await_swap(70, 3, 1'b0, 1'b1, 1'b0);
    expect_committed(SideB);
    wait_ready(SideB, ReadyCycles);
  endtask

  task automatic test_commit();
    pair_start();
    if (seed % 2 == 1) begin
      commit_in_order();
    end else begin
      commit_announce_lost();
      commit_mismatch();
    end
    expect_tripped(SideA, 1'b0);
    expect_tripped(SideB, 1'b0);
    report_takeover(0);
  endtask

  // tick error of the standby under the clock difference

  task automatic test_tick_error();
    localparam int unsigned Samples = 48;
    int signed error_value[Samples];
    int signed correction[Samples];
    int signed error_min;
    int signed error_max;
    int signed correction_min;
    int signed correction_max;
    real error_mean;
    real error_sd;
    real correction_mean;
    real drift;
    logic [31:0] data;
    pair_start();
    if (seed % 2 == 0) begin
      link_jitter[SideA] = 128;
      link_jitter[SideB] = 128;
    end
    $display("%0d: pair link jitter %0d clocks", ref_clock, link_jitter[SideA]);
    wait_cycles(4);

    for (int i = 0; i < Samples; i++) begin
      reg_read(SideB, RegPairTickError, data);
      error_value[i] = $signed(data);
      reg_read(SideB, PairTickCorrAddr, data);
      correction[i] = $signed(data);
      reg_read(SideB, RegPairStatus, data);
      if (!data[PsLocked]) pb_fail($sformatf("side B not locked at sample %0d", i));
      wait_clocks(core_words[CorePeriod]);
    end

    error_min = error_value[0];
    error_max = error_value[0];
    correction_min = correction[0];
    correction_max = correction[0];
    error_mean = 0.0;
    correction_mean = 0.0;
    foreach (error_value[i]) begin
      if (error_value[i] < error_min) error_min = error_value[i];
      if (error_value[i] > error_max) error_max = error_value[i];
      if (correction[i] < correction_min) correction_min = correction[i];
      if (correction[i] > correction_max) correction_max = correction[i];
      error_mean += real'(error_value[i]) / Samples;
      correction_mean += real'(correction[i]) / Samples;
    end
    error_sd = 0.0;
    foreach (error_value[i]) begin
      error_sd += (real'(error_value[i]) - error_mean) * (real'(error_value[i]) - error_mean) / Samples;
    end
    error_sd = $sqrt(error_sd);
    drift = DriftPpm * 1.0e-6 * core_words[CorePeriod];

    $display("measured tick error over %0d cycles, jitter %0d: min %0d, max %0d, spread %0d, mean %0.2f, sd %0.2f clocks, lock range +-%0d",
             Samples, link_jitter[SideA], error_min, error_max, error_max - error_min, error_mean,
             error_sd, core_words[CorePairLock]);
    $display("measured tick correction: min %0d, max %0d, mean %0.2f clocks, clock drift %0.2f clocks a cycle",
             correction_min, correction_max, correction_mean, drift);
    if (error_max > $signed(core_words[CorePairLock]) || error_min < -$signed(core_words[CorePairLock])) begin
      pb_fail("tick error outside the lock range");
    end

    // side B is the slower clock, so its corrections shorten its intervals by the drift
    if (link_jitter[SideA] == 0 && (correction_mean > -drift + 1.5 || correction_mean < -drift - 1.5)) begin
      pb_fail($sformatf("mean correction %0.2f does not take out a drift of %0.2f clocks",
                        correction_mean, drift));
    end
    report_takeover(0);
  endtask
