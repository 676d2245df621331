// ---------------------------------------------------------------------------------------------
// views of the outputs: the unit's, or the model's with +model_only

bit                  view_wait;
bit                  view_go;
bit                  view_adjust_valid;
logic signed [PairAdjustWidth-1:0] view_adjust;
bit                  view_cycle_load_valid;
logic [31:0]         view_cycle_load;
bit                  view_trip_pair;
bit                  view_trip_primary;
pair_role_e          view_out_role;
logic [NumCfgBanks-1:0] view_allow;
logic [NumCfgBanks-1:0] view_reject;

function automatic pair_role_e unit_role();
  return model_only ? m_role : dut_role;
endfunction

function automatic logic [15:0] unit_epoch();
  return model_only ? m_epoch : dut_epoch;
endfunction

// ---------------------------------------------------------------------------------------------
// sequencer of the unit's cycle

bit              s_run = 1'b0;
int unsigned     s_since = 0;
logic [31:0]     s_cycle = '0;
int signed       s_interval = Period;
bit              s_load_valid = 1'b0;
logic [31:0]     s_load = '0;
int unsigned     s_phase = 0;
int unsigned     s_count = 0;
logic [31:0]     s_vote_cycle = '0;
pair_role_e      s_vote_out_role = ROLE_ALONE;
int unsigned     s_us = 0;
int unsigned     s_first = FirstTick;
longint unsigned s_ticks = 0;
logic [31:0]     s_health_flip = '0;
logic [31:0]     s_flip_cycle = 32'hFFFF_FFFF;
logic [31:0]     s_payload_flip = '0;
logic [31:0]     s_payload_cycle = 32'hFFFF_FFFF;
bit              s_readback = 1'b1;
bit              s_readback_fault_next = 1'b0;
int unsigned     s_rb_count = 0;
bit              s_rb_pending = 1'b0;
logic [31:0]     s_rb_cycle = '0;
pair_role_e      s_rb_role = ROLE_ALONE;
logic [31:0]     s_adjusts = '0;
pair_cfg_t       cfg_next;
bit              cfg_pending = 1'b0;

