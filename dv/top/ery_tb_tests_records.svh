  // unit windows of the recorder, tracker and port
  localparam logic [15:0] RegDiagOverrun = 16'h508;
  localparam logic [15:0] RegSoeCtrl = 16'h600;
  localparam logic [15:0] RegSoeStatus = 16'h604;
  localparam logic [15:0] RegSoeDataLo = 16'h608;
  localparam logic [15:0] RegSoeDataHi = 16'h60C;
  localparam logic [15:0] RegSoeDropped = 16'h610;
  localparam logic [15:0] RegSoeOverwritten = 16'h614;
  localparam logic [15:0] RegSoeEcc = 16'h618;
  localparam logic [15:0] RegProofCtrl = 16'h700;
  localparam logic [15:0] RegProofStatus = 16'h704;
  localparam logic [15:0] RegProofInterval = 16'h708;
  localparam logic [15:0] RegProofCover = 16'h70C;
  localparam logic [15:0] RegProofSel = 16'h710;
  localparam logic [15:0] RegProofEntryLo = 16'h714;
  localparam logic [15:0] RegProofEntryHi = 16'h718;
  localparam logic [15:0] RegProofOverdue = 16'h720;
  localparam logic [15:0] RegProofRecord = 16'h740;
  localparam logic [15:0] RegPortStatus = 16'h800;
  localparam logic [15:0] RegPortCount = 16'h804;
  localparam logic [15:0] RegPortIv = 16'h808;
  localparam logic [15:0] RegPortTrng = 16'h80C;

  localparam logic [7:0] DiagMarkIn = 8'hA5;
  localparam logic [7:0] DiagMarkOut = 8'h5A;
  localparam int unsigned ProofIntervalReset = 3_600_000;

  // clocks with the outputs disabled while a test watches them
  int unsigned enable_drops;
  bit watch_enable;

  always @(posedge clk) if (watch_enable && out_enable !== 1'b1) enable_drops++;

  // tester side of the diagnostic port
  int unsigned port_idle = 24;
  int unsigned port_made;
  int unsigned port_refused;
  bit port_after_drop;
  logic [79:0] port_iv;

  task automatic port_ir(tap_instr_e instr);
    logic [TapIrWidth-1:0] captured;
    u_port.shift_ir(instr, captured);
    if (captured !== 4'b0001) tb_fail($sformatf("port: Capture-IR shows %04b", captured));
  endtask

  task automatic port_idcode();
    logic [127:0] data_out;
    port_ir(IR_IDCODE);
    u_port.shift_dr(32, '0, data_out);
    expect_equal("IDCODE", data_out[31:0], TapIdcode);
  endtask

  task automatic port_getiv(output logic [79:0] iv, output bit valid);
    logic [127:0] data_out;
    port_ir(IR_GETIV);
    u_port.shift_dr(81, '0, data_out);
    iv = data_out[79:0];
    valid = data_out[80];
  endtask

  // wait for the keystream, read the IV and start the tester's keystream on it
  task automatic port_open();
    logic [31:0] status;
    longint unsigned deadline;
    bit valid;
    bit error;
    wait_clocks(200);
    deadline = clk_count + 20000;
    do begin
      wait_clocks(40);
      u_apb.read(RegPortStatus, status, error);
    end while ((error || status[3:0] != 4'hF) && clk_count < deadline);
    if (error || status[3:0] != 4'hF) begin
      tb_fail($sformatf("port: PORT_STATUS %08h, no keystream", status));
    end
    port_getiv(port_iv, valid);
    if (!valid) tb_fail("port: GETIV shows no valid IV while the keystream flows");
    if (!u_port.exp_iv_known || port_iv !== u_port.exp_iv) begin
      tb_fail($sformatf("port: IV %020h, drawn from the entropy words %020h", port_iv,
                        u_port.exp_iv));
    end
    u_triv.start_session(u_port.otp_key_o, port_iv);
    port_ir(IR_DIAG);
    port_after_drop = 1'b0;
  endtask

  function automatic logic [63:0] diag_frame(bit write, logic [15:0] addr, logic [31:0] wdata);
    return {DiagMarkIn, 7'b0, write, addr, wdata};
  endfunction

  // Pause-DR or Pause-IR entered from Exit1 and left to Exit2
  int unsigned pause_cuts;
  int unsigned pause_longest = 12;

  task automatic tap_pause();
    u_port.tck_move(1'b0);
    repeat ($urandom_range(pause_longest, 1)) u_port.tck_move(1'b0);
    u_port.tck_move(1'b1);
  endtask

  // count bits from a shift state to its Exit1 state, through Pause at each cut
  task automatic shift_paused(input int unsigned count, input logic [127:0] data_in,
                              output logic [127:0] data_out, input int unsigned cuts);
    logic [127:0] part;
    int unsigned done;
    int unsigned length;
    data_out = '0;
    done = 0;
    for (int c = 0; c <= cuts; c++) begin
      length = (c == cuts) ? count - done : $urandom_range(count - done - (cuts - c), 1);
      u_port.shift_bits(length, data_in >> done, part, 1'b1);
      data_out |= part << done;
      done += length;
      if (c < cuts) begin
        tap_pause();
        u_port.tck_move(1'b0);
      end
    end
  endtask

  // from Exit1 to Update, directly or through Pause, then Run-Test/Idle
  task automatic update_paused();
    if ($urandom_range(1, 0) != 0) tap_pause();
    u_port.tck_move(1'b1);
    u_port.tck_move(1'b0);
  endtask

  task automatic shift_dr_paused(input int unsigned count, input logic [127:0] data_in,
                                 output logic [127:0] data_out, input int unsigned cuts);
    u_port.tck_move(1'b1);
    u_port.tck_move(1'b0);
    u_port.tck_move(1'b0);
    shift_paused(count, data_in, data_out, cuts);
    update_paused();
  endtask

  task automatic shift_ir_paused(input logic [TapIrWidth-1:0] instr,
                                 output logic [TapIrWidth-1:0] captured);
    logic [127:0] data_out;
    u_port.tck_move(1'b1);
    u_port.tck_move(1'b1);
    u_port.tck_move(1'b0);
    u_port.tck_move(1'b0);
    shift_paused(TapIrWidth, 128'(instr), data_out, 1);
    captured = data_out[TapIrWidth-1:0];
    update_paused();
  endtask

  // one DIAG scan under the keystream
  task automatic diag_scan(input logic [63:0] plain, output logic [63:0] captured,
                           output logic [63:0] raw);
    logic [127:0] z_in;
    logic [127:0] z_out;
    logic [127:0] data_out;
    u_port.tap_idle(port_idle);
    u_triv.pairs(64, z_in, z_out);
    if (pause_cuts == 0) u_port.shift_dr(64, 128'(plain) ^ z_in, data_out);
    else shift_dr_paused(64, 128'(plain) ^ z_in, data_out, pause_cuts);
    raw = data_out[63:0];
    captured = raw ^ z_out[63:0];
  endtask

  // the access scan, then empty scans that capture its result
  task automatic port_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output diag_status_e status);
    logic [63:0] captured;
    logic [63:0] raw;
    int unsigned tries;
    diag_scan(diag_frame(write, addr, wdata), captured, raw);
    if (port_after_drop && captured[50:49] != DS_INVALID) begin
      tb_fail($sformatf("port: capture after a dropped scan shows status %0d", captured[50:49]));
    end
    port_made++;
    tries = 0;
    do begin
      diag_scan('0, captured, raw);
      tries++;
    end while (captured[50:49] == DS_PENDING && tries < 4);
    port_after_drop = 1'b1;
    if (captured[63:56] != DiagMarkOut || captured[55:51] != 0) begin
      tb_fail($sformatf("port: access %04h captured %016h, raw %016h, not deciphered", addr,
                        captured, raw));
    end else begin
      expect_equal("port capture address", 32'(captured[47:32]), 32'(addr));
      expect_equal("port capture write flag", 32'(captured[48]), 32'(write));
    end
    rdata = captured[31:0];
    status = diag_status_e'(captured[50:49]);
  endtask

  task automatic port_read(logic [15:0] addr, output logic [31:0] data);
    diag_status_e status;
    port_access(1'b0, addr, '0, data, status);
    if (status != DS_DONE) tb_fail($sformatf("port: read %04h status %s", addr, status.name()));
  endtask

  task automatic port_check(string name, logic [15:0] addr, logic [31:0] expected,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    port_read(addr, data);
    expect_equal({"port read ", name}, data, expected, mask);
  endtask

  // a write through the port; a refused one must be recorded
  task automatic port_write(logic [15:0] addr, logic [31:0] data, bit refuse = 1'b0,
                            int unsigned reason = 0);
    logic [31:0] rdata;
    diag_status_e status;
    longint unsigned start;
    start = clk_count;
    port_access(1'b1, addr, data, rdata, status);
    if (status != (refuse ? DS_ERROR : DS_DONE)) begin
      tb_fail($sformatf("port: write %04h status %s, expected %s", addr, status.name(),
                        refuse ? "refused" : "done"));
    end
    if (refuse) begin
      port_refused++;
      u_rec.expect_event(EV_PORT_REFUSE, 6'(reason), 32'(addr), start, clk_count,
                         $sformatf("port write %04h refused", addr), 32'h0000_FFFF);
    end
  endtask

  // after trst the TCK domain leaves reset on its second edge, here with TMS high
  task automatic tap_reset_alone(int unsigned clocks);
    u_port.trst_pulse(clocks);
    u_port.tck_move(1'b1);
    u_port.tck_move(1'b1);
  endtask

  // event records

  // every record held, oldest first, into the records model
  task automatic soe_read_all();
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    bit error_high;
    reg_read(RegSoeStatus, status);
    u_rec.record_count = 0;
    for (int i = 0; i < status[28:16]; i++) begin
      u_apb.read(RegSoeDataLo, low, error);
      u_apb.read(RegSoeDataHi, high, error_high);
      if (error || error_high) tb_fail($sformatf("SOE read %0d: pslverr", i));
      u_rec.records[u_rec.record_count] = {high, low};
      u_rec.record_count++;
    end
  endtask

  task automatic soe_discard();
    reg_write(RegSoeCtrl, 32'h2);
  endtask

  // tests

  // vectors, GETIV and enciphered accesses at two TCK rates
  task automatic test_port_basic();
    logic [127:0] data_out;
    logic [31:0] data;
    logic [31:0] value;
    int unsigned ratios[2];
    int unsigned checked;
    checked = u_triv.self_check("dv/tests/fixtures/trivium_vectors.txt");
    $display("trivium: %0d published vectors checked", checked);
    if (checked < 3) tb_fail("trivium: fewer than three vectors checked");
    port_idcode();
    port_ir(IR_BYPASS);
    u_port.shift_dr(9, 128'h0B3, data_out);
    expect_equal("BYPASS", 32'(data_out[8:0]), 32'h166);
    port_open();
    ratios = '{8, 21};
    foreach (ratios[r]) begin
      u_port.set_tck_ratio(ratios[r]);
      port_check("ID", RegId, IdValue);
      port_check("VERSION", RegVersion, VersionValue);
      value = $urandom() & 32'h0000_3FFF;
      port_write(RegIrqEnable, value);
      reg_check("IRQ_ENABLE after a port write", RegIrqEnable, value, 32'h3FFF);
      reg_write(RegIrqEnable, 32'h0);
      port_check("IRQ_ENABLE", RegIrqEnable, 32'h0, 32'h3FFF);
      port_check("PORT_STATUS", RegPortStatus, 32'hF, 32'h1F);
      port_check("TRIP_CAUSE", RegTripCause, 32'h101);
    end
    u_port.set_tck_ratio(8);
    reg_read(RegPortCount, data);
    expect_equal("PORT_COUNT", data, {16'd0, 16'(port_made)});
    reg_read(RegPortIv, data);
    if (data[31:16] == 0) tb_fail("PORT_IV counts no IV drawn");
    if (u_port.oe_errors != 0) tb_fail("tdo_oe_o errors");
  endtask

  // safety gate and the acknowledge keys through the port (DR-13)
  task automatic test_port_safety();
    logic [31:0] data;
    u_rec.clear_expected();
    port_open();

    // tripped after reset
    port_write(RegPulseMask, 32'h0000_1234);
    reg_check("PULSE_MASK written while tripped", RegPulseMask, 32'h0000_1234);
    port_write(RegAckArm, AckArmKey, 1'b1, 2);
    port_write(RegAckConfirm, AckConfirmKey, 1'b1, 2);
    reg_check("STATUS after port acknowledge", RegStatus, 32'h1, 32'h1);

    // running
    bring_up();
    port_write(RegPulseMask, 32'h0000_5678, 1'b1, 1);
    reg_check("PULSE_MASK after a refused port write", RegPulseMask, 32'h0000_1234);
    port_write(RegAckArm, AckArmKey, 1'b1, 2);
    port_write(RegAckConfirm, AckConfirmKey, 1'b1, 2);
    if (!out_enable) tb_fail("outputs dropped by refused port writes");

    // maintenance mode widens the port, never to the keys
    reg_write(RegMaintArm, MaintArmKey);
    reg_write(RegMaintConfirm, MaintConfirmKey);
    reg_check("STATUS in maintenance", RegStatus, 32'h2, 32'h3);
    port_write(RegPulseMask, 32'h0000_9ABC);
    reg_check("PULSE_MASK written in maintenance", RegPulseMask, 32'h0000_9ABC);
    port_write(RegAckArm, AckArmKey, 1'b1, 2);
    port_write(RegAckConfirm, AckConfirmKey, 1'b1, 2);
    reg_write(RegMaintArm, MaintArmKey);
    reg_write(RegMaintConfirm, MaintConfirmKey);
    reg_check("STATUS after maintenance", RegStatus, 32'h0, 32'h3);
    port_write(RegPulseMask, 32'h0, 1'b1, 1);
    reg_write(RegPulseMask, 32'h0);
    run_cycles(1);

    reg_read(RegPortCount, data);
    expect_equal("PORT_COUNT", data, {16'(port_refused), 16'(port_made)});
    soe_read_all();
    u_rec.check_records(1'b1);
  endtask

  // an unhealthy source, then IVs over more than 50 resets with repeated entropy (DR-14)
  task automatic test_port_trng();
    logic [127:0] data_out;
    logic [79:0] iv;
    logic [79:0] previous;
    logic [31:0] data;
    bit valid;
    int unsigned repeats_base;
    int unsigned drawn_base;
    int unsigned kind;

    // no healthy word, no IV
    u_port.set_health(1'b0);
    tap_reset_alone(4);
    u_port.tap_logic_reset();
    wait_clocks(2000);
    port_getiv(iv, valid);
    if (valid) tb_fail("GETIV valid while the source is unhealthy");
    reg_read(RegPortStatus, data);
    expect_equal("PORT_STATUS unhealthy", data, 32'h2, 32'h7);
    port_ir(IR_DIAG);
    for (int i = 0; i < 2; i++) begin
      u_port.tap_idle(port_idle);
      u_port.shift_dr(64, 128'(diag_frame(1'b0, RegId, '0)), data_out);
      if (data_out[63:0] != 0) tb_fail($sformatf("TDO %016h with no keystream", data_out[63:0]));
    end
    reg_read(RegPortIv, data);
    if (data[15:0] < 2) tb_fail($sformatf("PORT_IV counts %0d invalid accesses", data[15:0]));
    if (u_port.exp_unhealthy == 0) tb_fail("no entropy word taken while unhealthy");
    u_port.set_health(1'b1);
    port_open();
    port_check("ID", RegId, IdValue);
    reg_read(RegPortTrng, data);
    expect_equal("PORT_TRNG discarded words", 32'(data[15:0]), u_port.exp_unhealthy);

    // every kind of reset draws a new IV, one in four from repeated entropy
    repeats_base = u_port.exp_repeats;
    drawn_base = u_port.exp_ivs_drawn;
    previous = port_iv;
    for (int i = 0; i < 54; i++) begin
      kind = i % 3;
      if (i % 4 == 1) u_port.repeat_last_iv();
      case (kind)
        0: begin
          tap_reset_alone(3 + i % 5);
          u_port.tck_move(1'b0);
        end
        1: u_port.tap_logic_reset();
        default: begin
          repeats_base = u_port.exp_repeats;
          drawn_base = u_port.exp_ivs_drawn;
          hub_reset(10);
        end
      endcase
      port_open();
      if (port_iv == previous) tb_fail($sformatf("reset %0d kept IV %020h", i, port_iv));
      previous = port_iv;
      if (i % 6 == 0) port_check("ID", RegId, IdValue);
    end
    reg_read(RegPortTrng, data);
    expect_equal("PORT_TRNG repeated IVs", 32'(data[31:16]), u_port.exp_repeats - repeats_base);
    reg_read(RegPortIv, data);
    if (data[31:16] < u_port.exp_ivs_drawn - drawn_base) begin
      tb_fail($sformatf("PORT_IV counts %0d IVs drawn, %0d seen since reset", data[31:16],
                        u_port.exp_ivs_drawn - drawn_base));
    end
    $display("port: %0d IVs, %0d repeated entropy draws discarded, %0d keystream errors",
             u_triv.iv_history.size(), u_port.exp_repeats, u_triv.reuse_errors);
    if (u_port.exp_repeats < 10) tb_fail("too few repeated draws");
  endtask

  // resets of either side in the middle of a shift
  task automatic test_port_reset();
    logic [127:0] z_in;
    logic [127:0] z_out;
    logic [127:0] data_out;
    logic [127:0] first_half;
    logic [63:0] plain;
    logic [31:0] data;
    logic [79:0] old_iv;
    longint unsigned target;
    bit error;
    bit valid;
    int unsigned cycle;

    // system reset while a write is half shifted and all four frames are in flight
    port_open();
    port_check("ID", RegId, IdValue);
    run_cycles(2);
    cycle = u_model.eval_cycle + 1;
    for (int c = 0; c < NumChan; c++) send_offset[c] = 1000;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    target = tick_clock(cycle) + cfg_win_open + 1000 + 120;
    wait_until(target - 45 * 8);
    plain = diag_frame(1'b1, RegPulseMask, 32'h0000_00F0);
    u_triv.pairs(64, z_in, z_out);
    u_port.shift_dr_begin(40, 128'(plain) ^ z_in, first_half);
    wait_until(target);
    if (ch_rx_tvalid != 4'hF) tb_fail("frames not in flight at the reset");
    old_iv = port_iv;
    hub_reset(20);
    u_apb.start_now = 1'b1;
    u_apb.read(RegPortStatus, data, error);
    if (error) tb_fail("PORT_STATUS read in the first clock after reset failed");
    if (data[0] || data[3]) tb_fail($sformatf("PORT_STATUS %08h in the first clock after reset", data));
    u_port.shift_dr_end(24, (128'(plain) ^ z_in) >> 40, data_out);
    if (data_out[23:0] != 0) tb_fail("TDO shows data after the system reset");
    port_idcode();
    send_offset_random = 1'b1;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 10;
    port_open();
    if (port_iv == old_iv) tb_fail("system reset kept the IV");
    port_check("PULSE_MASK after the dropped write", RegPulseMask, 32'h0);
    startup(ProbationCycles);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "after reset with the port open");
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the acknowledge");

    // TAP reset while a write is half shifted, the safety function runs on
    enable_drops = 0;
    watch_enable = 1'b1;
    reg_write(RegIrqEnable, 32'h0000_0003);
    plain = diag_frame(1'b1, RegIrqEnable, 32'h0000_0F00);
    u_triv.pairs(64, z_in, z_out);
    u_port.tap_idle(port_idle);
    u_port.shift_dr_begin(50, 128'(plain) ^ z_in, first_half);
    old_iv = port_iv;
    tap_reset_alone(6);
    u_port.tck_move(1'b0);
    u_port.shift_dr(32, '0, data_out);
    expect_equal("IDCODE in the first cycle after TAP reset", data_out[31:0], TapIdcode);
    reg_check("IRQ_ENABLE after the dropped write", RegIrqEnable, 32'h3, 32'h3FFF);
    reg_write(RegIrqEnable, 32'h0);
    watch_enable = 1'b0;
    if (enable_drops != 0) begin
      tb_fail($sformatf("TAP reset dropped the outputs for %0d clocks", enable_drops));
    end
    port_open();
    if (port_iv == old_iv) tb_fail("TAP reset kept the IV");
    port_check("ID", RegId, IdValue);
    run_cycles(2);
    port_check("CHAN_STATE", RegChanState, 32'h1111);
  endtask

  // every recorded event with its time, order and content; the trip latched by reset is not
  // recorded
  task automatic test_soe_events();
    longint unsigned start;
    int unsigned cycle;
    int unsigned chan;
    u_rec.clear_expected();
    set_core(CorePosttrip, 4000);

    // start-up ends with four state changes and a mode change
    startup();
    cycle = u_model.eval_cycle;
    for (int c = 0; c < NumChan; c++) begin
      u_rec.expect_event(EV_CHAN_STATE, 6'(c), {26'b0, CH_PROBATION, CH_ACTIVE},
                         u_model.cycle_eval_start[cycle], u_model.cycle_eval_start[cycle] + 1500,
                         $sformatf("channel %0d active", c));
    end
    u_rec.expect_event(EV_MODE, 0, {26'b0, MODE_NONE, MODE_2OO4}, u_model.cycle_eval_start[cycle],
                       u_model.cycle_eval_start[cycle] + 1500, "start-up mode");
    start = clk_count;
    acknowledge(0);
    u_rec.expect_event(EV_TRIP_CLEAR, 0, 32'h0, start, clk_count, "first release");
    run_cycles(2);

    // confirm with no arm, the only reason for the refusal
    start = clk_count;
    acknowledge(3, 1'b0);
    u_rec.expect_event(EV_ACK_REFUSE, 0, 32'h8, start, clk_count, "confirm without arm");

    // software trip and release
    start = clk_count;
    software_trip();
    u_rec.expect_event(EV_TRIP, 0, 32'h80, start, clk_count + 64, "software trip", 32'h1FF);
    run_cycles(1);
    start = clk_count;
    acknowledge(0);
    u_rec.expect_event(EV_TRIP_CLEAR, 0, 32'h0, start, clk_count, "second release");
    run_cycles(1);

    // a crc fault isolates one channel
    chan = rotate(0);
    inject(chan, INJ_CRC, u_model.eval_cycle + 1);
    next_cycle(cycle);
    u_rec.expect_event(EV_CHAN_FAULT, 6'(chan), 32'(u_model.exp_rx[chan]),
                       u_model.cycle_eval_start[cycle], u_model.cycle_eval_start[cycle] + 1500,
                       "crc fault", {15'b0, 5'h1F, u_model.exp_rx_mask[chan]});
    u_rec.strict_type[EV_CHAN_FAULT] = 1'b0;
    u_rec.expect_event(EV_CHAN_STATE, 6'(chan), {26'b0, CH_ACTIVE, CH_ISOLATED},
                       u_model.cycle_eval_start[cycle], u_model.cycle_eval_start[cycle] + 1500,
                       "channel isolated");
    u_rec.expect_event(EV_MODE, 0, {26'b0, MODE_2OO4, MODE_2OO3}, u_model.cycle_eval_start[cycle],
                       u_model.cycle_eval_start[cycle] + 1500, "mode after isolation");

    // one readback mismatch in group 9
    readback_flip[32*9+4] = 1'b1;
    next_cycle(cycle);
    wait_clocks(600);
    readback_flip = '0;
    u_rec.expect_event(EV_READBACK, 6'd9, cycle, u_model.cycle_eval_start[cycle], clk_count,
                       "readback mismatch");
    run_cycles(1);

    soe_read_all();
    u_rec.check_records(1'b1);
    reg_check("SOE_DROPPED", RegSoeDropped, 32'h0);
    reg_check("SOE_OVERWRITTEN", RegSoeOverwritten, 32'h0);
    reg_check("SOE_ECC", RegSoeEcc, 32'h0);
  endtask

  // a refused confirm with no arm, offered to the ring model
  task automatic refused_confirm();
    int refusal;
    reg_write(RegAckConfirm, AckConfirmKey);
    refusal = u_model.do_ack_confirm(u_apb.last_done);
    if (refusal != 3) tb_fail($sformatf("confirm without arm: model refusal %0d", refusal));
    u_rec.ring_offer(EV_ACK_REFUSE, 0, 32'h8, u_apb.last_done, u_apb.last_done + 16);
  endtask

  // the ring fills to a few records short of its end and wraps inside the burst of a trip
  // from running, then freezes after the post-trip window
  task automatic test_soe_wrap();
    localparam int unsigned Spare = 4;
    localparam int unsigned Lost = 50;
    localparam int unsigned PostTrip = 64;
    logic [31:0] status;
    logic [31:0] overwritten;
    logic [31:0] dropped;
    int unsigned exp_overwritten;
    int unsigned exp_dropped;
    int unsigned held;
    int unsigned changes;
    int unsigned frame_count;
    int unsigned guard;
    bit armed;
    bit frozen;

    // the trip latched by reset neither arms nor freezes the ring; if it does, refusals run
    // the ring into its freeze, which is then undone, so that the rest of the test can run.
    // The status is read after the ring's RAM has been cleared and the events held in the FIFO
    // meanwhile have been written.
    wait_clocks(6000);
    reg_read(RegSoeStatus, status);
    expect_equal("SOE_STATUS after reset", status, 32'h0, 32'h0000_0003);
    guard = 0;
    while (status[1:0] != 0 && guard < 200) begin
      refused_confirm();
      reg_read(RegSoeStatus, status);
      if (status[0]) reg_write(RegSoeCtrl, 32'h1);
      reg_read(RegSoeStatus, status);
      guard++;
    end
    bring_up();

    // start after a per-cycle frame, so that only the trip frame ends before the freeze
    frame_count = u_rec.frame_count;
    wait (u_rec.frame_count != frame_count);
    wait_clocks(300);
    reg_write(RegSoeCtrl, 32'h2);
    u_rec.ring_start(PostTrip);
    reg_check("SOE_STATUS after discard", RegSoeStatus, 32'h0, 32'h1FFF_0003);
    reg_read(RegSoeOverwritten, overwritten);
    reg_read(RegSoeDropped, dropped);
    reg_write(RegIrqStatus, 32'h0000_3000);
    for (int i = 0; i < SoeDepth - Spare; i++) refused_confirm();
    wait_clocks(16);
    reg_read(RegSoeStatus, status);
    expect_equal("SOE_STATUS before the trip", status, {3'b0, 13'(SoeDepth - Spare), 16'h0},
                 32'h1FFF_0003);

    // the trip and its output changes, then the post-trip window and lost events; the
    // refusals wait for the next per-cycle frame, so that the window keeps its order when the
    // output changes are recorded late
    frame_count = u_rec.frame_count;
    software_trip();
    u_rec.ring_offer(EV_TRIP, 0, 32'h80, u_apb.last_done, u_apb.last_done + 64);
    wait (u_rec.frame_count >= frame_count + 2);
    wait_clocks(300);
    u_rec.ring_state(exp_overwritten, exp_dropped, armed, frozen, held, changes);
    if (changes + 1 <= Spare) begin
      tb_fail($sformatf("trip burst of %0d output changes does not wrap the ring", changes));
    end
    for (int i = 0; i < PostTrip + Lost; i++) refused_confirm();
    u_rec.ring_state(exp_overwritten, exp_dropped, armed, frozen, held, changes);
    if (!frozen || exp_dropped < Lost) tb_fail("the ring model did not freeze");
    reg_read(RegSoeStatus, status);
    expect_equal("SOE_STATUS frozen", status, {3'b0, 13'(held), 15'b0, frozen}, 32'h1FFF_0001);
    reg_check("SOE_DROPPED", RegSoeDropped, dropped + exp_dropped);
    reg_check("SOE_OVERWRITTEN", RegSoeOverwritten, overwritten + exp_overwritten);
    reg_check("IRQ_STATUS frozen and lost", RegIrqStatus, 32'h0000_3000, 32'h0000_3000);
    $display("soe_wrap: %0d output changes in the trip burst, %0d overwritten, %0d lost", changes,
             exp_overwritten, exp_dropped);

    // the frozen window against the model
    soe_read_all();
    u_rec.ring_check();
    u_rec.clear_expected();
    u_rec.check_records(1'b0);

    // empty reads, then unfreeze and discard
    reg_check("SOE_DATA_LO empty", RegSoeDataLo, 32'h0);
    reg_check("SOE_DATA_HI empty", RegSoeDataHi, 32'h0);
    reg_write(RegSoeCtrl, 32'h1);
    reg_check("SOE_STATUS unfrozen", RegSoeStatus, 32'h0, 32'h1FFF_0001);
    refused_confirm();
    wait_clocks(16);
    reg_check("SOE_STATUS one record", RegSoeStatus, 32'h0001_0000, 32'h1FFF_0001);
    reg_write(RegSoeCtrl, 32'h2);
    reg_check("SOE_STATUS discarded", RegSoeStatus, 32'h0, 32'h1FFF_0001);
    run_cycles(1);
  endtask

  // reset tests of the port

  // an APB read whose setup phase is the current clock edge
  task automatic apb_first_clock(string when);
    logic [31:0] data;
    bit error;
    u_apb.start_now = 1'b1;
    u_apb.read(RegId, data, error);
    if (error || data != IdValue) begin
      tb_fail($sformatf("ID read in the first clock after %s: %08h, pslverr %0b", when, data,
                        error));
    end
  endtask

  // a whole DIAG scan with no session must show zeros on TDO
  task automatic diag_scan_invalid(string when);
    logic [127:0] data_out;
    port_ir(IR_DIAG);
    u_port.shift_dr(64, 128'(diag_frame(1'b0, RegId, '0)), data_out);
    if (data_out[63:0] != 0) begin
      tb_fail($sformatf("TDO %016h on a DIAG scan %s", data_out[63:0], when));
    end
  endtask

  // TRST high and TCK stopped from power-up, TCK starts some microseconds after reset
  task automatic test_port_power_up();
    logic [127:0] data_out;
    logic [31:0] data;
    logic tdo;
    logic oe;
    int unsigned delay;
    if (u_port.tck_edges != 0 || trst_n !== 1'b1) tb_fail("TAP clocked or reset before the test");
    delay = $urandom_range(20, 3);
    wait_clocks(delay * ClkPerUs);
    reg_read(RegPortStatus, data);
    $display("port: TCK starts %0d us after reset, PORT_STATUS %08h", delay, data);

    // five TMS ones from an unknown TAP state, then IDCODE selected by Test-Logic-Reset
    for (int i = 0; i < 5; i++) u_port.tck_cycle(1'b1, 1'b0, tdo, oe);
    u_port.tck_move(1'b0);
    u_port.shift_dr(32, '0, data_out);
    expect_equal("IDCODE after Test-Logic-Reset", data_out[31:0], TapIdcode);

    // GETIV and enciphered accesses
    port_open();
    port_check("ID", RegId, IdValue);
    data = $urandom() & 32'h0000_3FFF;
    port_write(RegIrqEnable, data);
    reg_check("IRQ_ENABLE after a port write", RegIrqEnable, data, 32'h3FFF);
    reg_write(RegIrqEnable, 32'h0);
    port_check("PORT_STATUS", RegPortStatus, 32'hF, 32'h1F);
    if (u_port.oe_errors != 0 || u_port.reset_errors != 0) tb_fail("port errors at power-up");
    run_cycles(1);
  endtask

  // system reset with an enciphered write half shifted and frames in flight on every link
  task automatic test_port_reset_session();
    logic [127:0] z_in;
    logic [127:0] z_out;
    logic [127:0] data_out;
    logic [127:0] shifted;
    logic [127:0] cipher;
    logic [63:0] plain;
    logic [31:0] data;
    logic [79:0] old_iv;
    longint unsigned target;
    int unsigned cycle;
    port_open();
    port_check("ID", RegId, IdValue);
    run_cycles(2);
    cycle = u_model.eval_cycle + 1;
    for (int c = 0; c < NumChan; c++) send_offset[c] = 1000;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    target = tick_clock(cycle) + cfg_win_open + 1000 + 120;

    // 40 bits shifted before the reset, the other 24 go on through it and after it
    wait_until(target - 45 * 8);
    plain = diag_frame(1'b1, RegPulseMask, 32'h0000_00F0);
    u_triv.pairs(64, z_in, z_out);
    cipher = 128'(plain) ^ z_in;
    u_port.shift_dr_begin(40, cipher, shifted);
    wait_until(target);
    old_iv = port_iv;
    fork
      begin
        wait_clocks(24);
        if (ch_rx_tvalid != 4'hF) tb_fail("frames not in flight at the reset");
        hub_reset(20);
        apb_first_clock("the system reset");
      end
      u_port.shift_dr_end(24, cipher >> 40, data_out);
    join
    if (data_out[23:10] != 0) tb_fail("TDO shows data after the system reset");
    reg_check("PULSE_MASK after the dropped write", RegPulseMask, 32'h0);

    // the TAP answers, DIAG is invalid until GETIV shows a new IV
    port_idcode();
    diag_scan_invalid("before GETIV after the system reset");
    send_offset_random = 1'b1;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 10;
    port_open();
    if (port_iv == old_iv) tb_fail("system reset kept the IV");
    port_check("ID", RegId, IdValue);
    port_write(RegPulseMask, 32'h0000_0F0F);
    reg_check("PULSE_MASK written after the reset", RegPulseMask, 32'h0000_0F0F);
    port_check("PULSE_MASK", RegPulseMask, 32'h0000_0F0F);
    reg_write(RegPulseMask, 32'h0);
    startup(ProbationCycles);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_ACTIVE, "after reset with the port open");
    acknowledge(0);
    run_cycles(1);
    reg_read(RegPortTrng, data);
    $display("port: %0d IVs, %0d keystream errors", u_triv.iv_history.size(), u_triv.reuse_errors);
  endtask

  // TRST asserted at each clock offset from the last shift edge of a port write: dropped before
  // the update edge, made from 3 clocks after it, whole or not at all in between
  task automatic test_port_trst_sweep();
    localparam int unsigned Offsets = 48;
    localparam realtime ClockPeriod = 15.625ns;
    logic [127:0] z_in;
    logic [127:0] z_out;
    logic [127:0] data_out;
    logic [127:0] cipher;
    logic [63:0] captured;
    logic [63:0] raw;
    logic [16:0] latest;
    logic [31:0] old_value;
    logic [31:0] value;
    logic [31:0] data;
    logic [31:0] count_before;
    logic [31:0] count_after;
    longint unsigned exit_edge;
    realtime trst_time;
    realtime update_time;
    bit landed;
    bit any_made;
    int unsigned made;
    int unsigned first_made;
    made = 0;
    any_made = 1'b0;
    first_made = Offsets;
    port_open();
    for (int offset = 0; offset < Offsets; offset++) begin
      old_value = $urandom();
      value = ~old_value;
      reg_write(RegPulseMask, old_value);
      reg_read(RegPortCount, count_before);
      cipher = 128'(diag_frame(1'b1, RegPulseMask, value));
      u_port.tap_idle(port_idle);
      u_triv.pairs(64, z_in, z_out);
      cipher ^= z_in;
      u_port.shift_dr_begin(63, cipher, data_out);
      exit_edge = u_port.tck_edges + 1;
      fork
        u_port.shift_dr_end(1, cipher >> 63, data_out);
        begin
          wait (u_port.tck_edges == exit_edge);
          repeat (offset) @(posedge clk);
          trst_time = $realtime;
          u_port.trst_assert();
        end
        begin
          wait (u_port.tck_edges == exit_edge + 2);
          update_time = $realtime;
        end
      join
      repeat (4) @(posedge clk);
      u_port.trst_release();
      u_port.tck_move(1'b1);
      u_port.tck_move(1'b1);
      u_port.tck_move(1'b0);
      wait_clocks(100);
      reg_read(RegPulseMask, data);
      reg_read(RegPortCount, count_after);
      landed = (data == value);
      if (landed) begin
        made++;
        any_made = 1'b1;
        if (first_made == Offsets) first_made = offset;
        expect_equal("PORT_COUNT after a write made", 32'(count_after[15:0]),
                     32'(count_before[15:0]) + 1);
      end else if (data == old_value) begin
        expect_equal("PORT_COUNT after a dropped write", 32'(count_after[15:0]),
                     32'(count_before[15:0]));
      end else begin
        tb_fail($sformatf("TRST %0d clocks after the last shift edge: PULSE_MASK %08h, %s",
                          offset, data, $sformatf("neither %08h nor %08h", old_value, value)));
      end
      if (landed && trst_time < update_time) begin
        tb_fail($sformatf("TRST %0.3f ns before the update edge: the write was made",
                          (update_time - trst_time) / 1ns));
      end
      if (!landed && trst_time >= update_time + 3 * ClockPeriod) begin
        tb_fail($sformatf("TRST %0.3f ns after the update edge: the write was dropped",
                          (trst_time - update_time) / 1ns));
      end

      // the capture after a TAP reset shows the latest access made, under the session that the
      // next offset uses
      port_open();
      diag_scan('0, captured, raw);
      latest = any_made ? {1'b1, RegPulseMask} : 17'h0;
      if (captured[63:56] != DiagMarkOut || captured[55:51] != 0 ||
          captured[50:49] != DS_DONE || captured[48:32] != latest) begin
        tb_fail($sformatf("capture %016h after the TAP reset at offset %0d", captured, offset));
      end
    end
    $display("port: %0d of %0d writes made, the first at offset %0d", made, Offsets, first_made);
    if (made == 0) tb_fail("no write made at any offset");
    reg_write(RegPulseMask, 32'h0);
    run_cycles(1);
  endtask

  // IDCODE and IR scans across system reset pulses at points along the scans
  task automatic test_port_idcode_reset();
    logic [127:0] data_out;
    logic [TapIrWidth-1:0] captured;
    int unsigned delay;
    run_cycles(1);
    for (int i = 0; i < 10; i++) begin
      delay = 38 * i + $urandom_range(7, 0);
      fork
        begin
          u_port.shift_ir(IR_IDCODE, captured);
          u_port.shift_dr(32, '0, data_out);
        end
        begin
          wait_clocks(delay);
          hub_reset(4 + i);
          apb_first_clock("a reset pulse");
        end
      join
      expect_equal("Capture-IR across a reset pulse", 32'(captured), 32'h1);
      expect_equal("IDCODE across a reset pulse", data_out[31:0], TapIdcode);
      wait_clocks($urandom_range(200, 0));
    end
    port_ir(IR_BYPASS);
    u_port.shift_dr(9, 128'h0B3, data_out);
    expect_equal("BYPASS after the resets", 32'(data_out[8:0]), 32'h166);
    port_idcode();
    diag_scan_invalid("before GETIV after the resets");
    port_open();
    port_check("ID", RegId, IdValue);
    run_cycles(3);
  endtask

  // TAP resets alone in mid-traffic while the outputs are enabled
  task automatic test_port_tap_reset_run();
    logic [127:0] z_in;
    logic [127:0] z_out;
    logic [127:0] data_out;
    logic [127:0] cipher;
    logic [31:0] data;
    int unsigned hold;
    bring_up();
    port_open();
    port_check("ID", RegId, IdValue);
    enable_drops = 0;
    watch_enable = 1'b1;
    for (int i = 0; i < 6; i++) begin
      wait_clocks($urandom_range(30000, 0));

      // the TAP reset lands mid-DIAG scan, mid-IDCODE scan or in Run-Test/Idle
      case (i % 3)
        0: begin
          cipher = 128'(diag_frame(1'b1, RegIrqEnable, 32'h0000_0F00));
          u_triv.pairs(64, z_in, z_out);
          cipher ^= z_in;
          u_port.tap_idle(port_idle);
          u_port.shift_dr_begin($urandom_range(60, 4), cipher, data_out);
        end
        1: begin
          port_ir(IR_IDCODE);
          u_port.shift_dr_begin($urandom_range(30, 2), '0, data_out);
        end
        default: u_port.tap_idle(4);
      endcase
      hold = $urandom_range(12, 1);
      u_port.trst_pulse(hold);
      @(posedge clk);
      fork
        apb_first_clock("a TAP reset");
        begin
          u_port.tck_move(1'b1);
          u_port.tck_move(1'b1);
          u_port.tck_move(1'b0);
          u_port.shift_dr(32, '0, data_out);
          expect_equal("IDCODE in the first cycle after a TAP reset", data_out[31:0], TapIdcode);
        end
      join
      diag_scan_invalid("before GETIV after a TAP reset");
      reg_check("IRQ_ENABLE after the dropped write", RegIrqEnable, 32'h0, 32'h3FFF);
      run_cycles(1);
      reg_read(RegStatus, data);
      if (data[0]) tb_fail($sformatf("STATUS %08h, tripped after a TAP reset", data));
      port_open();
      port_check("CHAN_STATE", RegChanState, 32'h1111);
    end
    run_cycles(2);
    watch_enable = 1'b0;
    if (enable_drops != 0) begin
      tb_fail($sformatf("outputs disabled for %0d clocks by TAP resets", enable_drops));
    end
    reg_check("TRIP_CAUSE after the TAP resets", RegTripCause, 32'h0);
  endtask

  // The key is withdrawn for a moment while TRST holds the TAP in reset and TCK runs, so the
  // keystream is flushed there. TRST is released 0 to 30 clocks before the flush starts.
  task automatic test_port_flush_tap_reset();
    logic [31:0] data;
    int unsigned lead;
    bring_up();
    port_open();
    enable_drops = 0;
    watch_enable = 1'b1;
    for (int i = 0; i < 6; i++) begin
      lead = 6 * i;
      u_port.trst_assert();
      fork
        repeat (14) u_port.tck_move(1'b1);
        begin
          wait_clocks(40);
          reg_read(RegPortStatus, data);
          if (!data[0]) tb_fail($sformatf("PORT_STATUS %08h, no IV drawn under TRST", data));
          u_port.trst_release();
          wait_clocks(lead);
          u_port.otp_key_valid_o = 1'b0;
          wait_clocks(8);
          u_port.otp_key_valid_o = 1'b1;
        end
      join
      u_port.tck_move(1'b0);
      diag_scan_invalid($sformatf("after a flush %0d clocks after TRST", lead));
      port_open();
      data = $urandom() & 32'h0000_3FFF;
      port_write(RegIrqEnable, data);
      reg_check("IRQ_ENABLE after a port write", RegIrqEnable, data, 32'h3FFF);
    end
    reg_write(RegIrqEnable, 32'h0);
    run_cycles(1);
    watch_enable = 1'b0;
    if (enable_drops != 0) begin
      tb_fail($sformatf("outputs disabled for %0d clocks by flushes in TAP reset", enable_drops));
    end
    reg_check("TRIP_CAUSE after the flushes", RegTripCause, 32'h0);
  endtask

  // Pause-IR and Pause-DR inside scans, and an unassigned instruction
  task automatic test_port_pause();
    logic [127:0] data_out;
    logic [127:0] z_in;
    logic [127:0] z_out;
    logic [127:0] cipher;
    logic [TapIrWidth-1:0] captured;
    logic [TapIrWidth-1:0] unassigned;
    logic [63:0] plain;
    logic [63:0] scan_captured;
    logic [63:0] raw;
    logic [31:0] value;
    logic [31:0] data;
    int unsigned lengths[2];

    // IR and IDCODE scans through Pause
    shift_ir_paused(IR_IDCODE, captured);
    expect_equal("Capture-IR through Pause-IR", 32'(captured), 32'h1);
    shift_dr_paused(32, '0, data_out, 2);
    expect_equal("IDCODE through Pause-DR", data_out[31:0], TapIdcode);
    do unassigned = TapIrWidth'($urandom());
    while (unassigned == IR_IDCODE || unassigned == IR_GETIV || unassigned == IR_DIAG ||
           unassigned == IR_BYPASS);
    shift_ir_paused(unassigned, captured);
    expect_equal("Capture-IR before an unassigned code", 32'(captured), 32'h1);
    u_port.shift_dr(9, 128'h0B3, data_out);
    expect_equal($sformatf("BYPASS under code %0h", unassigned), 32'(data_out[8:0]), 32'h166);
    shift_dr_paused(9, 128'h14D, data_out, 1);
    expect_equal("BYPASS through Pause-DR", 32'(data_out[8:0]), 32'h09A);

    // enciphered accesses with Pause-DR in the access scan and in every capture scan; the
    // first pause is long, so the keystream of the clk side waits on the TCK side
    port_open();
    for (int i = 0; i < 6; i++) begin
      pause_cuts = 1 + i % 3;
      pause_longest = (i == 0) ? 400 : 12;
      value = $urandom() & 32'h0000_3FFF;
      port_write(RegIrqEnable, value);
      reg_check("IRQ_ENABLE after a port write through Pause-DR", RegIrqEnable, value, 32'h3FFF);
      port_check("IRQ_ENABLE through Pause-DR", RegIrqEnable, value, 32'h3FFF);
      port_check("ID through Pause-DR", RegId, IdValue);
    end
    pause_cuts = 0;
    pause_longest = 12;
    reg_write(RegIrqEnable, 32'h0);

    // 63 and 65 keyed shifts through Pause-DR, the register left holding a whole write each
    // time, are dropped, and the next capture shows the scan invalid
    lengths = '{63, 65};
    foreach (lengths[l]) begin
      value = $urandom() & 32'h0000_3FFE;
      plain = diag_frame(1'b1, RegIrqEnable, value);
      cipher = (lengths[l] == 63) ? 128'(plain) >> 1 : {63'b0, plain, 1'b1};
      u_port.tap_idle(port_idle);
      u_triv.pairs(lengths[l], z_in, z_out);
      shift_dr_paused(lengths[l], cipher ^ z_in, data_out, 2);
      diag_scan('0, scan_captured, raw);
      if (scan_captured[63:56] != DiagMarkOut || scan_captured[50:49] != DS_INVALID) begin
        tb_fail($sformatf("capture %016h after a scan of %0d keyed shifts", scan_captured,
                          lengths[l]));
      end
      port_after_drop = 1'b1;
      reg_check($sformatf("IRQ_ENABLE after a scan of %0d keyed shifts", lengths[l]),
                RegIrqEnable, 32'h0, 32'h3FFF);
      port_check("ID after a dropped scan", RegId, IdValue);
    end

    reg_read(RegPortCount, data);
    expect_equal("PORT_COUNT", data, {16'd0, 16'(port_made)});
    if (u_port.oe_errors != 0) tb_fail("tdo_oe_o errors");
    run_cycles(1);
  endtask

  // last beat of the first output frame after the latest reset
  longint unsigned first_frame_end;

  always @(posedge clk) begin
    if (hub_in_reset) first_frame_end = 0;
    else if (first_frame_end == 0 && om_tx_tvalid && om_tx_tready && om_tx_tlast) begin
      first_frame_end = clk_count;
    end
  end

  // a refused confirm while tripped, offered to the ring model with the reasons of the model
  task automatic tripped_refusal();
    int refusal;
    reg_write(RegAckConfirm, AckConfirmKey);
    refusal = u_model.do_ack_confirm(u_apb.last_done);
    if (refusal != 3) tb_fail($sformatf("confirm without arm: model refusal %0d", refusal));
    u_rec.ring_offer(EV_ACK_REFUSE, 0, {28'b0, u_model.ack_status[3:1], 1'b0}, u_apb.last_done,
                     u_apb.last_done + 16);
  endtask

  // intake overflow while the ring is cleared after reset, then wrap, overwrite, freeze and
  // clocks of the refusals of a burst
  longint unsigned refusal_clocks[300];

  // loss while frozen, all while tripped from reset so that no output changes
  task automatic test_soe_ring();
    localparam int unsigned Burst = 300;
    localparam int unsigned Extra = 40;
    localparam int unsigned Lost = 30;
    localparam int unsigned PostTrip = 64;
    logic [31:0] dropped;
    logic [31:0] overwritten;
    logic [31:0] status;
    int unsigned exp_overwritten;
    int unsigned exp_dropped;
    int unsigned held;
    int unsigned changes;
    int unsigned next;
    int unsigned cycle;
    bit armed;
    bit frozen;
    bit found;

    // refusals faster than the ring can take them while its RAM is cleared
    for (int i = 0; i < Burst; i++) begin
      reg_write(RegAckConfirm, AckConfirmKey);
      if (u_model.do_ack_confirm(u_apb.last_done) != 3) tb_fail("confirm without arm: model");
      refusal_clocks[i] = u_apb.last_done;
    end
    reg_read(RegStatus, status);
    $display("soe_ring: first refusal at clock %0d, first output frame ends at clock %0d, %s",
             refusal_clocks[0], first_frame_end, $sformatf("STATUS %08h", status));
    wait_clocks(6000);
    reg_read(RegSoeDropped, dropped);
    reg_check("SOE_OVERWRITTEN after the burst", RegSoeOverwritten, 32'h0);
    soe_read_all();
    if (u_rec.record_count == 0 || u_rec.records[0][63:58] != EV_SECOND || u_rec.records[0][31:0] != 0) begin
      tb_fail("the first record after reset is not EV_SECOND of second 0");
    end
    next = 0;
    for (int i = 1; i < u_rec.record_count; i++) begin
      if (u_rec.records[i][63:58] != EV_ACK_REFUSE || u_rec.records[i][57:52] != 0 || !u_rec.records[i][3]) begin
        tb_fail($sformatf("record %0d of the burst is %s", i, u_rec.record_text(u_rec.records[i])));
        continue;
      end
      found = 1'b0;
      while (!found && next < Burst) begin
        found = u_rec.time_in(u_rec.records[i], refusal_clocks[next], refusal_clocks[next] + 16);
        next++;
      end
      if (!found) begin
        tb_fail($sformatf("record %0d of the burst (%s) is out of order", i,
                          u_rec.record_text(u_rec.records[i])));
      end
    end
    $display("soe_ring: %0d refusals in the burst, %0d recorded, %0d lost", Burst,
             u_rec.record_count - 1, dropped);
    expect_equal("burst records and SOE_DROPPED", 32'(u_rec.record_count - 1) + dropped, Burst);
    if (dropped == 0) tb_fail("the burst during the ring clear lost no event");
    reg_check("IRQ_STATUS event lost", RegIrqStatus, 32'h0000_2000, 32'h0000_3000);
    reg_write(RegIrqStatus, 32'h0000_3000);

    // more unread records than the ring holds: the oldest are overwritten
    reg_write(RegSoeCtrl, 32'h2);
    reg_check("SOE_STATUS after discard", RegSoeStatus, 32'h0, 32'h1FFF_0003);
    u_rec.ring_start(PostTrip);
    for (int i = 0; i < SoeDepth + Extra; i++) tripped_refusal();
    wait_clocks(16);
    u_rec.ring_state(exp_overwritten, exp_dropped, armed, frozen, held, changes);
    if (exp_overwritten != Extra || held != SoeDepth || changes != 0) begin
      tb_fail($sformatf("ring model: %0d overwritten, %0d held, %0d output changes",
                        exp_overwritten, held, changes));
    end
    reg_check("SOE_STATUS full", RegSoeStatus, {3'b0, 13'(held), 16'h0}, 32'h1FFF_0003);
    reg_check("SOE_OVERWRITTEN", RegSoeOverwritten, exp_overwritten);
    reg_check("SOE_DROPPED after the overwrite", RegSoeDropped, dropped);
    soe_read_all();
    u_rec.ring_check();

    // the first decisions after reset may record health events; they are read out before the
    // freeze so that its window holds the refusals alone
    cycle = u_model.eval_cycle;
    wait (u_model.eval_cycle != cycle);
    wait_clocks(3000);
    soe_read_all();
    for (int i = 0; i < u_rec.record_count; i++) begin
      $display("soe_ring: record after the decision of cycle %0d: %s", u_model.eval_cycle,
               u_rec.record_text(u_rec.records[i]));
      if (!(u_rec.records[i][63:58] == EV_CHAN_FAULT || u_rec.records[i][63:58] == EV_CHAN_STATE ||
            u_rec.records[i][63:58] == EV_MODE)) begin
        tb_fail($sformatf("record %s outside the refusals", u_rec.record_text(u_rec.records[i])));
      end
    end
    reg_check("SOE_STATUS read out", RegSoeStatus, 32'h0, 32'h1FFF_0003);
    reg_check("SOE_OVERWRITTEN read out", RegSoeOverwritten, exp_overwritten);

    // a trip while tripped from reset arms the freeze, POSTTRIP_RECORDS records later the ring
    // freezes and every later event is lost
    u_rec.ring_start(PostTrip);
    reg_write(RegSwTrip, 32'h1);
    u_model.sw_trip(u_apb.last_done);
    u_rec.ring_offer(EV_TRIP, 0, 32'h80, u_apb.last_done, u_apb.last_done + 64, 32'h1FF);
    wait_clocks(200);
    reg_check("SOE_STATUS armed", RegSoeStatus, 32'h0001_0002, 32'h1FFF_0003);
    for (int i = 0; i < PostTrip + Lost; i++) tripped_refusal();
    wait_clocks(16);
    u_rec.ring_state(exp_overwritten, exp_dropped, armed, frozen, held, changes);
    if (!frozen || exp_dropped != Lost) tb_fail("the ring model did not freeze");
    reg_check("SOE_STATUS frozen", RegSoeStatus, {3'b0, 13'(held), 16'h1}, 32'h1FFF_0001);
    reg_check("SOE_DROPPED frozen", RegSoeDropped, dropped + exp_dropped);
    reg_check("SOE_OVERWRITTEN frozen", RegSoeOverwritten, Extra);
    reg_check("IRQ_STATUS frozen and lost", RegIrqStatus, 32'h0000_3000, 32'h0000_3000);
    soe_read_all();
    u_rec.ring_check();

    // unfrozen, the ring records again and is not armed
    reg_write(RegSoeCtrl, 32'h1);
    reg_check("SOE_STATUS unfrozen", RegSoeStatus, 32'h0, 32'h1FFF_0001);
    tripped_refusal();
    wait_clocks(16);
    reg_check("SOE_STATUS one record", RegSoeStatus, 32'h0001_0000, 32'h1FFF_0001);
    reg_check("SOE_DROPPED unfrozen", RegSoeDropped, dropped + exp_dropped);
    run_cycles(1);
  endtask

  // a trip and a burst of refusals while the ring is cleared after reset: the intake FIFO
  // overflows, and the ring freezes with refusals still queued in it, which are lost
  task automatic test_soe_freeze_queued();
    localparam int unsigned Burst = 300;
    localparam int unsigned PostTrip = 64;
    longint unsigned trip_done;
    logic [31:0] status;

    reg_write(RegSwTrip, 32'h1);
    u_model.sw_trip(u_apb.last_done);
    trip_done = u_apb.last_done;
    for (int i = 0; i < Burst; i++) begin
      reg_write(RegAckConfirm, AckConfirmKey);
      if (u_model.do_ack_confirm(u_apb.last_done) != 3) tb_fail("confirm without arm: model");
      refusal_clocks[i] = u_apb.last_done;
    end
    wait_clocks(6000);

    // the marker, the trip and the first refusals after it, the rest lost
    reg_check("SOE_STATUS frozen", RegSoeStatus, {3'b0, 13'(PostTrip + 2), 16'h1}, 32'h1FFF_0001);
    reg_check("SOE_DROPPED", RegSoeDropped, Burst - PostTrip);
    reg_check("SOE_OVERWRITTEN", RegSoeOverwritten, 32'h0);
    reg_check("IRQ_STATUS frozen and lost", RegIrqStatus, 32'h0000_3000, 32'h0000_3000);
    soe_read_all();
    if (u_rec.record_count != PostTrip + 2) begin
      tb_fail($sformatf("%0d records read, %0d expected", u_rec.record_count, PostTrip + 2));
    end else begin
      if (u_rec.records[0][63:58] != EV_SECOND || u_rec.records[0][31:0] != 0) begin
        tb_fail($sformatf("record 0 is %s, expected EV_SECOND", u_rec.record_text(u_rec.records[0])));
      end
      if (u_rec.records[1][63:58] != EV_TRIP || u_rec.records[1][57:52] != 0 || u_rec.records[1][8:0] != 9'h80 ||
          !u_rec.time_in(u_rec.records[1], trip_done, trip_done + 64)) begin
        tb_fail($sformatf("record 1 is %s, expected the software trip",
                          u_rec.record_text(u_rec.records[1])));
      end
      for (int i = 2; i < u_rec.record_count; i++) begin
        if (u_rec.records[i][63:58] != EV_ACK_REFUSE || u_rec.records[i][57:52] != 0 || !u_rec.records[i][3] ||
            !u_rec.time_in(u_rec.records[i], refusal_clocks[i-2], refusal_clocks[i-2] + 16)) begin
          tb_fail($sformatf("record %0d is %s, expected refusal %0d", i,
                            u_rec.record_text(u_rec.records[i]), i - 2));
        end
      end
    end

    // unfrozen, the ring records again
    reg_write(RegSoeCtrl, 32'h1);
    reg_check("SOE_STATUS unfrozen", RegSoeStatus, 32'h0, 32'h1FFF_0001);
    reg_write(RegAckConfirm, AckConfirmKey);
    void'(u_model.do_ack_confirm(u_apb.last_done));
    wait_clocks(16);
    reg_check("SOE_STATUS one record", RegSoeStatus, 32'h0001_0000, 32'h1FFF_0001);
    reg_check("SOE_DROPPED unfrozen", RegSoeDropped, Burst - PostTrip);
    run_cycles(1);
  endtask

  // scheduled jobs through the tracker: counts, overdue, coverage and the record
  task automatic set_job(int unsigned index, job_type_e jtype, int unsigned target,
                         int unsigned param, int unsigned interval, int unsigned budget,
                         int unsigned weight);
    job_entry_t entry;
    entry = '0;
    entry.jtype = jtype;
    entry.target = 8'(target);
    entry.param = 16'(param);
    entry.interval = 16'(interval);
    entry.budget = 12'(budget);
    entry.weight = 4'(weight);
    u_rec.jobs[index] = entry;
  endtask

  task automatic test_proof_tracker();
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] record[ProofRecordWords];
    logic [31:0] crc;
    longint unsigned pass_sum;
    longint unsigned fail_sum;
    int unsigned commit_cycle;
    int unsigned cycle;
    int unsigned expected;
    int unsigned seen;
    int unsigned fails;
    int unsigned diag_fails;

    // plan of weight 10: a core check, an analog check that overruns, a self-test
    set_core(CorePosttrip, 4000);
    u_rec.clear_jobs();
    set_job(0, JOB_CFG_CRC, 0, 0, 1, 400, 3);
    set_job(1, JOB_CFG_CRC, 1, 0, 2, 1, 5);
    set_job(2, JOB_SELFTEST, 1, 16'h0100, 3, 4000, 2);
    set_job(3, JOB_CFG_CRC, 2, 0, 1, 600, 0);
    set_job(4, JOB_CFG_CRC, 1, 0, 0, 2000, 4);
    for (int i = 0; i < 10; i++) reg_write(RegJobShadow + 16'(4 * i), u_rec.job_word(i));
    reg_write(RegJobsCrc, u_rec.jobs_crc());
    reg_write(RegCommitCtrl, 32'h4);
    u_model.commit_state[2] = 0;
    u_model.commit_result[2] = 1;
    reg_check("PROOF_INTERVAL", RegProofInterval, ProofIntervalReset);
    next_cycle(commit_cycle);

    // not yet overdue after twice the interval
    run_cycles(3);
    wait_clocks(3000);
    reg_read(RegProofStatus, data);
    if (data[1]) tb_fail("overdue before twice the interval");
    run_cycles(4);
    wait_clocks(3000);
    reg_read(RegProofStatus, data);
    if (!data[1] || !data[2]) tb_fail($sformatf("PROOF_STATUS %08h, no overdue job", data));
    reg_check("PROOF_OVERDUE0", RegProofOverdue, 32'h2);
    for (int w = 1; w < 4; w++) reg_check("PROOF_OVERDUE", RegProofOverdue + 16'(4 * w), 32'h0);
    reg_check("PROOF_COVER", RegProofCover, {16'd10, 16'd5});
    reg_check("IRQ_STATUS overrun and overdue", RegIrqStatus, 32'h0000_0A00, 32'h0000_0A00);

    // entries once the jobs of the latest cycle are done
    run_cycles(1);
    cycle = u_model.eval_cycle;
    wait_clocks(12000);
    pass_sum = 0;
    fail_sum = 0;
    for (int j = 0; j < 5; j++) begin
      for (int c = 0; c < NumChan; c++) begin
        reg_write(RegProofSel, 4 * j + c);
        reg_read(RegProofEntryLo, low);
        reg_read(RegProofEntryHi, high);
        pass_sum += high[15:0];
        fail_sum += high[31:16];
        if (c != 0 || j == 4) begin
          if ({high, low} != 0) tb_fail($sformatf("entry %0d is %08h%08h", 4 * j + c, high, low));
          continue;
        end
        expected = u_rec.dispatches(j, commit_cycle, cycle);
        seen = (j == 1) ? high[31:16] : high[15:0];
        if (seen + 1 < expected || seen > expected + 1) begin
          tb_fail($sformatf("job %0d: %0d results, %0d dispatches expected", j, seen, expected));
        end
        if (j == 1) begin
          fails = high[31:16];
          if (high[15:0] != 0 || low != 0) tb_fail("overrun job has a pass");
        end else begin
          if (high[31:16] != 0) tb_fail($sformatf("job %0d has fails", j));
          if (low + jobs_interval(j) < cycle || low > cycle + 1) begin
            tb_fail($sformatf("job %0d last pass in cycle %0d, latest evaluation %0d", j, low,
                              cycle));
          end
        end
      end
    end
    reg_read(RegDiagOverrun, data);
    expect_equal("DIAG_OVERRUN", data, {9'b0, 7'd1, 16'(fails)}, 32'h007F_FFFF);

    // the record and its crc
    reg_write(RegProofCtrl, 32'h1);
    reg_check("PROOF_STATUS record", RegProofStatus, 32'h7, 32'h7);
    for (int w = 0; w < ProofRecordWords; w++) reg_read(RegProofRecord + 16'(4 * w), record[w]);
    crc = '1;
    for (int w = 0; w < ProofRecordWords - 1; w++) crc = crc32c_next(crc, record[w]);
    expect_equal("proof record crc", record[10], ~crc);
    if (record[0] + 1 < cycle || record[0] > cycle + 1) begin
      tb_fail($sformatf("proof record of cycle %0d, latest evaluation %0d", record[0], cycle));
    end
    expect_equal("proof record covered", record[1], 32'd5);
    expect_equal("proof record plan", record[2], 32'd10);
    expect_equal("proof record overdue count", record[3], 32'd1);
    expect_equal("proof record overdue set", record[4], 32'h2);
    for (int w = 5; w < 8; w++) expect_equal("proof record overdue set", record[w], 32'h0);
    if (record[8] > pass_sum || record[8] + 3 < pass_sum) begin
      tb_fail($sformatf("proof record passes %0d, entries hold %0d", record[8], pass_sum));
    end
    if (record[9] > fail_sum || record[9] + 1 < fail_sum) begin
      tb_fail($sformatf("proof record fails %0d, entries hold %0d", record[9], fail_sum));
    end

    // every overrun recorded
    soe_read_all();
    diag_fails = 0;
    for (int i = 0; i < u_rec.record_count; i++) begin
      if (u_rec.records[i][63:58] != EV_DIAG_FAIL) continue;
      diag_fails++;
      if (u_rec.records[i][57:52] != 2 || u_rec.records[i][31:0] != 32'h0000_0401) begin
        tb_fail($sformatf("record %s, expected the overrun of job 1",
                          u_rec.record_text(u_rec.records[i])));
      end
    end
    if (diag_fails + 1 < fails || diag_fails > fails + 1) begin
      tb_fail($sformatf("%0d EV_DIAG_FAIL records for %0d overruns", diag_fails, fails));
    end
    run_cycles(1);
  endtask

  // Jobs below OverrunJobs check the core bank every second cycle and pass. The others check it
  // every cycle with a budget of one clock, so they overrun, never pass and are overdue from
  // twice their interval after the commit on. Weights 1 to 3 give a plan weight of 255.
  localparam int unsigned OverrunJobs = 120;
  localparam int unsigned SweepPairs = 4;

  // addresses of the compare, agreed and vote passes, one a clock, before any boundary
  localparam int unsigned PassAddresses = 226 + 192 + 32;

  task automatic load_sweep_jobs();
    u_rec.clear_jobs();
    for (int j = 0; j < NumJobs; j++) begin
      if (j < OverrunJobs) set_job(j, JOB_CFG_CRC, 0, 0, 2, 200, 1 + j % 3);
      else set_job(j, JOB_CFG_CRC, 0, 0, 1, 1, 1 + j % 3);
      write_job(j, u_rec.job_word(2 * j), u_rec.job_word(2 * j + 1));
    end
    commit_jobs();
  endtask

  // tracker results of the latest sweep, and the record formed from it, for a sweep of cycle
  // about the one given
  task automatic check_sweep(string label, int unsigned cycle);
    logic [31:0] data;
    logic [31:0] record[ProofRecordWords];
    logic [31:0] overdue[4];
    logic [31:0] crc;
    job_entry_t entry;
    int unsigned covered;
    int unsigned late;
    covered = 0;
    late = 0;
    foreach (overdue[w]) overdue[w] = '0;
    for (int j = 0; j < NumJobs; j++) begin
      entry = u_rec.jobs[j];
      if (j < OverrunJobs) covered += entry.weight;
      else begin
        overdue[j/32][j%32] = 1'b1;
        late++;
      end
    end
    reg_read(RegProofCover, data);
    $display("%s: PROOF_COVER %08h at %0d, plan %0d and covered %0d expected", label, data,
             u_apb.last_done, u_rec.plan_weight(), covered);
    expect_equal({label, ": PROOF_COVER"}, data, {16'(u_rec.plan_weight()), 16'(covered)});
    for (int w = 0; w < 4; w++) begin
      reg_check($sformatf("%s: PROOF_OVERDUE%0d", label, w), RegProofOverdue + 16'(4 * w),
                overdue[w]);
    end
    reg_check({label, ": PROOF_STATUS"}, RegProofStatus, 32'h6, 32'h6);
    reg_write(RegProofCtrl, 32'h1);
    reg_check({label, ": PROOF_STATUS record"}, RegProofStatus, 32'h7, 32'h7);
    for (int w = 0; w < ProofRecordWords; w++) reg_read(RegProofRecord + 16'(4 * w), record[w]);
    crc = '1;
    for (int w = 0; w < ProofRecordWords - 1; w++) crc = crc32c_next(crc, record[w]);
    expect_equal({label, ": proof record crc"}, record[10], ~crc);
    if (record[0] + 1 < cycle || record[0] > cycle + 1) begin
      tb_fail($sformatf("%s: proof record of cycle %0d, sweep of cycle %0d expected", label,
                        record[0], cycle));
    end
    expect_equal({label, ": proof record covered"}, record[1], covered);
    expect_equal({label, ": proof record plan"}, record[2], u_rec.plan_weight());
    expect_equal({label, ": proof record overdue count"}, record[3], late);
    for (int w = 0; w < 4; w++) expect_equal({label, ": proof record overdue set"}, record[4+w],
                                             overdue[w]);
  endtask

  // Two configuration boundaries about 476 clocks apart: the frames of cycle k end on the
  // window-close clock, those of cycle k+1 start right after the tick and end before the
  // boundary of k, so evaluation k+1 waits for it. The pair comes every second cycle.
  task automatic test_proof_sweep_pairs();
    int unsigned cycle;
    int unsigned first;
    int unsigned pair;
    load_sweep_jobs();
    write_core(CoreWinOpen, 0);
    write_core(CoreWinClose, 63_999);
    write_core(CoreWdogMin, 64);
    write_core(CoreWdogMax, 200_000);
    commit_core();
    run_cycles(6);
    for (int i = 0; i < 2; i++) begin
      next_cycle(cycle);
      wait_clocks(3000);
      check_sweep($sformatf("sweep of cycle %0d", cycle), cycle);
    end

    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      send_offset[c] = 60;
      tx_gap_pct[c] = 0;
      sync_ready_pct[c] = 100;
    end
    first = u_model.eval_cycle + 2;
    for (int c = 0; c < NumChan; c++) inject(c, INJ_CLOSE_BEAT, first);
    for (int p = 0; p < SweepPairs; p++) begin
      pair = first + 2 * p;
      wait_until(tick_clock(pair) + 5000);
      if (p + 1 < SweepPairs) for (int c = 0; c < NumChan; c++) inject(c, INJ_CLOSE_BEAT, pair + 2);
      wait_until(tick_clock(pair + 2) + 20000);
      if (u_model.eval_cycle < pair + 1) tb_fail($sformatf("cycle %0d not evaluated", pair + 1));
      $display("pair %0d: tick %0d, evaluation %0d from %0d, evaluation %0d from %0d at the earliest",
               p, tick_clock(pair + 1), pair, u_model.eval_start_of(pair), pair + 1,
               u_model.eval_start_of(pair + 1));
      if (u_model.eval_start_of(pair) != tick_clock(pair + 1)) begin
        tb_fail($sformatf("evaluation %0d not started on tick %0d", pair, pair + 1));
      end
      if (u_model.eval_start_of(pair + 1) > tick_clock(pair + 1) + PassAddresses) begin
        tb_fail($sformatf("frames of cycle %0d ended after %0d, the earliest boundary of cycle %0d",
                          pair + 1, tick_clock(pair + 1) + PassAddresses, pair));
      end
      check_sweep($sformatf("sweeps of cycles %0d and %0d", pair, pair + 1), pair + 1);
    end

    send_offset_random = 1'b1;
    for (int c = 0; c < NumChan; c++) begin
      tx_gap_pct[c] = 10;
      sync_ready_pct[c] = 80;
    end
    run_cycles(2);
  endtask

  function automatic int unsigned jobs_interval(int unsigned job);
    job_entry_t entry;
    entry = u_rec.jobs[job];
    return entry.interval;
  endfunction

  `ERY_TB_TEST("port_basic", begin u_port.tck_move(1'b0); test_port_basic(); end)
  `ERY_TB_TEST("port_safety", begin u_port.tck_move(1'b0); test_port_safety(); end)
  `ERY_TB_TEST("port_trng", begin u_port.tck_move(1'b0); cycle_limit = 200; test_port_trng(); end)
  `ERY_TB_TEST("port_reset", begin u_port.tck_move(1'b0); test_port_reset(); end)
  `ERY_TB_TEST("soe_events", begin u_port.tck_move(1'b0); test_soe_events(); end)
  `ERY_TB_TEST("soe_wrap", begin u_port.tck_move(1'b0); test_soe_wrap(); end)
  `ERY_TB_TEST("port_power_up", test_port_power_up())
  `ERY_TB_TEST("port_reset_session", begin u_port.tck_move(1'b0); test_port_reset_session(); end)
  `ERY_TB_TEST("port_trst_sweep", begin u_port.tck_move(1'b0); test_port_trst_sweep(); end)
  `ERY_TB_TEST("port_idcode_reset", begin u_port.tck_move(1'b0); test_port_idcode_reset(); end)
  `ERY_TB_TEST("port_tap_reset_run", begin u_port.tck_move(1'b0); test_port_tap_reset_run(); end)
  `ERY_TB_TEST("port_flush_tap_reset", begin u_port.tck_move(1'b0); test_port_flush_tap_reset(); end)
  `ERY_TB_TEST("port_pause", begin u_port.tck_move(1'b0); test_port_pause(); end)
  `ERY_TB_TEST("soe_ring", begin u_port.tck_move(1'b0); test_soe_ring(); end)
  `ERY_TB_TEST("soe_freeze_queued", begin u_port.tck_move(1'b0); test_soe_freeze_queued(); end)
  `ERY_TB_TEST("proof_tracker", begin u_port.tck_move(1'b0); test_proof_tracker(); end)
  `ERY_TB_TEST("proof_sweep_pairs", test_proof_sweep_pairs())
