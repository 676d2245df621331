  string test_name;
  int unsigned seed;

  // Icarus takes the argument of $urandom as a seed variable and writes it back
  int unsigned seed_state;
  int unsigned cycle_limit;

  // a cap on the cycles of a run, from +cycle_cap; a capped run fails
  int unsigned cycle_cap;
  int unsigned campaign_cycles;

  // one seed of the long campaign, run as parallel seeds
  localparam int unsigned LongCampaignCycles = 250;

  // reset and clocks

  task automatic hub_reset(int unsigned clocks);
    @(posedge clk);
    rst_n <= 1'b0;
    hub_in_reset = 1'b1;
    reset_epoch++;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    tick1_clock = clk_count + 2 + FirstTickDelay;
    repeat (2) @(posedge clk);
    hub_in_reset = 1'b0;
  endtask

  task automatic wait_clocks(longint unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic wait_until(longint unsigned when);
    while (clk_count < when) @(posedge clk);
  endtask

  // register access

  function automatic void expect_equal(string name, logic [31:0] seen, logic [31:0] expected,
                                       logic [31:0] mask = '1);
    if ((seen & mask) !== (expected & mask)) begin
      tb_fail($sformatf("%s is %08h, expected %08h (mask %08h)", name, seen, expected, mask));
    end
  endfunction

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, bit expect_error = 1'b0);
    bit error;
    u_apb.write(addr, data, error);
    if (error != expect_error) begin
      tb_fail($sformatf("write %04h: pslverr %0b, expected %0b", addr, error, expect_error));
    end
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    bit error;
    u_apb.read(addr, data, error);
    if (error) tb_fail($sformatf("read %04h: pslverr", addr));
  endtask

  task automatic reg_check(string name, logic [15:0] addr, logic [31:0] expected,
                           logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    expect_equal(name, data, expected, mask);
  endtask

  // status registers against the model after a decision
  task automatic check_status();
    logic [31:0] expected;
    logic [31:0] mask;
    expected = '0;
    for (int c = 0; c < NumChan; c++) expected[4*c+:3] = u_model.state[c];
    reg_check("CHAN_STATE", RegChanState, expected);
    reg_check("VOTING", RegVoting, {24'b0, u_model.exp_compare, u_model.exp_voting});
    expected = '0;
    expected[0] = u_model.tripped();
    expected[4:2] = u_model.mode;
    expected[5] = (u_model.mode == MODE_NONE);
    expected[7] = u_model.trip_frame_accepted;
    expected[11:8] = u_model.ack_status;
    mask = 32'h0000_0F3F;
    if (u_model.tripped()) mask[7] = 1'b1;
    reg_check("STATUS", RegStatus, expected, mask);
    reg_check("TRIP_CAUSE", RegTripCause, 32'(u_model.trip_latched));
    reg_check("EVAL_CYCLE", RegEvalCycle, u_model.eval_cycle);
    for (int c = 0; c < NumChan; c++) begin
      reg_check($sformatf("RX_STATUS[%0d]", c), RegRxStatus + 16'(4 * c), 32'(u_model.exp_rx[c]),
                32'(u_model.exp_rx_mask[c]));
    end
    reg_check("CMP_STATUS", RegCmpStatus, u_model.exp_cmp);
    expected = '0;
    mask = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (u_model.state[c] == CH_PROBATION) begin
        expected[5*c+:5] = u_model.probation[c];
        mask[5*c+:5] = '1;
      end
    end
    reg_check("PROBATION", RegProbation, expected, mask);
    expected = '0;
    mask = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (u_model.state[c] == CH_SUSPECT) begin
        expected[8*c+:8] = u_model.persist[c];
        mask[8*c+:8] = '1;
      end
    end
    reg_check("PERSIST", RegPersist, expected, mask);
    reg_check("DEGRADED", RegDegraded, u_model.degraded_remaining);
    reg_check("CMD_STATUS", RegCmdStatus, {22'b0, u_model.restart_refused, 9'b0}, 32'h0000_0200);
    reg_check("COMMIT_STATUS", RegCommitStatus, u_model.commit_status_word(), 32'h0000_0FFF);
    if (u_model.pair_role != ROLE_ALONE) check_pair_status();
  endtask

  // pairing registers of a hub without a partner
  task automatic check_pair_status();
    reg_check("PAIR_STATUS", RegPairStatus, u_model.pair_status_word(), u_model.pair_status_mask());
    reg_check("PAIR_EPOCH", RegPairEpoch, 32'(u_model.pair_epoch));
    reg_check("PAIR_TAKEOVERS", RegPairTakeovers, {16'(u_model.takeovers_unready), 16'h0});
    reg_check("PAIR_HANDOVERS", RegPairHandovers, {16'h0, 8'(u_model.handover_refusals), 8'h0});
  endtask

  // safety cycles

  task automatic wait_eval(int unsigned cycle);
    longint unsigned deadline;
    while (u_model.eval_cycle < cycle) begin
      @(posedge clk);
      if (u_model.next_tick > cycle_limit) begin
        tb_fail($sformatf("test watchdog at cycle %0d", u_model.next_tick));
        finish_test();
      end
      if (cycle_cap != 0 && u_model.next_tick > cycle_cap) begin
        tb_fail($sformatf("run cut at cycle %0d by +cycle_cap", cycle_cap));
        finish_test();
      end
    end
    if (om_hold) return;
    deadline = clk_count + OutputLatencyMax + 8000;
    while (u_model.last_checked_cycle < cycle && clk_count < deadline) @(posedge clk);
    if (u_model.last_checked_cycle < cycle && !u_model.trip_of(cycle) &&
        u_model.last_cause_time <= u_model.eval_start_of(cycle)) begin
      tb_fail($sformatf("no output frame for cycle %0d", cycle));
    end
  endtask

  // one process waits for each evaluation and checks the registers
  bit cycle_request;
  bit cycle_done;
  int unsigned cycle_result;

  initial begin
    forever begin
      wait (cycle_request);
      cycle_result = u_model.eval_cycle + 1;
      wait_eval(cycle_result);
      check_status();
      cycle_done = 1'b1;
      wait (!cycle_request);
      cycle_done = 1'b0;
    end
  end

  task automatic next_cycle(output int unsigned cycle);
    cycle_request = 1'b1;
    wait (cycle_done);
    cycle = cycle_result;
    cycle_request = 1'b0;
    wait (!cycle_done);
  endtask

  task automatic run_cycles(int unsigned count);
    int unsigned cycle;
    repeat (count) next_cycle(cycle);
  endtask

  function automatic int unsigned voting_count();
    return u_model.popcount(u_model.exp_voting);
  endfunction

  function automatic void expect_state(int unsigned chan, chan_state_e expected, string why);
    chan_state_e modelled;
    modelled = u_model.state[chan];
    if (modelled != expected) begin
      tb_fail($sformatf("%s: model has channel %0d in %s, test expects %s", why, chan,
                        modelled.name(), expected.name()));
    end
  endfunction

  // start-up from reset until the channels vote
  task automatic startup(int unsigned expected_cycles = ProbationCycles + 1);
    int unsigned cycle;
    int unsigned first;
    first = u_model.eval_cycle + 1;
    do next_cycle(cycle); while (voting_count() == 0 && cycle < first + 40);
    if (voting_count() == 0) tb_fail("no channel left start-up probation");
    if (cycle - first + 1 != expected_cycles) begin
      tb_fail($sformatf("start-up took %0d cycles, expected %0d", cycle - first + 1,
                        expected_cycles));
    end
  endtask

  // two-step acknowledge, refusal 0 expects the release
  task automatic acknowledge(int refusal = 0, bit arm = 1'b1);
    int result;
    logic [31:0] status;
    if (arm) begin
      reg_write(RegAckArm, AckArmKey);
      u_model.do_ack_arm(u_apb.last_done);
    end
    reg_write(RegAckConfirm, AckConfirmKey);
    result = u_model.do_ack_confirm(u_apb.last_done);
    if (result != refusal) begin
      tb_fail($sformatf("acknowledge: model refusal %0d, test expects %0d", result, refusal));
    end
    reg_read(RegStatus, status);
    expect_equal("STATUS after confirm", status, {20'b0, u_model.ack_status, 7'b0,
                 u_model.tripped()}, 32'h0000_0E01);
  endtask

  task automatic software_trip();
    u_model.start_trip_measure();
    reg_write(RegSwTrip, 32'h1);
    u_model.sw_trip(u_apb.last_done);
    u_model.measure_trip_start = u_apb.last_done;
  endtask

  task automatic chan_cmd(logic [NumChan-1:0] mask, chan_cmd_e cmd);
    reg_write(RegChanCmd, {26'b0, cmd, mask});
    u_model.do_chan_cmd(mask, cmd);
  endtask

  // configuration banks

  task automatic write_core(int unsigned index, logic [31:0] value, bit expect_error = 1'b0);
    reg_write(RegCoreShadow + 16'(4 * index), value, expect_error);
    if (!expect_error) u_model.core_shadow[index] = value;
  endtask

  function automatic logic [31:0] core_shadow_crc();
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < CoreBankWords; i++) crc = crc32c_next(crc, u_model.core_shadow[i]);
    return ~crc;
  endfunction

  function automatic logic [31:0] analog_shadow_crc();
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < 2 * NumAnalog; i++) crc = crc32c_next(crc, u_model.analog_shadow[i]);
    return ~crc;
  endfunction

  task automatic commit_core(bit good_crc = 1'b1);
    logic [31:0] crc;
    crc = core_shadow_crc() ^ (good_crc ? 32'h0 : 32'h0000_0010);
    reg_write(RegCoreCrc, crc);
    u_model.core_crc_reg = crc;
    reg_write(RegCommitCtrl, 32'h1);
    u_model.do_commit(0, u_apb.last_done);
  endtask

  task automatic set_core(int unsigned index, logic [31:0] value);
    write_core(index, value);
    commit_core();
  endtask

  task automatic write_analog_point(int unsigned point, analog_entry_t entry);
    logic [63:0] words;
    words = entry;
    for (int i = 0; i < 2; i++) begin
      if (u_model.analog_shadow[2*point+i] != words[32*i+:32]) begin
        reg_write(RegAnalogShadow + 16'(8 * point + 4 * i), words[32*i+:32]);
        u_model.analog_shadow[2*point+i] = words[32*i+:32];
      end
    end
  endtask

  task automatic commit_analog();
    logic [31:0] crc;
    crc = analog_shadow_crc();
    reg_write(RegAnalogCrc, crc);
    u_model.analog_crc_reg = crc;
    reg_write(RegCommitCtrl, 32'h2);
    u_model.do_commit(1, u_apb.last_done);
  endtask

  // commits take effect at the boundary after the next evaluation
  task automatic settle_commit();
    int unsigned cycle;
    next_cycle(cycle);
  endtask

  function automatic analog_entry_t point_entry(int signed setpoint, int unsigned hysteresis,
                                                int unsigned band, int unsigned filter,
                                                int unsigned group, bit high_trip);
    analog_entry_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.high_trip = high_trip;
    entry.group_en = 1'b1;
    entry.group = GroupWidth'(group);
    entry.filter = 8'(filter);
    entry.band = 16'(band);
    entry.hysteresis = 16'(hysteresis);
    entry.setpoint = 16'(setpoint);
    return entry;
  endfunction

  // stimulus controls

  function automatic void clear_stimulus();
    for (int c = 0; c < NumChan; c++) begin
      inj_kind[c] = INJ_NONE;
      inj_cycle[c] = 0;
      hash_xor[c] = '0;
      silent[c] = 1'b0;
      send_offset[c] = 500 + 700 * c;
      tx_gap_pct[c] = 10;
      sync_ready_pct[c] = 80;
      sync_hold[c] = 1'b0;
      demand_flip_word[c] = 0;
      demand_flip_mask[c] = '0;
      input_flip_word[c] = 0;
      input_flip_mask[c] = '0;
      input_skew[c] = 0;
      analog_force[c] = 1'b0;
      for (int w = 0; w < DemandWords; w++) begin
        demand_force_zero[c][w] = '0;
        demand_force_one[c][w] = '0;
      end
    end
    foreach (analog_base[p]) analog_base[p] = 16'(100 * (p % 16));
    om_ready_pct = 80;
    om_hold = 1'b0;
    readback_flip = '0;
    readback_gate = 1'b0;
    readback_release = 0;
    pulse_fail_mask = '0;
  endfunction

  function automatic void inject(int unsigned chan, inject_e kind, int unsigned cycle);
    inj_kind[chan] = kind;
    inj_cycle[chan] = cycle;
  endfunction

  // fault on the next cycle, checked to isolate the channel at that decision
  task automatic fault_isolates(int unsigned chan, inject_e kind);
    int unsigned cycle;
    inject(chan, kind, u_model.eval_cycle + 1);
    next_cycle(cycle);
    expect_state(chan, CH_ISOLATED, $sformatf("%s fault on channel %0d", inject_name(kind), chan));
    if (u_model.exp_voting[chan]) tb_fail($sformatf("channel %0d still votes", chan));
  endtask

  task automatic hold_sync(int unsigned chan);
    int unsigned cycle;
    cycle = u_model.eval_cycle + 1;
    sync_hold[chan] = 1'b1;
    wait_until(tick_clock(cycle + 1) + 20);
    sync_hold[chan] = 1'b0;
    wait_eval(cycle);
    check_status();
  endtask

  function automatic int unsigned rotate(int unsigned index);
    return (index + seed) % NumChan;
  endfunction

  task automatic bring_up();
    startup();
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the acknowledge");
  endtask

  // tests

  task automatic test_smoke();
    int unsigned cycle;
    logic [31:0] data;
    reg_check("ID", RegId, IdValue);
    reg_check("VERSION", RegVersion, VersionValue);
    reg_check("TRIP_CAUSE at reset", RegTripCause, 32'h101);
    startup();
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "start-up");
    if (u_model.mode != MODE_2OO4) tb_fail("start-up did not reach 2oo4");
    acknowledge(0);
    run_cycles(4);
    if (!out_enable) tb_fail("outputs not enabled after the acknowledge");
    reg_read(RegOutFrames, data);
    if (data < 20) tb_fail($sformatf("OUT_FRAMES %0d", data));
  endtask

  // four receiver faults, one per channel, rotated by the seed
  inject_e fault_set_a[4];
  inject_e fault_set_b[4];

  task automatic test_rx_faults(bit second_set);
    int unsigned cycle;
    bring_up();
    for (int i = 0; i < 4; i++) begin
      fault_isolates(rotate(i), second_set ? fault_set_b[i] : fault_set_a[i]);
      run_cycles(1);
    end
    if (u_model.mode != MODE_NONE || !u_model.trip_latched[TC_NO_VOTER]) begin
      tb_fail("four isolations did not trip for no voter");
    end
  endtask

  task automatic test_rx_faults_c();
    bring_up();
    fault_isolates(rotate(0), INJ_FTYPE);
    fault_isolates(rotate(1), INJ_STALL_LATE);
    run_cycles(1);
    hold_sync(rotate(2));
    expect_state(rotate(2), CH_ISOLATED, "sync link held for a cycle");
    fault_isolates(rotate(3), INJ_AFTER_CLOSE);
    run_cycles(1);
  endtask

  // harmless arrivals: last beat on the close clock, a stall, a babble
  task automatic test_window_close();
    int unsigned cycle;
    bring_up();
    inject(rotate(0), INJ_CLOSE_BEAT, u_model.eval_cycle + 1);
    inject(rotate(1), INJ_STALL, u_model.eval_cycle + 1);
    next_cycle(cycle);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "beat on the close clock");
    inject(rotate(2), INJ_CLOSE_BEAT, u_model.eval_cycle + 1);
    next_cycle(cycle);
    fault_isolates(rotate(0), INJ_AFTER_CLOSE);
    run_cycles(1);
  endtask

  task automatic test_babble();
    int unsigned cycle;
    bring_up();
    send_offset_random = 1'b0;
    send_offset[rotate(0)] = 100;
    for (int i = 1; i < 4; i++) send_offset[rotate(i)] = 3000;
    inject(rotate(0), INJ_BABBLE, u_model.eval_cycle + 1);
    next_cycle(cycle);
    if (!u_model.exp_rx[rotate(0)][0]) tb_fail("babble not in the model verdict");
    expect_state(rotate(0), CH_ISOLATED, "babble");
    run_cycles(2);
  endtask

  // hash fault, then a persistent demand disagreement
  task automatic test_cmp_faults();
    int unsigned cycle;
    int unsigned chan;
    bring_up();
    fault_isolates(rotate(0), INJ_HASH);
    if (u_model.mode != MODE_2OO3) tb_fail("hash fault did not leave 2oo3");
    chan = rotate(1);
    demand_flip_word[chan] = 7;
    demand_flip_mask[chan] = 32'h0000_0100;
    next_cycle(cycle);
    expect_state(chan, CH_SUSPECT, "first demand disagreement");
    next_cycle(cycle);
    expect_state(chan, CH_SUSPECT, "second demand disagreement");
    next_cycle(cycle);
    expect_state(chan, CH_ISOLATED, "third demand disagreement");
    if (u_model.mode != MODE_1OO2) tb_fail("demand isolation did not leave 1oo2");
    demand_flip_mask[chan] = '0;
    run_cycles(2);
  endtask

  // persistent input then analog disagreement
  task automatic test_xcheck_faults();
    int unsigned cycle;
    int unsigned chan;
    int unsigned limit;
    analog_entry_t entry;
    entry = point_entry(30000, 10, 100, 2, 31, 1'b1);
    entry.group_en = 1'b0;
    for (int p = 40; p < 44; p++) write_analog_point(p, entry);
    commit_analog();
    bring_up();
    chan = rotate(0);
    input_flip_word[chan] = 12;
    input_flip_mask[chan] = 32'h0001_0000;
    limit = 0;
    do begin
      next_cycle(cycle);
      limit++;
    end while (u_model.state[chan] != CH_ISOLATED && limit < 8);
    if (limit != 5) tb_fail($sformatf("input disagreement isolated after %0d cycles, plan 5", limit));
    input_flip_mask[chan] = '0;
    chan = rotate(1);
    analog_force[chan] = 1'b1;
    analog_force_point[chan] = 41;
    analog_force_value[chan] = 16'd5000;
    limit = 0;
    do begin
      next_cycle(cycle);
      limit++;
    end while (u_model.state[chan] != CH_ISOLATED && limit < 8);
    if (limit != 4) tb_fail($sformatf("analog disagreement isolated after %0d cycles, plan 4", limit));
    analog_force[chan] = 1'b0;
    run_cycles(1);
  endtask

  // two channels failing in one cycle land in 1oo2 at once
  task automatic test_two_faults();
    int unsigned cycle;
    int unsigned first;
    int unsigned second;
    first = rotate(0);
    second = rotate(2);
    bring_up();
    cycle = u_model.eval_cycle + 1;
    case (seed % 4)
      0: begin
        inject(first, INJ_HASH, cycle);
        inject(second, INJ_HASH, cycle);
      end
      1: begin
        inject(first, INJ_CRC, cycle);
        inject(second, INJ_CRC, cycle);
      end
      2: begin
        inject(first, INJ_LATE, cycle);
        inject(second, INJ_LATE, cycle);
      end
      default: begin
        inject(first, INJ_LATE, cycle);
        inject(second, INJ_HASH, cycle);
      end
    endcase
    next_cycle(cycle);
    expect_state(first, CH_ISOLATED, "first of two faults");
    expect_state(second, CH_ISOLATED, "second of two faults");
    if (u_model.mode != MODE_1OO2) tb_fail("two faults did not land in 1oo2");
    run_cycles(2);
  endtask

  // 2-2 hash split, or three different hashes among three voters
  task automatic test_hash_split();
    int unsigned cycle;
    bring_up();
    if (seed % 2 == 0) begin
      hash_xor[rotate(0)] = 64'h5;
      hash_xor[rotate(1)] = 64'h5;
    end else begin
      fault_isolates(rotate(3), INJ_CRC);
      hash_xor[rotate(0)] = 64'h5;
      hash_xor[rotate(1)] = 64'h9;
    end
    next_cycle(cycle);
    if (!u_model.trip_latched[TC_HASH_SPLIT]) tb_fail("hash split did not trip");
    for (int i = 0; i < 2; i++) hash_xor[rotate(i)] = '0;
    acknowledge(1);
    run_cycles(1);
    acknowledge(0);
    run_cycles(2);
  endtask

  // two equal full-scale outliers against a high trip, then hysteresis
  task automatic test_analog_outliers();
    int unsigned cycle;
    logic [15:0] values[4];
    write_analog_point(10, point_entry(1000, 50, 200, 1, 5, 1'b1));
    commit_analog();
    bring_up();
    values = '{16'd900, 16'd990, 16'd32767, 16'd32767};
    for (int i = 0; i < 4; i++) begin
      analog_force[rotate(i)] = 1'b1;
      analog_force_point[rotate(i)] = 10;
      analog_force_value[rotate(i)] = values[i];
    end
    next_cycle(cycle);
    if (!u_model.analog_trip[10]) tb_fail("outliers did not trip point 10");
    if (u_model.exp_image[5*32+:32] != 0) tb_fail("group 5 not de-energized by point 10");
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "equal outliers");
    values = '{16'd960, 16'd970, 16'd980, 16'd990};
    for (int i = 0; i < 4; i++) analog_force_value[rotate(i)] = values[i];
    next_cycle(cycle);
    if (!u_model.analog_trip[10]) tb_fail("point 10 left trip inside its hysteresis");
    values = '{16'd900, 16'd910, 16'd920, 16'd930};
    for (int i = 0; i < 4; i++) analog_force_value[rotate(i)] = values[i];
    next_cycle(cycle);
    if (u_model.analog_trip[10]) tb_fail("point 10 stayed in trip below its hysteresis");
    run_cycles(1);
  endtask

  // a lone dissenter in a 1oo2-trip group still trips it
  task automatic test_group_1oo2();
    int unsigned cycle;
    int unsigned chan;
    set_core(CoreGroup1oo2, 32'h0000_0020);
    bring_up();
    chan = rotate(2);
    for (int c = 0; c < NumChan; c++) begin
      demand_force_one[c][5] = 32'h0000_0020;
      demand_force_one[c][6] = 32'h0000_0040;
    end
    demand_force_zero[chan][5] = 32'h0000_0020;
    demand_force_zero[chan][6] = 32'h0000_0040;
    next_cycle(cycle);
    if (u_model.exp_image[165] != 1'b0) tb_fail("output 165 of a 1oo2-trip group not de-energized");
    if (u_model.exp_image[198] != 1'b1) tb_fail("output 198 of a 2oo4 group de-energized");
    expect_state(chan, CH_SUSPECT, "lone demand dissenter");
    demand_force_zero[chan][5] = '0;
    demand_force_zero[chan][6] = '0;
    run_cycles(2);
  endtask

  // down through 2oo3 and 1oo2 to 1oo1, then the degraded timer trips
  task automatic test_degraded();
    int unsigned cycle;
    set_core(CoreDegradedCycles, 3);
    bring_up();
    fault_isolates(rotate(0), INJ_CRC);
    if (u_model.mode != MODE_2OO3) tb_fail("not 2oo3");
    fault_isolates(rotate(1), INJ_SEQ);
    if (u_model.mode != MODE_1OO2) tb_fail("not 1oo2");
    fault_isolates(rotate(2), INJ_MISSING);
    if (u_model.mode != MODE_1OO1) tb_fail("not 1oo1");
    for (int i = 0; i < 4; i++) next_cycle(cycle);
    if (!u_model.trip_latched[TC_DEGRADED]) tb_fail("degraded timer did not trip");
    acknowledge(1);
    run_cycles(1);
  endtask

  // restart refused while running, taken while tripped
  task automatic test_restart();
    int unsigned cycle;
    bring_up();
    chan_cmd(4'hF, CMD_RESTART);
    next_cycle(cycle);
    if (!u_model.restart_refused) tb_fail("restart while running not refused");
    fault_isolates(rotate(0), INJ_CRC);
    software_trip();
    chan_cmd(4'hF, CMD_RESTART);
    next_cycle(cycle);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_PROBATION, "restart");
    startup(ProbationCycles);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "after restart");
    acknowledge(0);
    run_cycles(2);
  endtask

  // software trip latency and the acknowledge refusals
  task automatic test_trip_software();
    int unsigned cycle;
    set_core(CoreAckWindow, 20000);
    bring_up();
    wait_clocks(3000);
    software_trip();
    wait_clocks(200);
    $display("TARGET trip_to_deenergized %0d %0d %s", u_model.trip_to_disable, TripLatencyMax,
             (u_model.trip_disable_seen && u_model.trip_to_disable <= TripLatencyMax) ? "PASS" :
             "FAIL");
    $display("TARGET trip_frame_offered %0d %0d %s", u_model.trip_to_frame, TripLatencyMax,
             (u_model.trip_frame_seen && u_model.trip_to_frame <= TripLatencyMax) ? "PASS" :
             "FAIL");
    if (!u_model.trip_disable_seen || u_model.trip_to_disable > TripLatencyMax) begin
      tb_fail("trip to de-energized over its limit");
    end
    acknowledge(3, 1'b0);
    reg_write(RegAckArm, AckArmKey);
    u_model.do_ack_arm(u_apb.last_done);
    wait_clocks(21000);
    acknowledge(3, 1'b0);
    reg_write(RegAckArm, AckArmKey);
    u_model.do_ack_arm(u_apb.last_done);
    reg_write(RegAckConfirm, 32'h1234_5678);
    reg_check("STATUS after a wrong key", RegStatus, 32'h1, 32'h1);
    acknowledge(0);
    run_cycles(2);
  endtask

  // output module stalls, the window watchdog trips
  task automatic test_trip_watchdog();
    int unsigned cycle;
    longint unsigned start;
    bring_up();
    om_hold = 1'b1;
    start = u_model.wd_last;
    wait_until(start + u_model.cfg(CoreWdogMax) + 200);
    if (!u_model.trip_latched[TC_WATCHDOG]) tb_fail("model saw no watchdog");
    if (out_enable) tb_fail("outputs enabled after the watchdog");
    acknowledge(2);
    om_hold = 1'b0;
    run_cycles(1);
    acknowledge(0);
    run_cycles(2);
  endtask

  // trip during a frame held by the output module
  task automatic test_trip_hold();
    int unsigned cycle;
    bring_up();
    cycle = u_model.eval_cycle + 1;
    wait_until(tick_clock(cycle) + cfg_win_open);
    while (!om_tx_tvalid) @(posedge clk);
    om_hold = 1'b1;
    wait_clocks(4);
    software_trip();
    wait_clocks(100);
    $display("TARGET trip_to_deenergized_held %0d %0d %s", u_model.trip_to_disable, TripLatencyMax,
             (u_model.trip_disable_seen && u_model.trip_to_disable <= TripLatencyMax) ? "PASS" :
             "FAIL");
    if (!u_model.trip_disable_seen || u_model.trip_to_disable > TripLatencyMax) begin
      tb_fail("held link delayed the de-energize");
    end
    acknowledge(2);
    om_hold = 1'b0;
    wait_clocks(500);
    acknowledge(0);
    run_cycles(3);
  endtask

  task automatic test_trip_no_voter();
    int unsigned cycle;
    bring_up();
    chan_cmd(4'hF, CMD_ISOLATE);
    next_cycle(cycle);
    if (!u_model.trip_latched[TC_NO_VOTER]) tb_fail("isolating all did not trip");
    acknowledge(1);
    chan_cmd(4'hF, CMD_RESTART);
    next_cycle(cycle);
    startup(ProbationCycles);
    acknowledge(0);
    run_cycles(1);
  endtask

  // commits with good and wrong crc, failed rules, during evaluation, and the lock
  task automatic test_commit();
    int unsigned cycle;
    logic [31:0] data;
    logic [31:0] status;
    bring_up();

    // good commit and the lock until the boundary
    write_core(CorePersistLimit, 2);
    commit_core();
    write_core(CoreXcheckFilter, 5, 1'b1);
    reg_write(RegCoreCrc, 32'h0, 1'b1);
    reg_write(RegCommitCtrl, 32'h1, 1'b1);
    reg_read(RegCommitStatus, status);
    if (status[1:0] == 0) tb_fail("commit not pending after the request");
    next_cycle(cycle);
    reg_check("PERSIST_LIMIT active", RegCoreActive + 16'(4 * CorePersistLimit), 2);

    // wrong crc
    write_core(CorePersistLimit, 4);
    commit_core(1'b0);
    wait_clocks(200);
    reg_check("COMMIT_STATUS mismatch", RegCommitStatus, 32'h8, 32'hF);
    write_core(CorePersistLimit, 2);
    next_cycle(cycle);
    reg_check("PERSIST_LIMIT kept", RegCoreActive + 16'(4 * CorePersistLimit), 2);

    // failed rule
    write_core(CoreWinOpen, 50000);
    commit_core();
    wait_clocks(200);
    reg_check("COMMIT_STATUS rule", RegCommitStatus, 32'hC, 32'hF);
    write_core(CoreWinOpen, reset_timing(CoreWinOpen));

    // during an evaluation
    cycle = u_model.eval_cycle + 1;
    write_core(CoreDegradedCycles, 7);
    begin
      int unsigned sent[NumChan];
      bit all_sent;
      sent[0] = gen_chan[0].u_chan.frames_sent;
      sent[1] = gen_chan[1].u_chan.frames_sent;
      sent[2] = gen_chan[2].u_chan.frames_sent;
      sent[3] = gen_chan[3].u_chan.frames_sent;
      do begin
        @(posedge clk);
        all_sent = gen_chan[0].u_chan.frames_sent != sent[0] &&
                   gen_chan[1].u_chan.frames_sent != sent[1] &&
                   gen_chan[2].u_chan.frames_sent != sent[2] &&
                   gen_chan[3].u_chan.frames_sent != sent[3];
      end while (!all_sent);
    end
    wait_clocks(20);
    commit_core();
    wait_eval(cycle);
    reg_read(RegCommitStatus, status);
    if (status[1:0] == 0) u_model.apply_commits(64'hFFFF_FFFF_FFFF_FFFF);
    check_status();
    next_cycle(cycle);
    reg_check("DEGRADED_CYCLES active", RegCoreActive + 16'(4 * CoreDegradedCycles), 7);

    // analog table swap shows the old table in the shadow window
    write_analog_point(3, point_entry(-200, 5, 300, 3, 2, 1'b0));
    commit_analog();
    reg_write(RegAnalogShadow + 16'(8 * 5), 32'h1, 1'b1);
    next_cycle(cycle);
    reg_check("analog shadow after swap", RegAnalogShadow + 16'(8 * 3), 32'h0);
    u_model.analog_shadow[6] = '0;
    run_cycles(1);
  endtask

  // status register accesses with wrong protection and strobes
  task automatic test_registers();
    logic [31:0] data;
    bit error;
    logic [31:0] rdata;
    u_apb.access(1'b1, RegCoreShadow, 32'h1, 4'hF, 3'b000, rdata, error);
    if (!error) tb_fail("unprivileged write to a safety register accepted");
    u_apb.access(1'b1, RegAckArm, AckArmKey, 4'h3, 3'b001, rdata, error);
    if (!error) tb_fail("partial strobe write to a key register accepted");
    u_apb.read(16'h0F00, rdata, error);
    if (!error) tb_fail("unmapped read accepted");
    reg_write(RegIrqEnable, 32'h0000_00FF);
    reg_check("IRQ_ENABLE", RegIrqEnable, 32'hFF, 32'hFF);
    startup();
    acknowledge(0);
    run_cycles(1);
  endtask

  // reset in the middle of all four frames
  task automatic test_reset_traffic();
    int unsigned cycle;
    run_cycles(2);
    cycle = u_model.eval_cycle + 1;
    for (int c = 0; c < NumChan; c++) send_offset[c] = 1000;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    wait_until(tick_clock(cycle) + cfg_win_open + 1000 + 120);
    if (ch_rx_tvalid != 4'hF) tb_fail("frames not in flight at the reset");
    hub_reset(20);
    send_offset_random = 1'b1;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 10;
    startup(ProbationCycles);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "after reset in traffic");
    acknowledge(0);
    run_cycles(1);
  endtask

  // an access in the first clock after reset
  task automatic test_reset_apb();
    logic [31:0] data;
    bit error;
    run_cycles(1);
    hub_reset(10);
    u_apb.start_now = 1'b1;
    u_apb.read(RegId, data, error);
    if (error || data != IdValue) tb_fail($sformatf("first access after reset: %08h %0b", data, error));
    if (u_apb.last_done > tick1_clock - FirstTickDelay + 4) tb_fail("first access waited");
    reg_check("TRIP_CAUSE after reset", RegTripCause, 32'h101);
    run_cycles(3);
  endtask

  // reset with an output frame, a trip frame or nothing on the output link; the output module
  // model checks that the first frame after each reset starts with its header and is whole
  task automatic out_reset_frame(string what);
    int unsigned frames;
    longint unsigned ready_clock;
    longint unsigned valid_clock;
    frames = u_om.reset_frames;
    hub_reset(10);

    // the header is offered one clock after the ready outputs rise
    ready_clock = 0;
    valid_clock = 0;
    for (int i = 0; i < 8 && valid_clock == 0; i++) begin
      @(posedge clk);
      if (om_rx_tready && ready_clock == 0) ready_clock = clk_count;
      if (om_tx_tvalid) valid_clock = clk_count;
    end
    if (ready_clock == 0 || valid_clock != ready_clock + 1) begin
      tb_fail($sformatf("%s: om_tx_tvalid at clock %0d, om_rx_tready at %0d", what, valid_clock,
                        ready_clock));
    end

    wait_clocks(4 * OutFrameWords * 100 / om_ready_pct);
    if (u_om.reset_frames == frames) begin
      tb_fail($sformatf("%s: no output frame ended after the reset", what));
    end else if (!u_om.reset_frame_whole) begin
      tb_fail($sformatf("%s: first output frame after the reset not whole", what));
    end
  endtask

  task automatic test_out_reset();
    int unsigned cycle;
    bring_up();
    om_ready_pct = 50;

    // per-cycle frame, outputs energized
    cycle = u_model.eval_cycle + 1;
    wait_until(tick_clock(cycle) + cfg_win_open);
    while (u_om.frame_beats <= HeaderWords + 4) @(posedge clk);
    if (u_om.frame_trip) tb_fail("per-cycle frame in flight has the trip flag");
    out_reset_frame("reset during an output frame");

    // trip frame of a new cause, before the first tick after the reset
    wait_clocks(100);
    software_trip();
    while (u_om.frame_beats <= HeaderWords + 4) @(posedge clk);
    if (!u_om.frame_trip) tb_fail("frame in flight after the software trip is not a trip frame");
    out_reset_frame("reset during a trip frame");

    // idle link
    wait_clocks(200);
    if (om_tx_tvalid || u_om.frame_beats != 0) tb_fail("output link busy before the idle reset");
    out_reset_frame("reset at idle");
    run_cycles(2);
  endtask

  // input skew on one channel keeps the hashes equal
  task automatic test_dr1_skew();
    int unsigned cycle;
    bring_up();
    input_skew[rotate(1)] = 1;
    run_cycles(6);
    input_skew[rotate(1)] = 0;
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "input skew");
    run_cycles(1);
  endtask

  // a one-off demand difference in 1oo2 raises no attribution
  task automatic test_dr2_1oo2();
    int unsigned cycle;
    bring_up();
    fault_isolates(rotate(2), INJ_CRC);
    fault_isolates(rotate(3), INJ_CRC);
    demand_flip_word[rotate(0)] = 3;
    demand_flip_mask[rotate(0)] = 32'h0000_0001;
    next_cycle(cycle);
    demand_flip_mask[rotate(0)] = '0;
    expect_state(rotate(0), CH_ACTIVE, "1oo2 demand difference");
    expect_state(rotate(1), CH_ACTIVE, "1oo2 demand difference");
    run_cycles(2);
  endtask

  // one channel silent from power-up
  task automatic test_dr10_silent();
    int unsigned cycle;
    silent[rotate(3)] = 1'b1;
    startup();
    if (voting_count() != 3) tb_fail("three channels not active");
    next_cycle(cycle);
    expect_state(rotate(3), CH_ISOLATED, "silent channel");
    acknowledge(0);
    run_cycles(2);
  endtask

  // probation in 1oo1 cannot finish, the degraded timer trips
  task automatic test_dr11_probation();
    int unsigned cycle;
    set_core(CoreDegradedCycles, 3);
    silent[rotate(2)] = 1'b1;
    silent[rotate(3)] = 1'b1;

    // the first frame after reset is discarded, so the late channel starts one cycle early
    run_cycles(ProbationCycles - 1);
    silent[rotate(2)] = 1'b0;
    startup(2);
    next_cycle(cycle);
    expect_state(rotate(3), CH_ISOLATED, "silent channel");
    acknowledge(0);
    run_cycles(2);
    fault_isolates(rotate(1), INJ_CRC);
    hash_xor[rotate(2)] = 64'h3;
    for (int i = 0; i < 5; i++) next_cycle(cycle);
    expect_state(rotate(2), CH_PROBATION, "probation in 1oo1");
    if (!u_model.trip_latched[TC_DEGRADED]) tb_fail("degraded timer did not trip");
    run_cycles(1);
  endtask

  // sync frame of a cycle as the channels received it
  task automatic sync_seen(int unsigned chan, int unsigned cycle, output bit seen,
                           output logic [31:0] status, output logic [31:0] agreed0);
    seen = 1'b0;
    case (chan)
      0: if (gen_chan[0].u_chan.sync_seen_known(cycle)) begin
        seen = 1'b1;
        status = gen_chan[0].u_chan.sync_status_of(cycle);
        agreed0 = gen_chan[0].u_chan.sync_agreed0_of(cycle);
      end
      1: if (gen_chan[1].u_chan.sync_seen_known(cycle)) begin
        seen = 1'b1;
        status = gen_chan[1].u_chan.sync_status_of(cycle);
        agreed0 = gen_chan[1].u_chan.sync_agreed0_of(cycle);
      end
      2: if (gen_chan[2].u_chan.sync_seen_known(cycle)) begin
        seen = 1'b1;
        status = gen_chan[2].u_chan.sync_status_of(cycle);
        agreed0 = gen_chan[2].u_chan.sync_agreed0_of(cycle);
      end
      default: if (gen_chan[3].u_chan.sync_seen_known(cycle)) begin
        seen = 1'b1;
        status = gen_chan[3].u_chan.sync_status_of(cycle);
        agreed0 = gen_chan[3].u_chan.sync_agreed0_of(cycle);
      end
    endcase
  endtask

  // a channel isolated at a decision gives no agreed input for that cycle
  task automatic test_r4_agreed_after_decision();
    int unsigned cycle;
    int unsigned target;
    logic [31:0] plant;
    logic [2:0] wanted;
    bit seen;
    logic [31:0] status;
    logic [31:0] agreed0;
    bring_up();
    chan_cmd(4'(1 << rotate(3)), CMD_ISOLATE);
    next_cycle(cycle);
    expect_state(rotate(3), CH_ISOLATED, "isolate command");
    if (u_model.mode != MODE_2OO3) tb_fail("isolate command did not leave 2oo3");

    // point 7 reads 1, 1, 0 on the three voters, and the first has a wrong hash
    target = u_model.eval_cycle + 1;
    plant = plant_input_word(target, 0);
    wanted = 3'b011;
    for (int i = 0; i < 3; i++) begin
      input_flip_word[rotate(i)] = 0;
      input_flip_mask[rotate(i)] = 32'(plant[7] ^ wanted[i]) << 7;
    end
    inject(rotate(0), INJ_HASH, target);
    next_cycle(cycle);
    for (int i = 0; i < 3; i++) begin
      input_flip_mask[rotate(i)] = '0;
      if (u_model.win_payload[rotate(i)][InputBase][7] !== wanted[i]) begin
        tb_fail($sformatf("channel %0d sent input 7 as %0b", rotate(i),
                          u_model.win_payload[rotate(i)][InputBase][7]));
      end
    end
    expect_state(rotate(0), CH_ISOLATED, "hash fault");
    if (u_model.mode != MODE_1OO2) tb_fail("hash fault did not leave 1oo2");
    if (u_model.agreed_slot[target%AgreedSlots][0][7] !== 1'b0) begin
      tb_fail("model agreed input 7 not formed from the voting set after the decision");
    end

    // the tie of the two remaining voters reads 0 in the sync frame two ticks later
    run_cycles(2);
    for (int c = 0; c < NumChan; c++) begin
      sync_seen(c, target + 2, seen, status, agreed0);
      if (!seen) begin
        tb_fail($sformatf("channel %0d received no sync frame for cycle %0d", c, target + 2));
      end else begin
        if (!status[8]) tb_fail($sformatf("sync %0d to channel %0d: agreed data not valid",
                                          target + 2, c));
        if (agreed0[7] !== 1'b0) begin
          tb_fail($sformatf("sync %0d to channel %0d: agreed input 7 is %0b, expected 0",
                            target + 2, c, agreed0[7]));
        end
      end
    end
  endtask

  // output latency with full-rate links and backpressure
  task automatic test_perf();
    for (int c = 0; c < NumChan; c++) begin
      tx_gap_pct[c] = 0;
      sync_ready_pct[c] = 50;
    end
    om_ready_pct = 50;
    bring_up();
    run_cycles(8);
    report_latency();
  endtask

  task automatic report_latency();
    logic [31:0] data;
    reg_read(RegLatency, data);
    $display("latency register %0d latest, %0d largest", data[15:0], data[31:16]);
    u_model.report_latency("output_latency");
  endtask

  // readback mismatch and a pulse test
  task automatic test_readback();
    int unsigned cycle;
    logic [31:0] data;
    bring_up();
    readback_flip[32*9+4] = 1'b1;
    next_cycle(cycle);
    wait_clocks(600);
    reg_check("READBACK_ALARM", RegReadbackAlarm, 32'h0000_0200);
    readback_flip = '0;
    reg_write(RegPulseMask, 32'h0000_00F0);
    reg_write(RegPulseCmd, 32'h8000_0004);
    pulse_fail_mask = 32'h0000_0020;
    next_cycle(cycle);
    wait_clocks(600);
    reg_read(RegPulseResult, data);
    expect_equal("PULSE_RESULT", data, {25'b0, 5'd4, 1'b0, 1'b1}, 32'h7F);
    reg_check("PULSE_FAIL", RegPulseFail, 32'h0000_0020);
    reg_check("READBACK_ALARM clear", RegReadbackAlarm, 32'h0);
    run_cycles(1);
  endtask

  // one output frame followed on the link from its header to its last beat
  task automatic follow_output_frame(output logic [31:0] words[OutFrameWords],
                                     output longint unsigned first, output longint unsigned last,
                                     output bit whole);
    int unsigned beats;
    beats = 0;
    first = 0;
    whole = 1'b0;
    forever begin
      @(posedge clk);
      if (!(om_tx_tvalid && om_tx_tready)) continue;
      if (beats == 0) first = clk_count;
      if (beats < OutFrameWords) words[beats] = om_tx_tdata;
      beats++;
      if (om_tx_tlast) break;
    end
    last = clk_count;
    whole = beats == OutFrameWords && words[0][31:24] == FT_OUTPUT;
  endtask

  // Frame k leaves whole with a one in every group, software trips 3 clocks after its last beat
  // and the trip frame leaves whole at once. The readback of frame k is held until 300 clocks
  // after frame k, so that it arrives after the trip frame and before that frame's readback.
  // With a group, the readback of frame k shows a wrong output in it.
  task automatic readback_across_trip(int group);
    int unsigned cycle;
    int unsigned sent;
    logic [31:0] frame[OutFrameWords];
    logic [31:0] trip[OutFrameWords];
    logic [31:0] alarm;
    logic [31:0] irq_bits;
    logic [31:0] faults;
    int unsigned compares;
    int unsigned rejected;
    longint unsigned first;
    longint unsigned frame_end;
    longint unsigned trip_first;
    longint unsigned trip_end;
    longint unsigned answer_end;
    bit whole;
    string label;
    label = (group < 0) ? "matching readback" : $sformatf("readback wrong in group %0d", group);

    for (int c = 0; c < NumChan; c++) begin
      for (int w = 0; w < DemandWords; w++) demand_force_one[c][w] = 32'h0000_0001;
    end
    next_cycle(cycle);
    if (!out_enable) tb_fail({label, ": outputs not energized"});
    reg_write(RegIrqStatus, 32'h0000_0040);
    reg_check({label, ": READBACK_ALARM before"}, RegReadbackAlarm, 32'h0);
    reg_read(RegReadbackFaults, faults);
    compares = u_model.rb_compares;
    rejected = u_model.rb_faults;

    // frame k and the trip
    readback_gate = 1'b1;
    readback_release = 0;
    sent = u_om.readbacks_sent;
    if (group >= 0) readback_flip[32*group+9] = 1'b1;
    do follow_output_frame(frame, first, frame_end, whole);
    while (!whole || frame[HeaderWords][0]);

    // the module answers on the last beat, so the wrong output is taken off a clock later
    fork
      begin
        @(posedge clk);
        readback_flip = '0;
      end
    join_none
    software_trip();
    $display("%s: frame of cycle %0d from %0d to %0d, SW_TRIP written at %0d", label, frame[1],
             first, frame_end, u_apb.last_done);
    if (u_apb.last_done > frame_end + 4) begin
      tb_fail($sformatf("%s: SW_TRIP at %0d, more than 4 clocks after %0d", label,
                        u_apb.last_done, frame_end));
    end
    for (int g = 0; g < NumGroups; g++) begin
      if (frame[HeaderWords+2+g] == 0) tb_fail($sformatf("%s: group %0d all zero in frame %0d",
                                                          label, g, frame[1]));
    end
    follow_output_frame(trip, trip_first, trip_end, whole);
    $display("%s: trip frame of cycle %0d from %0d to %0d", label, trip[1], trip_first, trip_end);
    if (!whole || !trip[HeaderWords][0] || trip[1] != frame[1]) begin
      tb_fail($sformatf("%s: frame after the trip is not a whole trip frame of cycle %0d", label,
                        frame[1]));
    end
    if (u_om.readbacks_sent != sent) tb_fail({label, ": readback sent while held"});

    // readback of frame k, after the trip frame
    wait_until(frame_end + 300);
    readback_release = 1;
    while (u_om.readbacks_sent == sent) @(posedge clk);
    answer_end = clk_count;
    wait_clocks(4);
    reg_read(RegReadbackAlarm, alarm);
    reg_read(RegIrqStatus, irq_bits);
    $display("%s: readback of frame %0d ended at %0d, READBACK_ALARM %08h, IRQ_STATUS %08h", label,
             frame[1], answer_end, alarm, irq_bits);
    expect_equal({label, ": READBACK_ALARM after the readback of frame k"}, alarm,
                 (group < 0) ? 32'h0 : 32'h1 << group);
    expect_equal({label, ": READBACK_ALARM against the model"}, alarm, u_model.rb_alarm);
    expect_equal({label, ": IRQ_STATUS readback alarm"}, irq_bits, {25'b0, group >= 0, 6'b0},
                 32'h0000_0040);
    reg_check({label, ": READBACK_FAULTS"}, RegReadbackFaults, faults);

    // readback of the trip frame, compared with its zero image
    readback_release = 1;
    while (u_om.readbacks_sent == sent + 1) @(posedge clk);
    answer_end = clk_count;
    wait_clocks(4);
    reg_read(RegReadbackAlarm, alarm);
    $display("%s: readback of the trip frame ended at %0d, READBACK_ALARM %08h", label, answer_end,
             alarm);
    expect_equal({label, ": READBACK_ALARM after the trip frame's readback"}, alarm, 32'h0);
    expect_equal({label, ": READBACK_ALARM against the model"}, alarm, u_model.rb_alarm);
    reg_check({label, ": READBACK_FAULTS after both"}, RegReadbackFaults, faults);
    if (u_model.rb_compares != compares + 2 || u_model.rb_faults != rejected) begin
      tb_fail($sformatf("%s: model compared %0d and rejected %0d of the two readbacks", label,
                        u_model.rb_compares - compares, u_model.rb_faults - rejected));
    end
    reg_check({label, ": IRQ_STATUS after both"}, RegIrqStatus, {25'b0, group >= 0, 6'b0},
              32'h0000_0040);
    readback_gate = 1'b0;

    // release and energize again, once the model has evaluated cycle k, whose trip state it
    // takes from the latest trip only
    for (int c = 0; c < NumChan; c++) begin
      for (int w = 0; w < DemandWords; w++) demand_force_one[c][w] = '0;
    end
    next_cycle(cycle);
    if (cycle != frame[1]) tb_fail($sformatf("%s: evaluation %0d, expected %0d", label, cycle,
                                             frame[1]));
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail({label, ": outputs not enabled after the acknowledge"});
  endtask

  task automatic test_readback_trip_basis();
    om_ready_pct = 100;
    bring_up();
    readback_across_trip(-1);
    readback_across_trip(int'((seed * 7 + 3) % NumGroups));
  endtask

  // evaluation start of a cycle as the hub takes it: the clock after the last expected frame of
  // the window ended, or the clock after the close
  task automatic wait_eval_start(int unsigned cycle, output longint unsigned start);
    bit ended;
    longint unsigned close_clock;
    close_clock = tick_clock(cycle) + cfg_win_close;
    forever begin
      @(posedge clk);
      ended = 1'b1;
      start = 0;
      for (int c = 0; c < NumChan; c++) begin
        if (!u_model.is_voting(u_model.state[c]) && u_model.state[c] != CH_PROBATION) continue;
        if (u_model.win_cycle[c] != cycle || !u_model.win_ended[c]) ended = 1'b0;
        else if (u_model.win_end[c] + 1 > start) start = u_model.win_end[c] + 1;
      end
      if (ended) break;
      if (clk_count > close_clock) begin
        start = close_clock + 1;
        break;
      end
    end
    wait_until(start);
  endtask

  // one held readback let go at a clock, followed to its last beat
  task automatic release_readback(longint unsigned when, output longint unsigned first,
                                  output longint unsigned last);
    int unsigned sent;
    sent = u_om.readbacks_sent;
    wait_until(when);
    readback_release = 1;
    while (u_om.readbacks_sent == sent) @(posedge clk);
    first = u_om.readback_first;
    last = u_om.readback_last;
  endtask

  // bit 1 of every group forced alike on every channel, from the next SYNC frame on
  function automatic void force_demand_bit1(bit value);
    for (int c = 0; c < NumChan; c++) begin
      for (int w = 0; w < DemandWords; w++) begin
        demand_force_one[c][w] = value ? 32'h2 : 32'h0;
        demand_force_zero[c][w] = value ? 32'h0 : 32'h2;
      end
    end
  endfunction

  function automatic void release_demand();
    for (int c = 0; c < NumChan; c++) begin
      for (int w = 0; w < DemandWords; w++) begin
        demand_force_one[c][w] = '0;
        demand_force_zero[c][w] = '0;
      end
    end
  endfunction

  function automatic bit image_bit1_is(logic [31:0] words[OutFrameWords], bit value);
    for (int g = 0; g < NumGroups; g++) if (words[HeaderWords+2+g][1] != value) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit image_zero(logic [31:0] words[OutFrameWords]);
    for (int g = 0; g < NumGroups; g++) if (words[HeaderWords+2+g] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // READBACK_ALARM, READBACK_FAULTS and IRQ_STATUS bit 6 after a readback, and the model's count
  // of compared and rejected readbacks
  task automatic check_readback(string label, logic [31:0] expected, logic [31:0] faults,
                                bit irq_expected, int unsigned compares, int unsigned rejected);
    logic [31:0] alarm;
    logic [31:0] irq_bits;
    wait_clocks(4);
    reg_read(RegReadbackAlarm, alarm);
    reg_read(RegIrqStatus, irq_bits);
    $display("%s: READBACK_ALARM %08h, IRQ_STATUS %08h", label, alarm, irq_bits);
    expect_equal({label, ": READBACK_ALARM"}, alarm, expected);
    expect_equal({label, ": READBACK_ALARM against the model"}, alarm, u_model.rb_alarm);
    expect_equal({label, ": IRQ_STATUS readback alarm"}, irq_bits, {25'b0, irq_expected, 6'b0},
                 32'h0000_0040);
    reg_check({label, ": READBACK_FAULTS"}, RegReadbackFaults, faults);
    if (u_model.rb_compares != compares || u_model.rb_faults != rejected) begin
      tb_fail($sformatf("%s: model compared %0d and rejected %0d readbacks, expected %0d and %0d",
                        label, u_model.rb_compares, u_model.rb_faults, compares, rejected));
    end
  endtask

  // The readback of frame k, wrong in group 5, is held until about 64,600 clocks after the last
  // beat of frame k, and the module stalls frame k+1 for 2,500 clocks from its first offer, so
  // the readback ends while frame k+1 is in flight. The readback of frame k+1, wrong in another
  // group, then ends inside frame k+2 on a free link. Bit 1 of every group changes from frame to
  // frame, so a compare with a later image would show in every group.
  task automatic test_readback_late_basis();
    int unsigned cycle;
    int unsigned k;
    int unsigned group;
    int unsigned latency;
    int unsigned compares;
    int unsigned rejected;
    logic [31:0] faults;
    logic [31:0] frame[OutFrameWords];
    logic [31:0] next_frame[OutFrameWords];
    logic [31:0] third[OutFrameWords];
    longint unsigned first;
    longint unsigned frame_end;
    longint unsigned next_start;
    longint unsigned next_offer;
    longint unsigned next_first;
    longint unsigned next_end;
    longint unsigned third_start;
    longint unsigned third_first;
    longint unsigned third_end;
    longint unsigned answer_first[2];
    longint unsigned answer_last[2];
    bit whole;

    // frames of fixed timing, so that each evaluation starts a period after the one before
    om_ready_pct = 100;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    group = (seed * 11 + 17) % NumGroups;
    if (group == 5) group = 6;
    bring_up();
    u_rec.clear_expected();

    // frame k with bit 1 clear, its readback held
    force_demand_bit1(1'b0);
    next_cycle(cycle);
    k = cycle + 1;
    wait_clocks(200);
    if (u_om.readbacks_sent != u_om.frames_whole) tb_fail("late basis: readbacks waiting before frame k");
    readback_gate = 1'b1;
    readback_release = 0;
    readback_flip[32*5+9] = 1'b1;
    do follow_output_frame(frame, first, frame_end, whole);
    while (!whole || frame[HeaderWords][0]);
    @(posedge clk);
    readback_flip = '0;
    readback_flip[32*group+20] = 1'b1;
    force_demand_bit1(1'b1);
    $display("late basis: frame of cycle %0d from %0d to %0d", frame[1], first, frame_end);
    if (frame[1] != k) tb_fail($sformatf("late basis: frame of cycle %0d, expected %0d", frame[1], k));
    if (!image_bit1_is(frame, 1'b0)) tb_fail("late basis: bit 1 set in a group of frame k");
    reg_write(RegIrqStatus, 32'h0000_0040);
    soe_discard();
    reg_read(RegReadbackFaults, faults);
    compares = u_model.rb_compares;
    rejected = u_model.rb_faults;

    // frame k+1 stalled from its first offer, the readback of frame k ending inside it
    wait_until(tick_clock(k + 1) + cfg_win_open);
    om_hold = 1'b1;
    wait_eval_start(k + 1, next_start);
    while (!om_tx_tvalid) @(posedge clk);
    next_offer = clk_count;
    fork
      begin
        wait_until(next_offer + 2500);
        om_hold = 1'b0;
      end
    join_none
    release_readback(frame_end + 64598, answer_first[0], answer_last[0]);
    $display("late basis: evaluation %0d started at %0d, frame offered at %0d", k + 1, next_start,
             next_offer);
    $display("late basis: readback of frame %0d from %0d to %0d, %0d and %0d clocks after its last beat",
             k, answer_first[0], answer_last[0], answer_first[0] - frame_end,
             answer_last[0] - frame_end);
    check_readback("late basis: readback of frame k", 32'h0000_0020, faults, 1'b1, compares + 1,
                   rejected);
    follow_output_frame(next_frame, next_first, next_end, whole);
    $display("late basis: frame of cycle %0d from %0d to %0d, %0d clocks after the readback", next_frame[1],
             next_first, next_end, next_end - answer_last[0]);
    if (!whole || next_frame[1] != k + 1 || next_frame[HeaderWords][0]) begin
      tb_fail($sformatf("late basis: frame after frame k is not a whole frame of cycle %0d", k + 1));
    end
    if (!image_bit1_is(next_frame, 1'b1)) tb_fail("late basis: bit 1 clear in a group of frame k+1");
    if (answer_last[0] <= next_offer || answer_last[0] >= next_end) begin
      tb_fail("late basis: readback of frame k did not end while frame k+1 was in flight");
    end

    // the readback of frame k+1 ends after vote pass k+2 has started and before frame k+2 ends
    @(posedge clk);
    readback_flip = '0;
    force_demand_bit1(1'b0);
    reg_write(RegIrqStatus, 32'h0000_0040);
    compares = u_model.rb_compares;
    rejected = u_model.rb_faults;
    latency = int'(next_offer - next_start);
    wait_eval_start(k + 2, third_start);
    fork
      follow_output_frame(third, third_first, third_end, whole);
      release_readback(third_start + latency - 21, answer_first[1], answer_last[1]);
    join
    $display("late basis: evaluation %0d started at %0d, frame of cycle %0d from %0d to %0d",
             k + 2, third_start, third[1], third_first, third_end);
    $display("late basis: readback of frame %0d from %0d to %0d", k + 1, answer_first[1],
             answer_last[1]);
    if (!whole || third[1] != k + 2 || third[HeaderWords][0]) begin
      tb_fail($sformatf("late basis: frame after frame k+1 is not a whole frame of cycle %0d", k + 2));
    end
    if (!image_bit1_is(third, 1'b0)) tb_fail("late basis: bit 1 set in a group of frame k+2");
    if (answer_last[1] <= third_first || answer_last[1] >= third_end) begin
      tb_fail("late basis: readback of frame k+1 did not end inside frame k+2");
    end
    check_readback("late basis: readback of frame k+1", 32'h1 << group, faults, 1'b1, compares + 1,
                   rejected);

    // the readback of frame k+2 at once
    readback_gate = 1'b0;
    while (u_om.readbacks_sent != u_om.frames_whole) @(posedge clk);
    check_readback("late basis: readback of frame k+2", 32'h0, faults, 1'b1, compares + 2, rejected);

    u_rec.expect_event(EV_READBACK, 6'd5, k, answer_first[0], answer_last[0] + 16,
                       "late readback of frame k");
    u_rec.expect_event(EV_READBACK, 6'(group), k + 1, answer_first[1], answer_last[1] + 16,
                       "readback of frame k+1 inside frame k+2");
    soe_read_all();
    u_rec.check_records(1'b0);

    release_demand();
    next_cycle(cycle);
    if (cycle != k + 2) tb_fail($sformatf("late basis: evaluation %0d, expected %0d", cycle, k + 2));
    if (u_model.eval_start_of(k + 1) != next_start || u_model.eval_start_of(k + 2) != third_start) begin
      tb_fail($sformatf("late basis: evaluations started at %0d and %0d, the model has %0d and %0d",
                        next_start, third_start, u_model.eval_start_of(k + 1),
                        u_model.eval_start_of(k + 2)));
    end
    run_cycles(1);
  endtask

  // Trip in evaluation k, by software about 100 clocks after its start or by its decision. The
  // trip frame of cycle k is sent whole, and its readback, wrong in one group, is let go 23
  // clocks after the per-cycle frame of cycle k is offered, so that this frame ends during the
  // reception. The readback of the per-cycle frame follows 20 clocks after it.
  task automatic readback_trip_overlap(bit software, int unsigned group);
    string label;
    int unsigned cycle;
    int unsigned k;
    int unsigned compares;
    int unsigned rejected;
    logic [31:0] faults;
    logic [31:0] alarm;
    logic [31:0] model_alarm;
    logic [31:0] trip[OutFrameWords];
    logic [31:0] frame[OutFrameWords];
    longint unsigned start;
    longint unsigned trip_first;
    longint unsigned trip_end;
    longint unsigned offer;
    longint unsigned first;
    longint unsigned frame_end;
    longint unsigned answer_first[2];
    longint unsigned answer_last[2];
    bit whole;
    bit frame_whole;
    label = software ? "software trip" : "decision trip";

    // a hash split latched by the decision of evaluation k
    k = u_model.eval_cycle + 1;
    if (!software) begin
      hash_xor[rotate(0)] = 64'h5;
      hash_xor[rotate(1)] = 64'h5;
    end
    wait_clocks(200);
    if (u_om.readbacks_sent != u_om.frames_whole) tb_fail({label, ": readbacks waiting before the trip"});
    reg_write(RegIrqStatus, 32'h0000_0040);
    reg_read(RegReadbackFaults, faults);
    compares = u_model.rb_compares;
    rejected = u_model.rb_faults;
    readback_gate = 1'b1;
    readback_release = 0;
    readback_flip = '0;
    readback_flip[32*group+3] = 1'b1;

    wait_eval_start(k, start);
    if (software) begin
      wait_until(start + 100);
      software_trip();
      $display("%s: evaluation %0d started at %0d, SW_TRIP written at %0d", label, k, start,
               u_apb.last_done);
    end else begin
      $display("%s: evaluation %0d started at %0d", label, k, start);
    end
    follow_output_frame(trip, trip_first, trip_end, whole);
    @(posedge clk);
    readback_flip = '0;
    $display("%s: trip frame of cycle %0d from %0d to %0d", label, trip[1], trip_first, trip_end);
    if (!whole || !trip[HeaderWords][0] || trip[1] != k || !image_zero(trip)) begin
      tb_fail($sformatf("%s: first frame after the trip is not a whole trip frame of cycle %0d", label, k));
    end

    // the per-cycle frame of cycle k ends during the trip frame's readback
    fork
      follow_output_frame(frame, first, frame_end, frame_whole);
      begin
        while (!om_tx_tvalid) @(posedge clk);
        offer = clk_count;
        release_readback(offer + 23, answer_first[0], answer_last[0]);
      end
    join
    $display("%s: frame of cycle %0d from %0d to %0d (%0d clocks after the evaluation start)", label,
             frame[1], first, frame_end, frame_end - start);
    $display("%s: readback of the trip frame from %0d to %0d (%0d and %0d clocks after the evaluation start)",
             label, answer_first[0], answer_last[0], answer_first[0] - start, answer_last[0] - start);
    if (!frame_whole || !frame[HeaderWords][0] || frame[1] != k || !image_zero(frame)) begin
      tb_fail($sformatf("%s: frame after the trip frame is not a whole tripped frame of cycle %0d",
                        label, k));
    end
    if (first != offer) tb_fail($sformatf("%s: frame offered at %0d, first beat at %0d", label, offer, first));
    if (answer_first[0] >= frame_end || answer_last[0] <= frame_end) begin
      tb_fail({label, ": per-cycle frame did not end during the trip frame's readback"});
    end
    if (!software && (answer_first[0] < trip_end + 20 || answer_first[0] > trip_end + 200)) begin
      tb_fail($sformatf("%s: trip frame answered %0d clocks after its last beat", label,
                        answer_first[0] - trip_end));
    end

    // the per-cycle frame's readback 20 clocks after the first, the alarm read between them
    fork
      release_readback(answer_last[0] + 18, answer_first[1], answer_last[1]);
      begin
        wait_clocks(2);
        reg_read(RegReadbackAlarm, alarm);
        model_alarm = u_model.rb_alarm;
      end
    join
    $display("%s: READBACK_ALARM %08h after the trip frame's readback, read at %0d", label, alarm,
             u_apb.last_done);
    $display("%s: readback of the per-cycle frame from %0d to %0d", label, answer_first[1],
             answer_last[1]);
    if (u_apb.last_done >= answer_first[1]) tb_fail({label, ": READBACK_ALARM read after the second readback began"});
    expect_equal({label, ": READBACK_ALARM after the trip frame's readback"}, alarm, 32'h1 << group);
    expect_equal({label, ": READBACK_ALARM against the model"}, alarm, model_alarm);
    check_readback({label, ": readback of the per-cycle frame"}, 32'h0, faults, 1'b1, compares + 2,
                   rejected);
    readback_gate = 1'b0;

    // release once the model has evaluated cycle k, and for the split a cycle without it
    hash_xor[rotate(0)] = '0;
    hash_xor[rotate(1)] = '0;
    next_cycle(cycle);
    if (cycle != k) tb_fail($sformatf("%s: evaluation %0d, expected %0d", label, cycle, k));
    if (u_model.eval_start_of(k) != start) begin
      tb_fail($sformatf("%s: evaluation started at %0d, the model has %0d", label, start,
                        u_model.eval_start_of(k)));
    end
    if (!software) begin
      if (!u_model.trip_latched[TC_HASH_SPLIT]) tb_fail({label, ": model latched no hash split"});
      next_cycle(cycle);
    end
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail({label, ": outputs not enabled after the acknowledge"});
  endtask

  task automatic test_readback_trip_overlap();
    int unsigned group;
    om_ready_pct = 100;
    bring_up();
    group = (seed * 5 + 2) % NumGroups;
    readback_trip_overlap(1'b1, group);
    readback_trip_overlap(1'b0, (group + 9) % NumGroups);
  endtask

  // every refused confirm sets IRQ_STATUS bit 7, also when STATUS bits 11:9 already show its reasons
  task automatic test_ack_refuse_irq();
    logic [31:0] data;
    longint unsigned confirm;
    int refusal;
    reg_write(RegIrqEnable, 32'h0000_0080);
    wait_clocks(200);
    for (int i = 0; i < 3; i++) begin
      reg_read(RegIrqStatus, data);
      if (data[7] || irq) tb_fail($sformatf("confirm %0d: IRQ_STATUS %08h, irq_o %0b before it", i,
                                            data, irq));
      reg_write(RegAckConfirm, AckConfirmKey);
      confirm = u_apb.last_done;
      refusal = u_model.do_ack_confirm(confirm);
      if (refusal != 3) tb_fail($sformatf("confirm %0d: model refusal %0d, expected 3", i, refusal));
      reg_check($sformatf("confirm %0d: STATUS", i), RegStatus,
                {20'b0, u_model.ack_status, 7'b0, u_model.tripped()}, 32'h0000_0F01);
      reg_check($sformatf("confirm %0d: STATUS ack bits", i), RegStatus, 32'h0000_0A00,
                32'h0000_0F00);
      reg_read(RegIrqStatus, data);
      $display("confirm %0d refused at %0d: IRQ_STATUS %08h read at %0d", i, confirm, data,
               u_apb.last_done);
      if (!data[7]) tb_fail($sformatf("confirm %0d refused, IRQ_STATUS bit 7 clear", i));
      if (!irq) tb_fail($sformatf("confirm %0d refused, irq_o low with bit 7 enabled", i));
      reg_write(RegIrqStatus, 32'h0000_0080);
      reg_read(RegIrqStatus, data);
      if (data[7]) tb_fail($sformatf("confirm %0d: IRQ_STATUS bit 7 not cleared", i));
    end
    run_cycles(1);
  endtask

  // campaign figures, printed as the campaign runs so that a stopped run still gives them
  int unsigned campaign_first_cycle;
  int unsigned campaign_faults[6];
  int unsigned campaign_misses;
  int unsigned campaign_restarts;
  int unsigned campaign_check_errors;

  // Every format here is a literal, because a format held in a string variable is printed as
  // plain text.
  task automatic campaign_report(string label);
    int unsigned total = 0;
    string faults;
    string results;
    foreach (campaign_faults[k]) total += campaign_faults[k];
    faults = $sformatf("%0d faults (crc %0d, seq %0d, late %0d, hash %0d, demand %0d, input %0d)",
                       total, campaign_faults[0], campaign_faults[1], campaign_faults[2],
                       campaign_faults[3], campaign_faults[4], campaign_faults[5]);
    results = $sformatf("%0d isolation misses, %0d independent output mismatches, %0d voted output mismatches",
                        campaign_misses, u_model.independent_mismatches,
                        u_model.check_errors - campaign_check_errors);
    $display("%s: %0d cycles, %s, %s, %0d resyncs started, %0d committed, %0d restarts", label,
             u_model.eval_cycle - campaign_first_cycle, faults, results, u_model.resync_started,
             u_model.resync_committed, campaign_restarts);
    $fflush();
  endtask

  // the channel state as the block reports it
  task automatic block_state(int unsigned chan, output chan_state_e state);
    logic [31:0] data;
    reg_read(RegChanState, data);
    state = chan_state_e'(data[4*chan+:3]);
  endtask

  function automatic bit channels_rejoining();
    for (int c = 0; c < NumChan; c++) begin
      if (u_model.state[c] == CH_ISOLATED || u_model.state[c] == CH_RESYNC ||
          u_model.state[c] == CH_PROBATION) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Random faults, and every faulty channel leaves the vote when found. With rejoin set, isolated
  // channels come back through AUTO_RESYNC and probation, and faults are injected only while at
  // least three channels vote.
  task automatic test_campaign(int unsigned cycles, bit rejoin = 1'b0);
    int unsigned cycle;
    int unsigned chan;
    int unsigned kind;
    int unsigned wait_count;
    int unsigned next_report;
    chan_state_e seen;
    inject_e one_shot[4];
    one_shot = '{INJ_CRC, INJ_SEQ, INJ_LATE, INJ_HASH};
    bring_up();
    if (rejoin) set_core(CoreAutoResync, 32'hF);
    campaign_first_cycle = u_model.eval_cycle;
    campaign_check_errors = u_model.check_errors;
    next_report = 10;

    // count the safety cycles evaluated, which restarts and persistent faults advance by more than one
    while (u_model.eval_cycle - campaign_first_cycle < cycles) begin
      if (rejoin && u_model.eval_cycle - campaign_first_cycle >= next_report) begin
        campaign_report("campaign progress");
        next_report = u_model.eval_cycle - campaign_first_cycle + 10;
      end
      if (voting_count() < 3) begin
        if (rejoin && voting_count() >= 2 && channels_rejoining()) begin
          next_cycle(cycle);
          continue;
        end
        software_trip();
        chan_cmd(4'hF, CMD_RESTART);
        for (int c = 0; c < NumChan; c++) begin
          demand_flip_mask[c] = '0;
          input_flip_mask[c] = '0;
        end
        next_cycle(cycle);
        startup(ProbationCycles);
        acknowledge(0);
        campaign_restarts++;
        continue;
      end
      chan = $urandom_range(NumChan - 1, 0);
      while (!u_model.exp_voting[chan]) chan = (chan + 1) % NumChan;
      kind = $urandom_range(5, 0);
      if ($urandom_range(99, 0) < 40) begin
        campaign_faults[kind]++;
        if (kind < 4) begin
          inject(chan, one_shot[kind], u_model.eval_cycle + 1);
          next_cycle(cycle);
          block_state(chan, seen);
          if (seen != CH_ISOLATED) begin
            campaign_misses++;
            tb_fail($sformatf("cycle %0d: %s on channel %0d not isolated, block shows %s", cycle,
                              inject_name(one_shot[kind]), chan, seen.name()));
          end
          if (u_model.state[chan] != CH_ISOLATED) begin
            tb_fail($sformatf("cycle %0d: model did not isolate channel %0d", cycle, chan));
          end
          continue;
        end
        if (kind == 4) begin
          demand_flip_word[chan] = $urandom_range(DemandWords - 1, 0);
          demand_flip_mask[chan] = 32'h1 << $urandom_range(31, 0);
        end else begin
          input_flip_word[chan] = $urandom_range(InputWords - 1, 0);
          input_flip_mask[chan] = 32'h1 << $urandom_range(31, 0);
        end
        wait_count = 0;
        do begin
          next_cycle(cycle);
          block_state(chan, seen);
          wait_count++;
        end while (seen != CH_ISOLATED && wait_count < 8);
        demand_flip_mask[chan] = '0;
        input_flip_mask[chan] = '0;
        if (seen != CH_ISOLATED) begin
          campaign_misses++;
          tb_fail($sformatf("persistent disagreement on channel %0d not isolated, block shows %s",
                            chan, seen.name()));
        end
      end else begin
        next_cycle(cycle);
      end
    end
    campaign_report("campaign");
    $display("TARGET fault_isolation_misses %0d 0 %s", campaign_misses,
             campaign_misses == 0 ? "PASS" : "FAIL");
    $display("TARGET voted_output_mismatches %0d 0 %s",
             u_model.check_errors - campaign_check_errors,
             u_model.check_errors == campaign_check_errors ? "PASS" : "FAIL");
    $display("TARGET independent_output_mismatches %0d 0 %s", u_model.independent_mismatches,
             u_model.independent_mismatches == 0 ? "PASS" : "FAIL");
    $display("independent check: %s", u_model.independent_summary());
  endtask

  // verdict

  task automatic finish_test();
    tb_done = 1'b1;
    if (u_model.check_errors != 0 || error_count != 0) begin
      $error("TEST FAILED %s: %0d errors", test_name, error_count);
    end else begin
      $display("TEST PASSED %s", test_name);
    end
    $finish;
  endtask

  // Every test runs in an initial block of its own, so that the simulator compiles each
  // one as a separate routine instead of one routine holding the whole suite.
  bit tests_ready;
  bit test_found;

  `define ERY_TB_TEST(NAME, BODY) \
    initial begin \
      wait (tests_ready); \
      if (test_name == NAME) begin \
        test_found = 1'b1; \
        BODY; \
        finish_test(); \
      end \
    end

  initial begin
    hub_in_reset = 1'b1;
    reset_epoch = 1;
    tick1_clock = 64'hFFFF_FFFF_FFFF;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", campaign_cycles)) campaign_cycles = 60;
    if (!$value$plusargs("cycle_cap=%d", cycle_cap)) cycle_cap = 0;
    seed_state = seed;
    void'($urandom(seed_state));
    clear_stimulus();
    cycle_limit = 60;
    u_port.jtag_reset();
    hub_reset(10);
    $display("test %s seed %0d", test_name, seed);
    fault_set_a = '{INJ_CRC, INJ_SEQ, INJ_CYCLE, INJ_LENGTH};
    fault_set_b = '{INJ_ID, INJ_LATE, INJ_MISSING, INJ_EARLY};
    tests_ready = 1'b1;
  end

  initial begin
    wait (tests_ready);
    @(posedge clk);
    if (!test_found) begin
      tb_fail({"unknown test ", test_name});
      finish_test();
    end
  end

  `ERY_TB_TEST("smoke", test_smoke())
  `ERY_TB_TEST("rx_faults_a", test_rx_faults(1'b0))
  `ERY_TB_TEST("rx_faults_b", test_rx_faults(1'b1))
  `ERY_TB_TEST("rx_faults_c", test_rx_faults_c())
  `ERY_TB_TEST("window_close", test_window_close())
  `ERY_TB_TEST("babble", test_babble())
  `ERY_TB_TEST("cmp_faults", test_cmp_faults())
  `ERY_TB_TEST("xcheck_faults", test_xcheck_faults())
  `ERY_TB_TEST("two_faults", test_two_faults())
  `ERY_TB_TEST("hash_split", test_hash_split())
  `ERY_TB_TEST("analog_outliers", test_analog_outliers())
  `ERY_TB_TEST("group_1oo2", test_group_1oo2())
  `ERY_TB_TEST("degraded", test_degraded())
  `ERY_TB_TEST("restart", test_restart())
  `ERY_TB_TEST("trip_software", test_trip_software())
  `ERY_TB_TEST("trip_watchdog", test_trip_watchdog())
  `ERY_TB_TEST("trip_hold", test_trip_hold())
  `ERY_TB_TEST("trip_no_voter", test_trip_no_voter())
  `ERY_TB_TEST("commit", test_commit())
  `ERY_TB_TEST("registers", test_registers())
  `ERY_TB_TEST("reset_traffic", test_reset_traffic())
  `ERY_TB_TEST("reset_apb", test_reset_apb())
  `ERY_TB_TEST("out_reset", test_out_reset())
  `ERY_TB_TEST("dr1_skew", test_dr1_skew())
  `ERY_TB_TEST("dr2_1oo2", test_dr2_1oo2())
  `ERY_TB_TEST("dr10_silent", test_dr10_silent())
  `ERY_TB_TEST("dr11_probation", test_dr11_probation())
  `ERY_TB_TEST("r4_agreed_after_decision", test_r4_agreed_after_decision())
  `ERY_TB_TEST("perf", test_perf())
  `ERY_TB_TEST("readback", test_readback())
  `ERY_TB_TEST("readback_trip_basis", test_readback_trip_basis())
  `ERY_TB_TEST("readback_late_basis", test_readback_late_basis())
  `ERY_TB_TEST("readback_trip_overlap", test_readback_trip_overlap())
  `ERY_TB_TEST("ack_refuse_irq", test_ack_refuse_irq())
  `ERY_TB_TEST("campaign", begin cycle_limit = campaign_cycles + 80; test_campaign(campaign_cycles); end)
  `ERY_TB_TEST("campaign_long", begin
    cycle_limit = LongCampaignCycles + 120;
    test_campaign(LongCampaignCycles, 1'b1);
  end)