task automatic sequencer_clock();
  tick <= 1'b0;
  eval_start <= 1'b0;
  vote_start <= 1'b0;
  cfg_boundary <= 1'b0;
  readback_good <= 1'b0;
  readback_checked <= 1'b0;
  readback_fault <= 1'b0;
  skip_pulse <= 1'b0;
  skip_loopback <= 1'b0;

  // microsecond tick
  s_us = (s_us + 1) % UsClocks;
  us_tick <= s_us == 0;
  if (!s_run) return;

  // every pulse adds to the current interval, and none brings the tick before the second clock
  // after it
  if (view_adjust_valid) begin
    s_adjusts++;
    if (trace) $display("[%0d] sequencer adjust %0d at since %0d", clocks, view_adjust, s_since);
    s_interval = s_interval + int'(view_adjust);
    if (s_interval < int'(s_since) + 2) s_interval = int'(s_since) + 2;
  end
  if (view_cycle_load_valid) begin
    s_load_valid = 1'b1;
    s_load = view_cycle_load;
  end

  // tick
  if (s_first != 0) begin
    s_first--;
    if (s_first == 0) begin
      s_since = 0;
      tick <= 1'b1;
      s_ticks++;
    end else begin
      s_since = 0;
    end
  end else begin
    s_since++;
    if (s_since >= s_interval) begin
      s_since = 0;
      s_cycle = s_load_valid ? s_load : s_cycle + 32'd1;
      s_load_valid = 1'b0;
      s_interval = Period;
      tick <= 1'b1;
      s_ticks++;
    end
  end
  since_tick <= s_since;
  cycle <= s_cycle;
  if (s_first != 0) return;

  // evaluation, decision and agreed pass
  if (s_since == EvalOffset) begin
    eval_start <= 1'b1;
    eval_cycle <= s_cycle;
    s_vote_cycle = s_cycle;
    s_phase = 1;
    s_count = 0;
  end
  case (s_phase)
    1: begin
      s_count++;
      if (s_count == DecisionOffset) begin
        health <= plant_health(s_vote_cycle) ^
            (s_vote_cycle == s_flip_cycle ? health_result_t'(s_health_flip) : '0);
        analog_trip <= plant_analog(s_vote_cycle);
        analog_group_trip <= plant_word(s_vote_cycle, 122);
        peer_applied[0] <= plant_word(s_vote_cycle, 123);
        peer_applied[1] <= plant_word(s_vote_cycle, 124);
        pulse <= pulse_cmd_t'({plant_word(s_vote_cycle, 125), plant_word(s_vote_cycle, 126)});
        peer_mirror <= peer_mirror_t'({plant_word(s_vote_cycle, 127), plant_word(s_vote_cycle, 128),
                                       plant_word(s_vote_cycle, 129), plant_word(s_vote_cycle, 130),
                                       plant_word(s_vote_cycle, 131), plant_word(s_vote_cycle, 132)});
      end
      if (s_count == AgreedClocks) begin
        vote_ready <= 1'b1;
        s_phase = 2;
      end
    end
    2: begin
      if (vote_ready && (!view_wait || view_go)) begin
        observe_event(EvGo, 64'd1);
        vote_ready <= 1'b0;
        vote_start <= 1'b1;
        s_vote_out_role = view_out_role;
        s_phase = 3;
        s_count = 0;
      end
    end
    3: begin
      s_count++;
      if (s_count == VotePassClocks) begin
        cfg_boundary <= 1'b1;
        payload_crc <= plant_payload(s_vote_cycle) ^ (s_vote_cycle == s_payload_cycle ? s_payload_flip : '0);
        s_rb_pending = s_readback;
        s_rb_count = 0;
        s_rb_cycle = s_vote_cycle;
        s_rb_role = s_vote_out_role;
      end
      if (s_count == VotePassClocks + 1) begin
        if (cfg_pending) begin
          cfg <= cfg_next;
          cfg_pending = 1'b0;
        end
        s_phase = 0;
      end
    end
    default: ;
  endcase

  // readback of the output frame of the latest vote pass
  if (s_rb_pending) begin
    s_rb_count++;
    if (s_rb_count == ReadbackDelay) begin
      s_rb_pending = 1'b0;
      readback_good <= 1'b1;
      readback_cycle <= s_rb_cycle;
      readback_checked <= s_rb_role == ROLE_STANDBY;
      readback_fault <= s_rb_role == ROLE_STANDBY && s_readback_fault_next;
      s_readback_fault_next = 1'b0;
    end
  end
endtask

// ---------------------------------------------------------------------------------------------
// safe state: latched causes, with TC_PAIR_PRIMARY and TC_PAIR at bits 10 and 11

localparam int unsigned CausePairPrimary = 10;
localparam int unsigned CausePair = 11;

logic [11:0] ss_latched = '0;
bit          ss_trip_request = 1'b0;
int unsigned ss_trip_cause = 0;
bit          ss_ack_request = 1'b0;
bit          ss_reset_trip = 1'b0;

task automatic safe_state_clock();
  logic [11:0] present, next;
  present = '0;
  if (ss_trip_request) present[ss_trip_cause] = 1'b1;
  if (view_trip_primary) present[CausePairPrimary] = 1'b1;
  if (view_trip_pair) present[CausePair] = 1'b1;
  next = ss_latched;
  if (ss_ack_request) next = next & present;
  ss_ack_request = 1'b0;
  trip_new <= (present & ~ss_latched) != '0;
  next = next | present;
  ss_trip_request = 1'b0;
  ss_latched = next;
  trip_latched <= NumTripCauses'(next);
  tripped <= next != '0;
endtask

// ---------------------------------------------------------------------------------------------
// configuration banks: a commit matches its bank, the boundary swaps or rejects it

logic [NumCfgBanks-1:0][31:0] bank_active;
logic [NumCfgBanks-1:0][31:0] bank_pending;
logic [NumCfgBanks-1:0]       bank_matched = '0;
longint unsigned              bank_swaps[NumCfgBanks];
longint unsigned              bank_rejects[NumCfgBanks];

task automatic banks_boundary(logic [NumCfgBanks-1:0] allow, logic [NumCfgBanks-1:0] reject);
  if (trace && (bank_matched != 0 || allow != 0 || reject != 0)) $display("[%0d] boundary matched %b allow %b reject %b", clocks, bank_matched, allow, reject);
  for (int b = 0; b < NumCfgBanks; b++) begin
    if (bank_matched[b] && allow[b]) begin
      bank_active[b] = bank_pending[b];
      bank_matched[b] = 1'b0;
      bank_swaps[b]++;
    end else if (bank_matched[b] && reject[b]) begin
      bank_matched[b] = 1'b0;
      bank_rejects[b]++;
    end
  end
endtask

task automatic banks_clock();
  crc_active <= bank_active;
  crc_pending <= bank_pending;
  matched <= bank_matched;
endtask

// ---------------------------------------------------------------------------------------------
// window

bit          win_busy = 1'b0;
bit          win_done = 1'b0;
logic [31:0] win_rdata;
bit          win_err;
logic [31:0] win_model_rdata;
bit          win_want_err;
int unsigned win_wait = 0;

function automatic bit window_error(win_req_t req);
  return 32'(req.index) >= NumRegs || (req.write && (32'(req.index) != RegCmd || !req.safety_ok));
