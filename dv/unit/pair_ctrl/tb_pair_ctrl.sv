module tb_pair_ctrl;
  import ery_pkg::*;

  localparam longint unsigned WatchdogClocks = 40_000_000;
  localparam int unsigned MinChecks = 20_000;

  // cycle of the unit and of the other hub, in clocks from the tick
  localparam int unsigned Period = 2500;
  localparam int unsigned FirstTick = 200;
  localparam int unsigned EvalOffset = 400;
  localparam int unsigned DecisionOffset = 20;
  localparam int unsigned AgreedClocks = 300;
  localparam int unsigned VotePassClocks = 40;
  localparam int unsigned ReadbackDelay = 150;
  localparam int unsigned UsClocks = 64;

  // event matching
  localparam int unsigned Tolerance = 3;
  localparam int unsigned EventSlots = 64;
  localparam int unsigned MaxBeats = 64;
  localparam int unsigned TransportDepth = 8192;

  // window indices of the pairing window
  localparam int unsigned RegStatus = 0;
  localparam int unsigned RegCmd = 1;
  localparam int unsigned RegEpoch = 2;
  localparam int unsigned RegHandover = 3;
  localparam int unsigned RegHandovers = 4;
  localparam int unsigned RegTakeovers = 5;
  localparam int unsigned RegTickError = 6;
  localparam int unsigned RegTickCorr = 7;
  localparam int unsigned RegCycle = 8;
  localparam int unsigned RegMatched = 9;
  localparam int unsigned RegUnmatched = 10;
  localparam int unsigned RegPartner = 11;
  localparam int unsigned RegCommit = 12;
  localparam int unsigned RegSkipped = 13;
  localparam int unsigned RegWdogCount = 14;
  localparam int unsigned RegRtCount = 15;
  localparam int unsigned RegRxSeq = 16;
  localparam int unsigned RegTxSeq = 17;
  localparam int unsigned RegMark = 18;
  localparam int unsigned RegValid = 19;
  localparam int unsigned RegErrLen = 20;
  localparam int unsigned RegErrCheck = 21;
  localparam int unsigned RegErrSeq = 22;
  localparam int unsigned RegTxCount = 23;
  localparam int unsigned RegTxReplaced = 24;
  localparam int unsigned RegLink = 25;
  localparam int unsigned NumRegs = 26;

  // pulse and value events compared between the unit and the model
  localparam int unsigned EvGo = 0;
  localparam int unsigned EvHealthLoad = 1;
  localparam int unsigned EvAnalogLoad = 2;
  localparam int unsigned EvMirrorLoad = 3;
  localparam int unsigned EvPrimary = 4;
  localparam int unsigned EvTickAdjust = 5;
  localparam int unsigned EvCycleLoad = 6;
  localparam int unsigned EvTripPair = 7;
  localparam int unsigned EvLeave = 8;
  localparam int unsigned EvIsolate = 9;
  localparam int unsigned EvSwap = 10;
  localparam int unsigned EvRecord = 11;
  localparam int unsigned EvTelegram = 12;
  localparam int unsigned NumEvents = 13;

  // level outputs compared away from their edges
  localparam int unsigned LvRole = 0;
  localparam int unsigned LvEpoch = 1;
  localparam int unsigned LvOutRole = 2;
  localparam int unsigned LvStandby = 3;
  localparam int unsigned LvTripPrimary = 4;
  localparam int unsigned LvPrimaryValid = 5;
  localparam int unsigned LvSide = 6;
  localparam int unsigned LvTxIdle = 7;
  localparam int unsigned NumLevels = 8;
  localparam int unsigned LevelHistory = 2 * Tolerance + 1;

  typedef logic [PairTelegramWords-1:0][31:0] tg_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // stimulus
  logic                               s_tvalid = 1'b0;
  logic [31:0]                        s_tdata = '0;
  logic                               s_tlast = 1'b0;
  logic                               m_tready = 1'b1;
  logic                               side = 1'b0;
  pair_cfg_t                          cfg;
  logic [31:0]                        period = Period;
  logic                               cfg_boundary = 1'b0;
  logic                               us_tick = 1'b0;
  logic                               tick = 1'b0;
  logic [31:0]                        cycle = '0;
  logic [31:0]                        since_tick = '0;
  logic                               eval_start = 1'b0;
  logic [31:0]                        eval_cycle = '0;
  logic                               vote_ready = 1'b0;
  logic                               vote_start = 1'b0;
  health_result_t                     health = '0;
  logic [NumAnalog-1:0]               analog_trip = '0;
  logic [NumGroups-1:0]               analog_group_trip = '0;
  peer_mirror_t                       peer_mirror = '0;
  logic [PeerCrossWords-1:0][31:0]    peer_applied = '1;
  logic [31:0]                        payload_crc = '0;
  pulse_cmd_t                         pulse = '0;
  logic                               readback_good = 1'b0;
  logic [31:0]                        readback_cycle = '0;
  logic                               readback_checked = 1'b0;
  logic                               readback_fault = 1'b0;
  logic                               tripped = 1'b0;
  logic                               trip_new = 1'b0;
  logic [NumTripCauses-1:0]           trip_latched = '0;
  logic [NumCfgBanks-1:0][31:0]       crc_active = '0;
  logic [NumCfgBanks-1:0][31:0]       crc_pending = '0;
  logic [NumCfgBanks-1:0]             matched = '0;
  logic                               skip_pulse = 1'b0;
  logic                               skip_loopback = 1'b0;
  win_req_t                           win_req = '0;

  // results of the unit
  logic                               s_tready;
  logic                               dut_m_tvalid;
  logic [31:0]                        dut_m_tdata;
  logic                               dut_m_tlast;
  logic                               dut_vote_wait;
  logic                               dut_vote_go;
  logic                               dut_tick_adjust_valid;
  logic signed [PairAdjustWidth-1:0]  dut_tick_adjust;
  logic                               dut_cycle_load_valid;
  logic [31:0]                        dut_cycle_load;
  logic                               dut_health_load;
  health_result_t                     dut_health_load_result;
  logic                               dut_analog_load;
  logic [NumAnalog-1:0]               dut_analog_trip;
  logic                               dut_primary_valid;
  logic [NumGroups-1:0]               dut_primary_group_trip;
  logic [PeerCrossWords-1:0][31:0]    dut_primary_applied;
  pulse_cmd_t                         dut_primary_pulse;
  logic                               dut_mirror_load;
  peer_mirror_t                       dut_mirror;
  logic [NumCfgBanks-1:0]             dut_swap_allow;
  logic [NumCfgBanks-1:0]             dut_swap_reject;
  pair_role_e                         dut_role;
  logic [PairEpochWidth-1:0]          dut_epoch;
  logic                               dut_side;
  pair_role_e                         dut_out_role;
  logic                               dut_standby;
  logic                               dut_leave_primary;
  logic                               dut_isolate_resync;
  logic                               dut_trip_primary;
  logic                               dut_trip_pair;
  win_rsp_t                           dut_win_rsp;
  logic                               dut_event_valid;
  event_req_t                         dut_event;
  logic                               dut_irq;

  ery_pair_ctrl dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_tvalid_i          (s_tvalid),
      .s_tready_o          (s_tready),
      .s_tdata_i           (s_tdata),
      .s_tlast_i           (s_tlast),
      .m_tvalid_o          (dut_m_tvalid),
      .m_tready_i          (m_tready),
      .m_tdata_o           (dut_m_tdata),
      .m_tlast_o           (dut_m_tlast),
      .side_i              (side),
      .cfg_i               (cfg),
      .period_i            (period),
      .cfg_boundary_i      (cfg_boundary),
      .us_tick_i           (us_tick),
      .tick_i              (tick),
      .cycle_i             (cycle),
      .since_tick_i        (since_tick),
      .eval_start_i        (eval_start),
      .eval_cycle_i        (eval_cycle),
      .vote_ready_i        (vote_ready),
      .vote_start_i        (vote_start),
      .vote_wait_o         (dut_vote_wait),
      .vote_go_o           (dut_vote_go),
      .tick_adjust_valid_o (dut_tick_adjust_valid),
      .tick_adjust_o       (dut_tick_adjust),
      .cycle_load_valid_o  (dut_cycle_load_valid),
      .cycle_load_o        (dut_cycle_load),
      .health_i            (health),
      .health_load_o       (dut_health_load),
      .health_load_result_o(dut_health_load_result),
      .analog_trip_i       (analog_trip),
      .analog_group_trip_i (analog_group_trip),
      .analog_load_o       (dut_analog_load),
      .analog_trip_o       (dut_analog_trip),
      .primary_valid_o     (dut_primary_valid),
      .primary_group_trip_o(dut_primary_group_trip),
      .primary_applied_o   (dut_primary_applied),
      .primary_pulse_o     (dut_primary_pulse),
      .peer_mirror_i       (peer_mirror),
      .peer_applied_i      (peer_applied),
      .peer_mirror_load_o  (dut_mirror_load),
      .peer_mirror_o       (dut_mirror),
      .payload_crc_i       (payload_crc),
      .pulse_i             (pulse),
      .readback_good_i     (readback_good),
      .readback_cycle_i    (readback_cycle),
      .readback_checked_i  (readback_checked),
      .readback_fault_i    (readback_fault),
      .tripped_i           (tripped),
      .trip_new_i          (trip_new),
      .trip_latched_i      (trip_latched),
      .crc_active_i        (crc_active),
      .crc_pending_i       (crc_pending),
      .matched_i           (matched),
      .swap_allow_o        (dut_swap_allow),
      .swap_reject_o       (dut_swap_reject),
      .skip_pulse_i        (skip_pulse),
      .skip_loopback_i     (skip_loopback),
      .role_o              (dut_role),
      .epoch_o             (dut_epoch),
      .side_o              (dut_side),
      .out_role_o          (dut_out_role),
      .standby_o           (dut_standby),
      .leave_primary_o     (dut_leave_primary),
      .isolate_resync_o    (dut_isolate_resync),
      .trip_primary_o      (dut_trip_primary),
      .trip_pair_o         (dut_trip_pair),
      .win_req_i           (win_req),
      .win_rsp_o           (dut_win_rsp),
      .event_valid_o       (dut_event_valid),
      .event_o             (dut_event),
      .irq_o               (dut_irq)
  );

  `include "tb_checks.svh"
  `include "tb_crc32p4.svh"

  // With +model_only the model stands in for the unit, so that the model, the partner and the
  // environment can be run against each other without the design.
  bit model_only = 1'b0;

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired after %0d clocks", WatchdogClocks);
    $finish;
  end

  function automatic logic [31:0] sat32(logic [31:0] value, bit step);
    /* verilator no_inline_task */
    return (step && value != 32'hFFFF_FFFF) ? value + 32'd1 : value;
  endfunction

  function automatic logic [15:0] sat16(logic [15:0] value, bit step);
    /* verilator no_inline_task */
    return (step && value != 16'hFFFF) ? value + 16'd1 : value;
  endfunction

  function automatic logic [7:0] sat8(logic [7:0] value, bit step);
    /* verilator no_inline_task */
    return (step && value != 8'hFF) ? value + 8'd1 : value;
  endfunction

  function automatic logic [31:0] mix32(logic [31:0] a, logic [31:0] b);
    /* verilator no_inline_task */
    logic [31:0] value;
    value = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15 + (a << 6) + (a >> 2));
    value = value ^ (value >> 15);
    value = value * 32'h85EB_CA6B;
    return value ^ (value >> 13);
  endfunction

  function automatic logic [7:0] type_code(pair_type_e kind);
    /* verilator no_inline_task */
    return safety_type_byte(PairTypeCodes, kind);
  endfunction

  function automatic int unsigned type_words(pair_type_e kind);
    /* verilator no_inline_task */
    return 32'(safety_type_byte(PairTypeWords, kind));
  endfunction

  // type index of a code, 4 for none
  function automatic int unsigned type_index(logic [7:0] code);
    /* verilator no_inline_task */
    for (int t = 0; t < PairTypes; t++) begin
      if (code == type_code(pair_type_e'(t))) return t;
    end
    return PairTypes;
  endfunction

  function automatic logic [31:0] telegram_crc(logic [31:0] id, tg_t words, int unsigned length);
    /* verilator no_inline_task */
    logic [31:0] crc;
    crc = id;
    for (int w = 0; w < PairTelegramWords; w++) begin
      if (w < length - 1) crc = crc32p4_word(crc, words[w]);
    end
    return crc32p4_final(crc);
  endfunction

  function automatic logic [31:0] fold(logic [1087:0] value, int unsigned bits);
    /* verilator no_inline_task */
    logic [31:0] result;
    result = 32'h1234_5678;
    for (int w = 0; w < 34; w++) begin
      if (32 * w < bits) result = mix32(result, value[32*w+:32]);
    end
    return result;
  endfunction

  function automatic logic [31:0] tx_id_of(pair_cfg_t value, bit hub_side);
    /* verilator no_inline_task */
    return hub_side ? value.id ^ 32'd1 : value.id;
  endfunction

  function automatic logic [15:0] next_epoch(bit hub_side, logic [15:0] epoch);
    /* verilator no_inline_task */
    logic [16:0] value;
    value = {1'b0, epoch} + 17'd1;
    if (value[0] != !hub_side) value = value + 17'd1;
    if (value > 17'hFFFF) value = hub_side ? 17'hFFFE : 17'hFFFF;
    return value[15:0];
  endfunction

  function automatic bit epoch_of_side(bit hub_side, logic [15:0] epoch);
    /* verilator no_inline_task */
    return epoch[0] == !hub_side;
  endfunction

  // health result in the words 10 to 13 of a decision telegram
  function automatic logic [3:0][31:0] health_words(health_result_t value);
    /* verilator no_inline_task */
    logic [3:0][31:0] words;
    words = '0;
    words[0][2:0] = value.health.state[0];
    words[0][6:4] = value.health.state[1];
    words[0][10:8] = value.health.state[2];
    words[0][14:12] = value.health.state[3];
    words[0][19:16] = value.health.voting;
    words[0][22:20] = value.health.mode;
    words[0][24] = value.health.startup;
    words[0][25] = value.health.trip_no_voter;
    words[0][26] = value.health.trip_degraded;
    words[0][27] = value.health.trip_hash_split;
    words[1][4:0] = value.probation[0];
    words[1][9:5] = value.probation[1];
    words[1][14:10] = value.probation[2];
    words[1][19:15] = value.probation[3];
    words[2][7:0] = value.persist[0];
    words[2][15:8] = value.persist[1];
    words[2][23:16] = value.persist[2];
    words[2][31:24] = value.persist[3];
    words[3] = value.remaining;
    return words;
  endfunction

  function automatic health_result_t health_of_words(logic [3:0][31:0] words);
    /* verilator no_inline_task */
    health_result_t value;
    value = '0;
    value.health.state[0] = chan_state_e'(words[0][2:0]);
    value.health.state[1] = chan_state_e'(words[0][6:4]);
    value.health.state[2] = chan_state_e'(words[0][10:8]);
    value.health.state[3] = chan_state_e'(words[0][14:12]);
    value.health.voting = words[0][19:16];
    value.health.mode = sys_mode_e'(words[0][22:20]);
    value.health.startup = words[0][24];
    value.health.trip_no_voter = words[0][25];
    value.health.trip_degraded = words[0][26];
    value.health.trip_hash_split = words[0][27];
    value.probation[0] = words[1][4:0];
    value.probation[1] = words[1][9:5];
    value.probation[2] = words[1][14:10];
    value.probation[3] = words[1][19:15];
    value.persist[0] = words[2][7:0];
    value.persist[1] = words[2][15:8];
    value.persist[2] = words[2][23:16];
    value.persist[3] = words[2][31:24];
    value.remaining = words[3];
    return value;
  endfunction

  function automatic peer_mirror_t mirror_of_words(tg_t words);
    /* verilator no_inline_task */
    peer_mirror_t value;
    value.state = peer_state_e'(words[28][1:0]);
    value.marked = words[28][2];
    value.rt_count = words[28][23:4];
    value.next_seq = words[29];
    value.mark_seq = words[30];
    value.held[0] = words[31];
    value.held[1] = words[32];
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // plant: what both hubs see of the channels in each cycle

  logic [31:0] plant_salt = 32'h5EED_0001;

  function automatic health_result_t plant_health(logic [31:0] k);
    health_result_t value;
    logic [31:0] r0, r1, r2;
    r0 = mix32(plant_salt, k);
    r1 = mix32(r0, 32'd1);
    r2 = mix32(r1, 32'd2);
    value = '0;
    value.health.state[0] = CH_ACTIVE;
    value.health.state[1] = CH_ACTIVE;
    value.health.state[2] = r0[0] ? CH_ACTIVE : CH_PROBATION;
    value.health.state[3] = r0[1] ? CH_ACTIVE : CH_ISOLATED;
    value.health.voting = {r0[1], r0[0], 2'b11};
    value.health.mode = MODE_2OO4;
    value.probation[2] = r0[0] ? 5'd0 : 5'(r1[3:0]);
    value.persist[3] = r1[15:8];
    value.remaining = r2 & 32'h0000_FFFF;
    return value;
  endfunction

  function automatic logic [NumAnalog-1:0] plant_analog(logic [31:0] k);
    logic [NumAnalog-1:0] value;
    for (int w = 0; w < NumAnalog / 32; w++) value[32*w+:32] = mix32(plant_salt + 32'(w), k) & 32'h0101_0011;
    return value;
  endfunction

  function automatic logic [31:0] plant_payload(logic [31:0] k);
    return mix32(plant_salt ^ 32'hA5A5_0000, k);
  endfunction

  function automatic logic [31:0] plant_word(logic [31:0] k, int unsigned which);
    return mix32(plant_salt + 32'(which) * 32'h1001, k);
  endfunction

  `include "pair_model.svh"
  `include "pair_partner.svh"
  `include "pair_env.svh"
  `include "pair_tests.svh"

endmodule
