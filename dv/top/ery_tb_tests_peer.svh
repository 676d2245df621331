  // safety peer link

  localparam logic [31:0] PeerTxId = 32'h0000_CAFE;
  localparam logic [31:0] PeerRxId = 32'h0000_BEEF;
  localparam logic [31:0] PeerEnable = 32'h0000_0301;
  localparam logic [31:0] PeerTrip = 32'h0000_0303;
  localparam logic [31:0] PeerTripAuto = 32'h0000_0307;

  int unsigned peer_period;
  int unsigned peer_wdog;
  int unsigned peer_group;

  // The peer's cycle follows the seed: ten times shorter than the local cycle, about two thirds
  // of it, or ten times longer. The odd clocks keep it from locking to the local cycle.
  function automatic void peer_timing(int unsigned wdog_scale = 1);
    case (seed % 3)
      1: peer_period = 6_400 + 21;
      2: peer_period = 41_000 + 3;
      default: peer_period = 640_000 - 37;
    endcase
    peer_wdog = (2 * wdog_scale * (cfg_period + peer_period)) / ClkPerUs;
  endfunction

  // map entry k onto a group, with the action while the link is not OK
  function automatic logic [31:0] map_entry(int unsigned k, int unsigned group, bit deenergize);
    return {25'b0, deenergize, 1'b1, 5'(group)} << (8 * k);
  endfunction

  function automatic logic [31:0] tx_groups(int unsigned group0, int unsigned group1);
    return {3'b0, 5'(group1), 3'b0, 5'(group0), 16'b0};
  endfunction

  task automatic peer_configure(logic [31:0] ctrl, logic [31:0] map,
                                logic [31:0] tx_id = PeerTxId, logic [31:0] rx_id = PeerRxId);
    write_core(CorePeerCtrl, ctrl);
    write_core(CorePeerMap, map);
    write_core(CorePeerWdog, peer_wdog);
    write_core(CorePeerTxId, tx_id);
    write_core(CorePeerRxId, rx_id);
    commit_core();
    u_peer.send_id = rx_id;
    u_peer.expect_id = tx_id;
  endtask

  // a group the channels energize, so that a de-energized word shows
  function automatic int unsigned energized_group(int unsigned skip = 99);
    for (int g = 1; g < NumGroups; g++) begin
      if (g != skip && u_model.exp_image[32*g+:32] != 0) return g;
    end
    return 1;
  endfunction

  task automatic peer_wait_state(peer_state_e wanted, int unsigned cycles, string why,
                                 bit restart = 1'b0);
    int unsigned cycle;
    for (int i = 0; i < cycles && u_peer_ref.state != wanted; i++) begin
      if (restart && u_peer_ref.state == PEER_FAILED) peer_restart();
      next_cycle(cycle);
    end
    if (u_peer_ref.state != wanted) begin
      tb_fail($sformatf("%s: peer link %s after %0d cycles, expected %s", why,
                        u_peer_ref.state.name(), cycles, wanted.name()));
    end
  endtask

  // cycles for the link to pass STARTUP at the peer's cycle
  function automatic int unsigned startup_cycles();
    return 3 + (4 * peer_period) / cfg_period;
  endfunction

  // link up and the outputs enabled, with entry 0 of the map on the returned group
  task automatic peer_bring_up(logic [31:0] ctrl = PeerEnable, bit deenergize = 1'b1,
                               int unsigned wdog_scale = 1);
    peer_timing(wdog_scale);
    bring_up();
    peer_group = energized_group();
    u_peer.start(peer_period);
    peer_configure(ctrl, map_entry(0, peer_group, deenergize) | tx_groups(peer_group, 3));
    peer_wait_state(PEER_OK, startup_cycles(), "bring-up");
    if (u_model.tripped()) begin
      wait_clocks(200);
      acknowledge(0);
    end
    run_cycles(1);
    peer_check_window("link up");
  endtask

  // A window read waits until neither side sends for a while, so that the counters hold still,
  // and falls between the model's evaluation and the next tick, since the model takes the vote
  // pass of a cycle at its evaluation, later than the block.
  task automatic peer_quiet();
    longint unsigned deadline;
    deadline = clk_count + 2 * cfg_period;
    while (clk_count < deadline) begin
      if (!peer_tx_tvalid && !peer_rx_tvalid && u_peer.beat == 0 &&
          !(u_peer.babble || u_peer.babble_left != 0) &&
          (!u_peer.sending || u_peer.next_build > clk_count + 400) &&
          (u_peer.queue_head == u_peer.queue_tail ||
           u_peer.queue_release[u_peer.queue_head%64] > clk_count + 400) &&
          u_peer_ref.wd_restart + longint'(u_peer_ref.wdog) * ClkPerUs > clk_count + 400 &&
          u_model.eval_cycle + 1 == u_model.next_tick &&
          clk_count + 1000 < tick_clock(u_model.next_tick)) break;
      @(posedge clk);
    end
    wait_clocks(4);
  endtask

  function automatic logic [15:0] count16(int unsigned code);
    return (u_peer_ref.err_count[code] > 16'hFFFF) ? 16'hFFFF : 16'(u_peer_ref.err_count[code]);
  endfunction

  task automatic peer_check_window(string why);
    logic [31:0] data;
    int unsigned expected_count;
    peer_quiet();
    reg_check({why, ": PEER_STATUS"}, RegPeerStatus, u_peer_ref.status_word(), u_peer_ref.status_mask());
    reg_check({why, ": PEER_RX_SEQ"}, RegPeerRxSeq, u_peer_ref.rx_seq);
    reg_check({why, ": PEER_TX_SEQ"}, RegPeerTxSeq, u_peer_ref.tx_seq);
    if (u_peer_ref.marked) reg_check({why, ": PEER_MARK"}, RegPeerMark, u_peer_ref.mark_seq);
    for (int k = 0; k < PeerCrossWords; k++) begin
      reg_check($sformatf("%s: PEER_APPLIED%0d", why, k), RegPeerApplied + 16'(4 * k),
                u_peer_ref.applied[k], ~u_peer_ref.applied_loose[k]);
      if (u_peer_ref.guess_count == 1 && u_peer_ref.enabled()) begin
        reg_check($sformatf("%s: PEER_HELD%0d", why, k), RegPeerHeld + 16'(4 * k),
                  u_peer_ref.held_word(k));
      end
    end
    expected_count = u_peer_ref.enabled() ? u_peer_ref.wdog_count() : 0;
    reg_read(RegPeerWdogCount, data);
    if (data[19:0] + 2 < expected_count || data[19:0] > expected_count + 2) begin
      tb_fail($sformatf("%s: PEER_WDOG_COUNT %0d, expected about %0d", why, data[19:0], expected_count));
    end
    if (u_peer_ref.count_slack != 0) return;
    reg_check({why, ": PEER_VALID"}, RegPeerValid, u_peer_ref.valid_count);
    reg_check({why, ": PEER_ERR_LEN"}, RegPeerErrLen, {count16(PR_LONG), count16(PR_SHORT)});
    reg_check({why, ": PEER_ERR_CHECK"}, RegPeerErrCheck, {count16(PR_TYPE), count16(PR_CRC)});
    reg_check({why, ": PEER_ERR_SEQ"}, RegPeerErrSeq, {count16(PR_WATCHDOG), count16(PR_SEQUENCE)});
    reg_check({why, ": PEER_TX_COUNT"}, RegPeerTxCount, u_peer_ref.tx_count);
    reg_check({why, ": PEER_TX_REPLACED"}, RegPeerTxReplaced, u_peer_ref.tx_replaced);
  endtask

  task automatic peer_check_irq(string why);
    logic [31:0] data;
    reg_read(RegIrqStatus, data);
    if (data[ery_tb_peer_pkg::IrqPeer] != u_peer_ref.irq_pending) begin
      tb_fail($sformatf("%s: IRQ_STATUS peer bit %0b, expected %0b", why, data[ery_tb_peer_pkg::IrqPeer],
                        u_peer_ref.irq_pending));
    end
    reg_write(RegIrqStatus, 32'h1 << ery_tb_peer_pkg::IrqPeer);
    u_peer_ref.irq_pending = 1'b0;
  endtask

  task automatic peer_restart(bit refuse = 1'b0);
    reg_write(RegPeerCmd, 32'h1);
    u_peer_ref.restart_command(u_apb.last_done);
    wait_clocks(4);
    if (u_peer_ref.restart_refused != refuse) begin
      tb_fail($sformatf("restart command refused %0b, expected %0b", u_peer_ref.restart_refused, refuse));
    end
  endtask

  function automatic logic [31:0] peer_pass_word(int unsigned cycle, int unsigned group);
    logic [NumOutputs-1:0] mask;
    mask = u_peer_ref.pass_mask(cycle);
    return mask[32*group+:32];
  endfunction

  function automatic bit peer_pass_loose(int unsigned cycle, int unsigned output_index);
    logic [NumOutputs-1:0] mask;
    mask = u_peer_ref.pass_loose_mask(cycle);
    return mask[output_index];
  endfunction

  // the link fails for the reason, and the entry's group is de-energized while it is down
  task automatic peer_expect_failure(logic [2:0] code, string why);
    int unsigned cycle;
    peer_wait_state(PEER_FAILED, 2 + (peer_wdog * ClkPerUs + u_peer.delay_clocks + peer_period) / cfg_period, why);
    if (u_peer_ref.reason != code) begin
      tb_fail($sformatf("%s: peer link failed for reason %0d, expected %0d", why, u_peer_ref.reason, code));
    end
    next_cycle(cycle);
    if (peer_pass_word(cycle, peer_group) != 0) begin
      tb_fail($sformatf("%s: group %0d not de-energized with the link down", why, peer_group));
    end
    peer_check_window(why);
    peer_check_irq(why);
  endtask

  task automatic peer_recover(string why);
    peer_restart();
    peer_wait_state(PEER_OK, startup_cycles(), why);
    run_cycles(1);
    peer_check_window(why);
  endtask

  // one transport fault on a link that is up
  task automatic peer_fault_case(peer_fault_e fault, logic [2:0] code, string why);
    u_peer.fault_next = fault;
    peer_expect_failure(code, why);
    peer_recover({why, ", restarted"});
  endtask

  // tests

  task automatic test_peer_corrupt();
    peer_bring_up();
    peer_fault_case(PF_CORRUPT, PR_CRC, "corrupt word");
    peer_fault_case(PF_CORRUPT, PR_CRC, "second corrupt word");
  endtask

  // a telegram from another sender, then the block's own telegram turned back, then the block's
  // telegrams taken by a receiver that expects another ID, which then echoes nothing new
  task automatic test_peer_misroute();
    peer_bring_up();
    peer_fault_case(PF_FOREIGN_ID, PR_CRC, "foreign sender");
    peer_fault_case(PF_REFLECT, PR_CRC, "own telegram turned back");
    u_peer.expect_id = PeerTxId ^ 32'h0000_0100;
    u_peer.check_block = 1'b0;
    peer_expect_failure(PR_WATCHDOG, "wrong receiver");
    if (u_peer.block_crc_failures == 0) tb_fail("wrong receiver took the block's telegrams");
    u_peer.expect_id = PeerTxId;
    u_peer.check_block = 1'b1;
    peer_recover("right receiver again");
  endtask

  task automatic test_peer_repeat();
    peer_bring_up();
    peer_fault_case(PF_REPEAT, PR_SEQUENCE, "repeated telegram");
  endtask

  task automatic test_peer_delete();
    peer_bring_up();
    peer_fault_case(PF_DELETE, PR_SEQUENCE, "deleted telegram");
  endtask

  task automatic test_peer_insert();
    peer_bring_up();
    peer_fault_case(PF_INSERT, PR_CRC, "inserted telegram");
  endtask

  task automatic test_peer_reorder();
    peer_bring_up();
    peer_fault_case(PF_REORDER, PR_SEQUENCE, "swapped telegrams");
  endtask

  task automatic test_peer_length();
    peer_bring_up();
    peer_fault_case(PF_SHORT, PR_SHORT, "short telegram");
    peer_fault_case(PF_LONG, PR_LONG, "long telegram");
  endtask

  // A queue that holds every telegram just under the watchdog limit keeps CRC and sequence good
  // and still expires the round-trip watchdog. A random delay below the limit then runs with
  // automatic restart while the model checks the age of every sample taken while OK.
  task automatic test_peer_delay_queue();
    int unsigned passes;
    peer_bring_up(PeerEnable | 32'h4);
    u_peer.delay_clocks = peer_wdog * ClkPerUs - 64;
    peer_expect_failure(PR_WATCHDOG, "delaying queue");
    if (u_peer_ref.err_count[PR_CRC] + u_peer_ref.err_count[PR_SEQUENCE] != 0) begin
      tb_fail("delaying queue failed a telegram check");
    end
    u_peer.delay_clocks = 0;
    u_peer.delay_max = peer_wdog * ClkPerUs / 2;
    passes = u_peer_ref.passes;
    run_cycles(6 + (6 * peer_period) / cfg_period);
    u_peer.delay_max = 0;
    $display("peer age of applied words: %0d clocks at most over %0d passes, bound %0d", u_peer_ref.age_max,
             u_peer_ref.passes - passes, 2 * peer_wdog * ClkPerUs);
    if (u_peer_ref.age_max == 0) tb_fail("no sample taken while the link was OK");
    peer_wait_state(PEER_OK, startup_cycles() + 2, "queue emptied");
  endtask

  // Babbling across a trip with automatic restart: one record per state change, none lost.
  task automatic test_peer_babble();
    int unsigned first;
    int unsigned seen;
    int unsigned trips;
    int unsigned latches;
    logic [63:0] record;
    set_core(CorePosttrip, 4000);
    peer_bring_up(PeerTripAuto);
    first = u_peer_ref.record_count;
    latches = u_peer_ref.trip_latches;
    u_peer.babble = 1'b1;
    run_cycles(4);
    if (!u_model.trip_latched[TripPeer]) tb_fail("babbling link did not trip");
    acknowledge(1);
    u_peer.babble = 1'b0;
    peer_wait_state(PEER_OK, startup_cycles() + 2, "babble ended");
    wait_clocks(200);
    acknowledge(0);
    run_cycles(1);
    peer_check_window("after babble");

    soe_read_all();
    seen = 0;
    trips = 0;
    for (int i = 0; i < u_rec.record_count; i++) begin
      record = u_rec.records[i];
      if (record[63:58] == EV_TRIP && record[TripPeer]) trips++;
      if (record[63:58] != EventPeer) continue;
      if (seen >= u_peer_ref.record_count) begin
        tb_fail($sformatf("EV_PEER record %0d with no state change: %s", seen, u_rec.record_text(record)));
      end else if (record[31:0] != u_peer_ref.record_data[seen] ||
                   !u_rec.time_in(record, u_peer_ref.record_clock[seen], u_peer_ref.record_clock[seen] + 64)) begin
        tb_fail($sformatf("EV_PEER record %0d: %s, expected data %08h at clock %0d", seen,
                          u_rec.record_text(record), u_peer_ref.record_data[seen],
                          u_peer_ref.record_clock[seen]));
      end
      seen++;
    end
    $display("peer babble: %0d EV_PEER records for %0d state changes, %0d while babbling, %0d short telegrams",
             seen, u_peer_ref.record_count, u_peer_ref.record_count - first, u_peer_ref.err_count[PR_SHORT]);
    if (seen != u_peer_ref.record_count) begin
      tb_fail($sformatf("%0d EV_PEER records for %0d state changes", seen, u_peer_ref.record_count));
    end
    if (u_peer_ref.trip_latches != latches + 1) tb_fail("babbling link latched the peer cause more than once");
    if (trips != u_peer_ref.trip_latches) begin
      tb_fail($sformatf("%0d EV_TRIP records of the peer cause, expected %0d", trips, u_peer_ref.trip_latches));
    end
    reg_check("SOE_DROPPED", RegSoeDropped, 32'h0);
  endtask

  // DR-23: each side maps the other's group back onto its own; a trip and acknowledge on each
  // side, and both groups energize again.
  task automatic test_peer_mutual();
    int unsigned cycle;
    peer_bring_up();

    software_trip();
    run_cycles(1);
    if (u_peer.received[0] != 0) tb_fail("tripped block sent an energized group");
    wait_clocks(200);
    acknowledge(0);
    run_cycles(2);
    if (u_peer.received[0] == 0) tb_fail("peer group not energized after the block's acknowledge");

    u_peer.tripped = 1'b1;
    next_cycle(cycle);
    next_cycle(cycle);
    if (peer_pass_word(cycle, peer_group) != 0) tb_fail("peer trip did not de-energize the group");
    if (u_peer.received[0] == 0) tb_fail("block sent its group after the peer AND");
    u_peer.tripped = 1'b0;
    next_cycle(cycle);
    next_cycle(cycle);
    if (peer_pass_word(cycle, peer_group) != '1) tb_fail("group stayed de-energized after the peer's acknowledge");
    if (u_model.cycle_image[cycle%64][32*peer_group+:32] == 0) tb_fail("block group not energized again");
    if (u_peer.received[0] == 0) tb_fail("peer group not energized again");
    peer_check_window("both acknowledged");
  endtask

  // DR-24: a demand of one peer cycle de-energizes the output for one vote pass.
  task automatic test_peer_short_demand();
    int unsigned cycle;
    int unsigned hits;
    int unsigned bit_index;
    logic [31:0] word;
    peer_bring_up();
    bit_index = $urandom_range(31, 0);
    u_peer.demand_once[0] = ~(32'h1 << bit_index);
    hits = 0;
    for (int i = 0; i < 3 + peer_period / cfg_period; i++) begin
      next_cycle(cycle);
      if (peer_pass_loose(cycle, 32 * peer_group + bit_index)) tb_fail("demand pass not decided");
      word = peer_pass_word(cycle, peer_group);
      if (!word[bit_index]) begin
        hits++;
        reg_check("PEER_APPLIED0 of the demand", RegPeerApplied, ~(32'h1 << bit_index), 32'h1 << bit_index);
      end
    end
    if (hits != 1) tb_fail($sformatf("peer demand of one peer cycle reached %0d vote passes", hits));
  endtask

  // DR-25: a silent peer with trip on loss holds the start-up trip until the link is OK.
  task automatic test_peer_silent();
    peer_timing();
    startup();
    peer_configure(PeerTrip, map_entry(0, 4, 1'b1));
    run_cycles(1);
    if (!u_model.trip_latched[TripPeer]) tb_fail("silent peer did not latch the peer cause");
    acknowledge(1);
    peer_wait_state(PEER_FAILED, peer_wdog * ClkPerUs / cfg_period + 2, "silent peer");
    acknowledge(1);
    peer_check_window("silent");
    u_peer.start(peer_period);
    peer_restart();
    peer_wait_state(PEER_OK, startup_cycles() + 2, "peer speaks", 1'b1);
    wait_clocks(200);
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the link came up");
  endtask

  // DR-25: a cut in service trips, and the acknowledge is refused until the link recovers.
  task automatic test_peer_cut();
    peer_bring_up(PeerTrip);
    u_peer.sending = 1'b0;
    peer_expect_failure(PR_WATCHDOG, "cut");
    if (!u_model.trip_latched[TripPeer]) tb_fail("cut did not trip");
    acknowledge(1);
    peer_restart();
    run_cycles(1);
    acknowledge(1);
    u_peer.start(peer_period);
    peer_wait_state(PEER_OK, startup_cycles() + 2, "cut repaired", 1'b1);
    wait_clocks(200);
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the link recovered");
  endtask

  // The peer's numbers cross 2^32. The block's own numbers cannot reach it in a test, so the
  // modulo rule of the echo is shown with echoes behind the mark and 2^31 ahead of it.
  task automatic test_peer_seq_wrap();
    u_peer.seq_next = 32'hFFFF_FFFF - 2;
    peer_bring_up();
    run_cycles(1 + (4 * peer_period) / cfg_period);
    if (u_peer.seq_next > 32'h1000) tb_fail("peer numbers did not wrap");
    if (u_peer_ref.state != PEER_OK) tb_fail("link dropped across the wrap");
    peer_check_window("after the wrap");

    u_peer.echo_frozen = 1'b1;
    peer_expect_failure(PR_WATCHDOG, "echo behind the mark");
    u_peer.echo_frozen = 1'b0;
    peer_recover("echo again");
    u_peer.echo_offset = 32'h8000_0000;
    peer_expect_failure(PR_WATCHDOG, "echo 2^31 ahead");
    u_peer.echo_offset = '0;
    peer_recover("echo again");
  endtask

  // enable, remap and disable with telegrams flowing; the sequence starts again at each enable
  task automatic test_peer_commit();
    int unsigned cycle;
    int unsigned second;
    int unsigned sent;
    peer_bring_up();
    u_peer.word[0] = 32'hF0F0_0FF0;
    run_cycles(2);
    second = energized_group(peer_group);
    peer_configure(PeerEnable, map_entry(0, second, 1'b1) | map_entry(1, peer_group, 1'b0) | tx_groups(second, peer_group));
    next_cycle(cycle);
    next_cycle(cycle);
    if (u_peer_ref.state != PEER_OK) tb_fail("remap left OK");
    if (peer_pass_word(cycle, second) != 32'hF0F0_0FF0) tb_fail("remapped group not masked");
    peer_check_window("remapped");

    peer_configure(32'h0000_0300, '0);
    run_cycles(2);
    if (u_peer_ref.state != PEER_DISABLED) tb_fail("link not disabled");
    sent = u_peer.block_telegrams;
    run_cycles(1);
    if (u_peer.block_telegrams != sent) tb_fail("disabled link sent a telegram");
    peer_check_window("disabled");

    peer_configure(PeerEnable, map_entry(0, peer_group, 1'b1) | tx_groups(peer_group, 3));
    peer_wait_state(PEER_OK, startup_cycles(), "enabled again");
    run_cycles(1);
    peer_check_window("enabled again");
  endtask

  // a reset of the block while the peer sends, the peer's telegram cut in the middle
  task automatic test_peer_reset();
    peer_bring_up();
    peer_check_irq("before reset");
    while (!(u_peer.tx_tvalid_o && u_peer.beat == 3)) @(posedge clk);
    hub_reset(10);
    u_peer.expect_id = PeerTxId;
    run_cycles(2);
    if (u_peer_ref.state != PEER_DISABLED) tb_fail("link not disabled after reset");
    peer_check_window("after reset");
    peer_configure(PeerEnable, map_entry(0, 2, 1'b0) | tx_groups(2, 3));
    peer_wait_state(PEER_OK, startup_cycles(), "enabled after reset");
    run_cycles(1);
    peer_check_window("enabled after reset");
  endtask

  // The peer holds tready low from before one boundary to after the second one behind it. The
  // telegram of the first boundary starts and stalls, the second waits behind it, and the third
  // replaces the waiting one. The watchdog is three times the usual, since the stalled
  // telegram is the marked one.
  task automatic test_peer_replace();
    int unsigned received;
    int unsigned replaced;
    int unsigned builds;
    logic [31:0] first_seq;
    logic [31:0] echo_older;
    logic [31:0] echo_newer;
    longint unsigned stall_start;
    longint unsigned stall_end;
    longint unsigned deadline;
    int unsigned entries;
    logic [31:0] map;
    peer_bring_up(PeerEnable, 1'b1, 3);
    peer_check_window("before the stall");

    peer_quiet();
    received = u_peer.block_telegrams;
    first_seq = u_peer_ref.tx_seq;
    replaced = u_peer_ref.tx_replaced;
    builds = u_peer_ref.hidden_builds;
    u_peer.ready_pct = 0;
    stall_start = clk_count;
    while (!peer_tx_tvalid && clk_count < stall_start + 2 * cfg_period) @(posedge clk);
    if (!peer_tx_tvalid) tb_fail("no telegram offered after the stall began");
    deadline = clk_count + 4 * cfg_period;
    while (u_peer_ref.hidden_builds < builds + 2 && clk_count < deadline) @(posedge clk);
    wait_clocks(1000);
    if (u_peer.block_telegrams != received) tb_fail("a telegram transferred while tready was low");
    if (u_peer_ref.hidden_builds != builds + 2) begin
      tb_fail($sformatf("%0d boundaries behind the stalled telegram, expected 2",
                        u_peer_ref.hidden_builds - builds));
    end
    if (u_peer_ref.tx_replaced != replaced + 1) begin
      tb_fail($sformatf("model replaced %0d telegrams, expected 1", u_peer_ref.tx_replaced - replaced));
    end
    if (!u_peer_ref.waiting) tb_fail("no telegram waiting behind the stalled one");
    echo_newer = u_peer_ref.echo_at(u_peer_ref.waiting_built);
    echo_older = u_peer_ref.echo_at(u_peer_ref.replaced_built);
    if (echo_newer == echo_older) tb_fail("replaced and replacing telegram carry the same echo");
    u_peer.ready_pct = 100;
    stall_end = clk_count;

    wait_clocks(40);
    if (u_peer.block_telegrams != received + 2) begin
      tb_fail($sformatf("%0d telegrams after the stall, expected the stalled and the waiting one",
                        u_peer.block_telegrams - received));
    end
    if (u_peer.last_block[1] != first_seq + 1) begin
      tb_fail($sformatf("telegram after the stall numbered %0d, expected %0d", u_peer.last_block[1],
                        first_seq + 1));
    end
    if (u_peer.last_block[2] != echo_newer) begin
      tb_fail($sformatf("telegram after the stall echoes %0d, the replacing telegram %0d and the replaced one %0d",
                        u_peer.last_block[2], echo_newer, echo_older));
    end
    if (u_peer_ref.state != PEER_OK) tb_fail("stall failed the link");
    $display("peer replace: stall of %0d clocks, %0d telegram replaced, sequence %0d then %0d, echo %0d sent over %0d",
             stall_end - stall_start, u_peer_ref.tx_replaced - replaced, first_seq, u_peer.last_block[1],
             echo_newer, echo_older);
    run_cycles(1);
    peer_check_window("after the stall");

    // the transitions that the other tests do not make: a new sending ID from OK, a disable
    // from FAILED, and a new ID and a disable in STARTUP, held there by a count of 255
    map = map_entry(0, peer_group, 1'b1) | tx_groups(peer_group, 3);
    entries = u_peer_ref.startup_entries;
    peer_configure(PeerEnable, map, PeerTxId ^ 32'h0000_0001);
    run_cycles(1);
    peer_wait_state(PEER_OK, startup_cycles(), "new sending ID");
    if (u_peer_ref.startup_entries != entries + 1) tb_fail("new sending ID did not enter STARTUP");
    run_cycles(1);
    peer_check_window("new sending ID");

    u_peer.fault_next = PF_TYPE;
    peer_expect_failure(PR_TYPE, "wrong type");
    peer_configure(32'h0000_0300, map);
    run_cycles(2);
    if (u_peer_ref.state != PEER_DISABLED) tb_fail("FAILED link not disabled");

    peer_configure(32'h0000_FF01, map);
    run_cycles(2);
    if (u_peer_ref.state != PEER_STARTUP) tb_fail("link not held in STARTUP");
    entries = u_peer_ref.startup_entries;
    peer_configure(32'h0000_FF01, map, PeerTxId ^ 32'h0000_0002);
    run_cycles(2);
    if (u_peer_ref.state != PEER_STARTUP || u_peer_ref.startup_entries != entries + 1) begin
      tb_fail("new sending ID in STARTUP did not enter STARTUP again");
    end
    peer_configure(32'h0000_0300, map);
    run_cycles(2);
    if (u_peer_ref.state != PEER_DISABLED) tb_fail("link in STARTUP not disabled");
    peer_check_window("disabled from STARTUP");
  endtask

  // output latency with the link at full rate, telegrams back to back
  task automatic test_peer_perf();
    for (int c = 0; c < NumChan; c++) begin
      tx_gap_pct[c] = 0;
      sync_ready_pct[c] = 50;
    end
    om_ready_pct = 50;
    peer_timing();
    peer_period = PeerTelegramWords;
    bring_up();
    peer_group = energized_group();
    u_peer.start(peer_period);
    u_peer.ready_pct = 50;
    peer_configure(PeerEnable, map_entry(0, peer_group, 1'b1) | map_entry(1, 5, 1'b0) | tx_groups(peer_group, 5));
    peer_wait_state(PEER_OK, 4, "full rate");
    run_cycles(8);
    u_model.report_latency("output_latency_peer");
    $display("peer passes %0d, %0d with open bits", u_peer_ref.passes, u_peer_ref.loose_passes);
  endtask

  // hot-standby pairing

  localparam logic [31:0] PairEnable = 32'h1010_0301;

  // role change and pair trip records of EV_PAIR, the link state bits left out
  function automatic logic [31:0] pair_record(pair_role_e role_after, pair_role_e role_before,
                                              int unsigned reason, logic [15:0] epoch);
    return {epoch, 4'b0, 4'(reason), 2'b0, 1'b0, 1'b0, 2'(role_before), 2'(role_after)};
  endfunction

  // EV_PAIR records of the given kinds in the order given, the pair link records left out
  task automatic check_pair_records(int unsigned count, int unsigned kinds[6], logic [31:0] expected[6]);
    logic [63:0] record;
    int unsigned seen;
    soe_read_all();
    seen = 0;
    for (int i = 0; i < u_rec.record_count; i++) begin
      record = u_rec.records[i];
      if (record[63:58] != EV_PAIR || record[57:52] == 6) continue;
      if (seen >= count) begin
        tb_fail($sformatf("EV_PAIR record %0d not expected: %s", seen, u_rec.record_text(record)));
      end else if (record[57:52] != kinds[seen] || (record[31:0] & 32'hFFFF_FF3F) != expected[seen]) begin
        tb_fail($sformatf("EV_PAIR record %0d: %s, expected kind %0d data %08h", seen,
                          u_rec.record_text(record), kinds[seen], expected[seen]));
      end
      seen++;
    end
    if (seen != count) tb_fail($sformatf("%0d EV_PAIR records, expected %0d", seen, count));
  endtask

  // A hub paired with no partner stands by and votes alone until its pair watchdog expires. It
  // then claims the first odd epoch at the next tick, not ready, so TC_PAIR trips it.
  task automatic pair_claim_alone();
    logic [31:0] data;
    int unsigned cycle;

    bring_up();
    reg_read(RegPairStatus, data);
    if (data[1:0] != ROLE_ALONE) tb_fail($sformatf("PAIR_STATUS %08h before the commit, expected ALONE", data));

    write_core(CorePairCtrl, PairEnable);
    commit_core();
    run_cycles(2);
    reg_read(RegPairStatus, data);
    if (data[1:0] != ROLE_STANDBY || data[2] || data[3]) begin
      tb_fail($sformatf("PAIR_STATUS %08h after the commit, expected STANDBY of side A, not ready", data));
    end
    reg_read(RegPairEpoch, data);
    if (data[15:0] != 0) tb_fail($sformatf("PAIR_EPOCH %08h while standing by, expected epoch 0", data));

    // outputs follow the vote while standing by
    for (int i = 0; i < 6 && u_model.pair_role == ROLE_STANDBY; i++) begin
      next_cycle(cycle);
      if (u_model.pair_role == ROLE_STANDBY && (!out_enable || u_model.tripped())) begin
        tb_fail("outputs disabled while standing by");
      end
    end
    if (u_model.pair_role != ROLE_PRIMARY) tb_fail("no takeover after the pair watchdog");
    $display("pairing: %0d output frames voted alone checked, claim at clock %0d in cycle %0d with epoch %0d",
             u_model.standby_alone_cycles, u_model.claim_clock, u_model.settle_cycle, u_model.pair_epoch);
    if (u_model.standby_alone_cycles < 2) begin
      tb_fail($sformatf("%0d output frames of cycles voted alone checked, expected at least 2",
                        u_model.standby_alone_cycles));
    end

    run_cycles(1);
    reg_read(RegPairStatus, data);
    if (data[1:0] != ROLE_PRIMARY || data[3]) tb_fail($sformatf("PAIR_STATUS %08h after the takeover", data));
    reg_read(RegPairEpoch, data);
    if (data[15:0] != 1) tb_fail($sformatf("PAIR_EPOCH %08h after the takeover, expected epoch 1", data));
    reg_read(RegPairTakeovers, data);
    if (data != 32'h0001_0000) tb_fail($sformatf("PAIR_TAKEOVERS %08h, expected one while not ready", data));
    reg_read(RegTripCause, data);
    if (!data[TC_PAIR]) tb_fail($sformatf("TRIP_CAUSE %08h without TC_PAIR after the takeover", data));
    if (out_enable) tb_fail("outputs enabled after a takeover while not ready");
  endtask

  task automatic test_pair_alone();
    int unsigned kinds[6];
    logic [31:0] expected[6];
    pair_claim_alone();

    // enabled, takeover while not ready, pair trip of that takeover, claim settled
    kinds = '{1, 1, 5, 7, 0, 0};
    expected = '{pair_record(ROLE_STANDBY, ROLE_ALONE, 1, 16'd0),
                 pair_record(ROLE_PRIMARY, ROLE_STANDBY, 4, 16'd1),
                 pair_record(ROLE_PRIMARY, ROLE_STANDBY, 1, 16'd1),
                 pair_record(ROLE_PRIMARY, ROLE_PRIMARY, 0, 16'd1), '0, '0};
    check_pair_records(4, kinds, expected);
  endtask

  // The lone claimant is acknowledged and energizes again. A handover has no standby to go to
  // and is refused for it. Output frame start and trip time are measured as PRIMARY.
  task automatic test_pair_alone_ack();
    logic [31:0] data;
    int unsigned kinds[6];
    logic [31:0] expected[6];
    int unsigned reason;

    for (int c = 0; c < NumChan; c++) begin
      tx_gap_pct[c] = 0;
      sync_ready_pct[c] = 50;
    end
    om_ready_pct = 50;
    pair_claim_alone();
    run_cycles(2);
    if (u_model.claim_open()) tb_fail("claim not settled two cycles after the takeover");
    $display("pairing: claim settled at clock %0d", u_model.settled_at);
    reg_read(RegPairStatus, data);
    if (data[15]) tb_fail($sformatf("PAIR_STATUS %08h, claim not settled", data));

    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the acknowledge");

    // The trip of the claim froze the ring after POSTTRIP_RECORDS records, the output changes
    // of the acknowledge among them, so the ring is read and unfrozen before the request.
    kinds = '{1, 1, 5, 7, 0, 0};
    expected = '{pair_record(ROLE_STANDBY, ROLE_ALONE, 1, 16'd0),
                 pair_record(ROLE_PRIMARY, ROLE_STANDBY, 4, 16'd1),
                 pair_record(ROLE_PRIMARY, ROLE_STANDBY, 1, 16'd1),
                 pair_record(ROLE_PRIMARY, ROLE_PRIMARY, 0, 16'd1), '0, '0};
    check_pair_records(4, kinds, expected);
    reg_read(RegSoeStatus, data);
    $display("event ring status %08h before the handover request", data);
    reg_write(RegSoeCtrl, 32'h1);

    reg_write(RegPairCmd, 32'h1);
    reason = u_model.do_pair_cmd();
    reg_read(RegPairStatus, data);
    if (data[1:0] != ROLE_PRIMARY || !data[11] || data[8] || data[9]) begin
      tb_fail($sformatf("PAIR_STATUS %08h after the handover request, expected PRIMARY and refused", data));
    end
    reg_read(RegPairHandovers, data);
    if (data != 32'h0000_0100) tb_fail($sformatf("PAIR_HANDOVERS %08h, expected one request refused", data));
    run_cycles(4);
    if (u_model.pair_role != ROLE_PRIMARY || !out_enable) tb_fail("PRIMARY lost after a refused handover");
    u_model.report_latency("output_latency_pair_primary");

    wait_clocks(3000);
    software_trip();
    wait_clocks(200);
    $display("TARGET trip_to_deenergized_pair_primary %0d %0d %s", u_model.trip_to_disable, TripLatencyMax,
             (u_model.trip_disable_seen && u_model.trip_to_disable <= TripLatencyMax) ? "PASS" :
             "FAIL");
    if (!u_model.trip_disable_seen || u_model.trip_to_disable > TripLatencyMax) begin
      tb_fail("trip to de-energized over its limit");
    end

    kinds = '{3, 0, 0, 0, 0, 0};
    expected = '{pair_record(ROLE_PRIMARY, ROLE_PRIMARY, reason, 16'd1), '0, '0, '0, '0, '0};
    check_pair_records(1, kinds, expected);
  endtask

  `ERY_TB_TEST("peer_corrupt", begin cycle_limit = 400; test_peer_corrupt(); end)
  `ERY_TB_TEST("peer_misroute", begin cycle_limit = 400; test_peer_misroute(); end)
  `ERY_TB_TEST("peer_repeat", begin cycle_limit = 400; test_peer_repeat(); end)
  `ERY_TB_TEST("peer_delete", begin cycle_limit = 400; test_peer_delete(); end)
  `ERY_TB_TEST("peer_insert", begin cycle_limit = 400; test_peer_insert(); end)
  `ERY_TB_TEST("peer_reorder", begin cycle_limit = 400; test_peer_reorder(); end)
  `ERY_TB_TEST("peer_delay_queue", begin cycle_limit = 400; test_peer_delay_queue(); end)
  `ERY_TB_TEST("peer_length", begin cycle_limit = 400; test_peer_length(); end)
  `ERY_TB_TEST("peer_babble", begin cycle_limit = 400; test_peer_babble(); end)
  `ERY_TB_TEST("peer_mutual", begin cycle_limit = 400; test_peer_mutual(); end)
  `ERY_TB_TEST("peer_short_demand", begin cycle_limit = 400; test_peer_short_demand(); end)
  `ERY_TB_TEST("peer_silent", begin cycle_limit = 400; test_peer_silent(); end)
  `ERY_TB_TEST("peer_cut", begin cycle_limit = 400; test_peer_cut(); end)
  `ERY_TB_TEST("peer_seq_wrap", begin cycle_limit = 400; test_peer_seq_wrap(); end)
  `ERY_TB_TEST("peer_commit", begin cycle_limit = 400; test_peer_commit(); end)
  `ERY_TB_TEST("peer_reset", begin cycle_limit = 400; test_peer_reset(); end)
  `ERY_TB_TEST("peer_replace", begin cycle_limit = 400; test_peer_replace(); end)
  `ERY_TB_TEST("peer_perf", begin cycle_limit = 400; test_peer_perf(); end)
  `ERY_TB_TEST("pair_alone", begin cycle_limit = 60; test_pair_alone(); end)
  `ERY_TB_TEST("pair_alone_ack", begin cycle_limit = 80; test_pair_alone_ack(); end)