endfunction

// the answer on the clock the unit is ready, against the model of that clock
task automatic window_clock();
  win_rsp_t rsp;
  if (!win_req.valid) return;
  if (model_only) begin
    rsp.ready = 1'b1;
    rsp.err = window_error(win_req);
    rsp.rdata = (rsp.err || win_req.write) ? '0 : model_register(32'(win_req.index));
  end else begin
    rsp = dut_win_rsp;
  end
  if (rsp.ready !== 1'b1) begin
    win_wait++;
    if (win_wait > WindowWaitMax) begin
      fail($sformatf("window index %0d not ready after %0d clocks", win_req.index, win_wait));
      win_done = 1'b1;
    end
    return;
  end
  win_done = 1'b1;
  win_rdata = rsp.rdata;
  win_err = rsp.err;
  win_want_err = window_error(win_req);
  win_model_rdata = (win_want_err || win_req.write) ? '0 : model_register(32'(win_req.index));
endtask

task automatic next_clock();
  @(negedge clk);
  #1;
endtask

task automatic idle(int unsigned count);
  repeat (count) next_clock();
endtask

task automatic win_access(bit write, int unsigned index, logic [31:0] wdata, bit safety_ok,
                          logic [3:0] strb);
  next_clock();
  win_req.valid = 1'b1;
  win_req.write = write;
  win_req.index = WindowIndexWidth'(index);
  win_req.wdata = wdata;
  win_req.strb = strb;
  win_req.safety_ok = safety_ok;
  win_req.port = 1'b0;
  win_done = 1'b0;
  win_wait = 0;
  while (!win_done) next_clock();
  win_req = '0;
  checks++;
  if (win_err !== win_want_err) begin
    fail($sformatf("window %s of index %0d: err %b, want %b", write ? "write" : "read", index,
                   win_err, win_want_err));
  end
endtask

// registers whose value moves with the microsecond tick are checked within one count
task automatic check_register(int unsigned index);
  logic [31:0] want;
  win_access(1'b0, index, '0, 1'b0, 4'h0);
  want = win_model_rdata;
  if (index == RegWdogCount || index == RegRtCount) begin
    checks++;
    if (win_rdata + 32'd1 < want || win_rdata > want + 32'd1) begin
      fail($sformatf("window index %0d is %0d, model %0d", index, win_rdata, want));
    end
  end else begin
    check32($sformatf("window index %0d", index), win_rdata, want);
  end
endtask

task automatic check_window();
  for (int r = 0; r < NumRegs; r++) if (r != RegCmd) check_register(r);
endtask

task automatic handover_command();
  win_access(1'b1, RegCmd, 32'h1, 1'b1, 4'h1);
endtask

// ---------------------------------------------------------------------------------------------
// clock edges

int unsigned tx_stall_percent = 0;
bit tx_hold = 1'b0;
int unsigned dut_tx_beat = 0;
bit dut_primary_before = 1'b0;
bit dut_isolate_before = 1'b0;
bit check_standby_level = 1'b1;


// outputs of the unit after the previous edge, against the model after its previous step
int unsigned clocks_in_reset_exit = 0;

task automatic compare_outputs();
  if (!rst_n) clocks_in_reset_exit = 0;
  else if (clocks_in_reset_exit < 100) clocks_in_reset_exit++;
  if (!rst_n) begin
    if (!model_only) begin
      checks++;
      if (s_tready !== 1'b0 || dut_m_tvalid !== 1'b0) fail("a beat taken or offered in reset");
    end
    return;
  end

  // levels
  check_level(LvRole, 32'(m_role), 32'(dut_role), 1'b1);
  check_level(LvEpoch, 32'(m_epoch), 32'(dut_epoch), 1'b1);
  check_level(LvOutRole, 32'(model_out_role()), 32'(dut_out_role), 1'b1);
  check_level(LvStandby, 32'(m_role == ROLE_STANDBY), 32'(dut_standby), check_standby_level);
  check_level(LvTripPrimary, 32'(m_role == ROLE_STANDBY && m_other_tripped), 32'(dut_trip_primary), 1'b1);
  check_level(LvPrimaryValid, 32'(m_primary_valid), 32'(dut_primary_valid), 1'b1);
  check_level(LvSide, 32'(m_role != ROLE_ALONE && m_side), 32'(dut_side), 1'b1);
  check_level(LvTxIdle, 32'(m_role == ROLE_ALONE && !m_send_valid), 32'(m_role == ROLE_ALONE && !dut_m_tvalid),
              m_role == ROLE_ALONE);
  if (!model_only) begin
    // the domain leaves reset on the second clock after rst_ni rises
    if (clocks_in_reset_exit >= 2) begin
      checks++;
      if (s_tready !== 1'b1) fail("s_tready_o low outside reset");
    end
    if (m_role == ROLE_ALONE && lv_model[LvRole][LevelHistory-1] == 32'(ROLE_ALONE)) begin
      checks++;
      if (dut_vote_wait !== 1'b0 || dut_health_load !== 1'b0 || dut_analog_load !== 1'b0 ||
          dut_mirror_load !== 1'b0 || dut_primary_valid !== 1'b0 || dut_standby !== 1'b0 ||
          dut_trip_primary !== 1'b0 || dut_trip_pair !== 1'b0 || dut_tick_adjust_valid !== 1'b0 ||
          dut_cycle_load_valid !== 1'b0) begin
        fail("an output of the pairing is active with pairing disabled");
      end
      checks++;
      if (dut_swap_allow !== matched || dut_swap_reject !== '0) begin
        fail($sformatf("swap allow %b, reject %b with pairing disabled, matched %b", dut_swap_allow,
                       dut_swap_reject, matched));
      end
    end

    // pulses and values
    if (dut_health_load === 1'b1) observe_event(EvHealthLoad, {32'd0, fold(1088'(dut_health_load_result), $bits(health_result_t))});
    if (dut_analog_load === 1'b1) observe_event(EvAnalogLoad, {32'd0, fold(1088'(dut_analog_trip), NumAnalog)});
    if (dut_mirror_load === 1'b1) observe_event(EvMirrorLoad, {32'd0, fold(1088'(dut_mirror), $bits(peer_mirror_t))});
    if (dut_primary_valid === 1'b1 && !dut_primary_before) begin
      observe_event(EvPrimary, {32'd0, primary_fold(dut_primary_group_trip, dut_primary_applied, dut_primary_pulse)});
    end
    dut_primary_before = dut_primary_valid === 1'b1;
    if (dut_tick_adjust_valid === 1'b1) observe_event(EvTickAdjust, 64'(dut_tick_adjust));
    if (dut_cycle_load_valid === 1'b1) observe_event(EvCycleLoad, {32'd0, dut_cycle_load});
    if (dut_trip_pair === 1'b1) observe_event(EvTripPair, 64'd1);
    if (dut_leave_primary === 1'b1) observe_event(EvLeave, 64'd1);
    if (dut_isolate_resync === 1'b1 && !dut_isolate_before) observe_event(EvIsolate, 64'd1);
    dut_isolate_before = dut_isolate_resync === 1'b1;
    if (cfg_boundary && (matched != '0 || dut_swap_allow != '0 || dut_swap_reject != '0)) begin
      observe_event(EvSwap, {58'd0, dut_swap_reject, dut_swap_allow});
    end
    if (dut_event_valid === 1'b1) begin
      observe_event(EvRecord, {26'd0, dut_event.aux, dut_event.data});
      checks++;
      if (dut_event.etype != EV_PAIR) fail($sformatf("record of type %0d", dut_event.etype));
      checks++;
      if (dut_irq !== 1'b1) fail("irq_o low with an EV_PAIR record");
    end
    if (dut_m_tvalid === 1'b1 && dut_tx_beat == 0) begin
      if (!p_tvalid_before) observe_event(EvTelegram, 64'(dut_m_tdata[31:24]));
      p_tvalid_before = 1'b1;
    end
    if (dut_m_tvalid === 1'b1 && m_tready) begin
      dut_tx_beat++;
      if (dut_m_tlast === 1'b1) begin
        dut_tx_beat = 0;
        p_tvalid_before = 1'b0;
      end
    end
  end
  view_allow = model_only ? mo_allow : dut_swap_allow;
  view_reject = model_only ? mo_reject : dut_swap_reject;
endtask

always @(posedge clk) begin
  sample_views();
  view_m_tvalid = model_only ? m_send_valid : dut_m_tvalid === 1'b1;
  view_m_tdata = model_only ? m_send[m_send_beat] : dut_m_tdata;
  view_m_tlast = model_only ? m_send_beat == m_send_len - 1 : dut_m_tlast === 1'b1;
  compare_outputs();
  if (rst_n) begin
    partner_receive();
    window_clock();
    match_events(1'b0);
  end
  clocks++;
  if (!rst_n) begin
    model_reset();
  end else begin
    model_step();
    if (cfg_boundary) banks_boundary(model_only ? mo_allow : view_allow,
                                     model_only ? mo_reject : view_reject);
  end
  if (s_tvalid) tp_head = (tp_head + 1) % TransportDepth;
end

// the outputs are sampled on the rising edge, as the units around the pairing control take them
task automatic sample_views();
  view_wait = model_only ? (m_role == ROLE_STANDBY && !m_go_done) : dut_vote_wait === 1'b1;
  view_go = model_only ? mo_go : dut_vote_go === 1'b1;
  view_adjust_valid = model_only ? m_adjust_pulse : dut_tick_adjust_valid === 1'b1;
  view_adjust = model_only ? PairAdjustWidth'(m_adjust_value) : dut_tick_adjust;
  view_cycle_load_valid = model_only ? m_load_pulse && !m_ready : dut_cycle_load_valid === 1'b1;
  if (model_only) begin
    m_adjust_pulse = 1'b0;
    m_load_pulse = 1'b0;
  end
  view_cycle_load = model_only ? m_load_value : dut_cycle_load;
  view_trip_pair = model_only ? mo_trip_pair : dut_trip_pair === 1'b1;
  view_trip_primary = model_only ? (m_role == ROLE_STANDBY && m_other_tripped) : dut_trip_primary === 1'b1;
  view_out_role = model_only ? model_out_role() : dut_out_role;
endtask

always @(negedge clk) begin
  if (rst_n) begin
    sequencer_clock();
    safe_state_clock();
    banks_clock();
    partner_clock();
  end
  m_tready <= !tx_hold && ($urandom % 100) >= tx_stall_percent;
  if (tp_count() != 0 && tp_time[tp_head] <= clocks) begin
    s_tvalid <= 1'b1;
    s_tdata  <= tp_data[tp_head];
    s_tlast  <= tp_last[tp_head];
  end else begin
    s_tvalid <= 1'b0;
    s_tdata  <= $urandom;
    s_tlast  <= $urandom % 2 == 0;
  end
end
