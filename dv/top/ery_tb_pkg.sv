package ery_tb_pkg;

  import ery_pkg::*;

  // register offsets
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegVersion = 16'h004;
  localparam logic [15:0] RegStatus = 16'h008;
  localparam logic [15:0] RegCycle = 16'h00C;
  localparam logic [15:0] RegEvalCycle = 16'h010;
  localparam logic [15:0] RegChanState = 16'h014;
  localparam logic [15:0] RegVoting = 16'h018;
  localparam logic [15:0] RegTripCause = 16'h01C;
  localparam logic [15:0] RegTripPresent = 16'h020;
  localparam logic [15:0] RegAckArm = 16'h024;
  localparam logic [15:0] RegAckConfirm = 16'h028;
  localparam logic [15:0] RegSwTrip = 16'h02C;
  localparam logic [15:0] RegMaintArm = 16'h030;
  localparam logic [15:0] RegMaintConfirm = 16'h034;
  localparam logic [15:0] RegChanCmd = 16'h038;
  localparam logic [15:0] RegCmdStatus = 16'h03C;
  localparam logic [15:0] RegIrqStatus = 16'h040;
  localparam logic [15:0] RegIrqEnable = 16'h044;
  localparam logic [15:0] RegPulseCmd = 16'h048;
  localparam logic [15:0] RegPulseMask = 16'h04C;
  localparam logic [15:0] RegPulseResult = 16'h050;
  localparam logic [15:0] RegPulseFail = 16'h054;
  localparam logic [15:0] RegRxStatus = 16'h060;
  localparam logic [15:0] RegCmpStatus = 16'h070;
  localparam logic [15:0] RegAlarms = 16'h074;
  localparam logic [15:0] RegProbation = 16'h078;
  localparam logic [15:0] RegPersist = 16'h07C;
  localparam logic [15:0] RegDegraded = 16'h080;
  localparam logic [15:0] RegLatency = 16'h084;
  localparam logic [15:0] RegEcc = 16'h088;
  localparam logic [15:0] RegReadbackAlarm = 16'h08C;
  localparam logic [15:0] RegReadbackFaults = 16'h090;
  localparam logic [15:0] RegOutFrames = 16'h094;
  localparam logic [15:0] RegCommitCtrl = 16'h100;
  localparam logic [15:0] RegCommitStatus = 16'h104;
  localparam logic [15:0] RegCoreCrc = 16'h108;
  localparam logic [15:0] RegAnalogCrc = 16'h10C;
  localparam logic [15:0] RegJobsCrc = 16'h110;
  localparam logic [15:0] RegCoreShadow = 16'h200;
  localparam logic [15:0] RegCoreActive = 16'h300;
  localparam logic [15:0] RegAnalogShadow = 16'h1000;
  localparam logic [15:0] RegJobShadow = 16'h2000;
  localparam logic [15:0] RegPairStatus = 16'hA00;
  localparam logic [15:0] RegPairCmd = 16'hA04;
  localparam logic [15:0] RegPairEpoch = 16'hA08;
  localparam logic [15:0] RegPairHandovers = 16'hA10;
  localparam logic [15:0] RegPairTakeovers = 16'hA14;

  localparam logic [31:0] IdValue = 32'h4552_5944;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [31:0] AckArmKey = 32'hA5A5_5A5A;
  localparam logic [31:0] AckConfirmKey = 32'h5A5A_A5A5;
  localparam logic [31:0] MaintArmKey = 32'h4D41_494E;
  localparam logic [31:0] MaintConfirmKey = 32'h434F_4E46;

  // core bank word indices
  localparam int unsigned CorePeriod = 0;
  localparam int unsigned CoreWinOpen = 1;
  localparam int unsigned CoreWinClose = 2;
  localparam int unsigned CorePersistLimit = 3;
  localparam int unsigned CoreXcheckFilter = 4;
  localparam int unsigned CoreGroup1oo2 = 5;
  localparam int unsigned CoreAutoResync = 6;
  localparam int unsigned CorePosttrip = 7;
  localparam int unsigned CoreDegradedCycles = 8;
  localparam int unsigned CoreWdogMin = 9;
  localparam int unsigned CoreWdogMax = 10;
  localparam int unsigned CoreAckWindow = 11;
  localparam int unsigned CoreResyncTimeout = 12;
  localparam int unsigned CorePeerCtrl = 13;
  localparam int unsigned CorePeerWdog = 15;
  localparam int unsigned CorePairCtrl = 18;
  localparam int unsigned CorePairWdog = 19;
  localparam int unsigned CorePairLatency = 21;
  localparam int unsigned CorePairSlew = 22;
  localparam int unsigned CorePairLock = 23;
  localparam int unsigned CorePairDecideLimit = 24;

  // result code of an uncorrectable chunk buffer word, and the codes counted in RESYNC_ABORTS
  localparam int unsigned RsBufferEcc = 10;
  localparam int unsigned ResyncAbortCodes = 10;

  localparam int unsigned SyncFrameWords = HeaderWords + SyncPayloadWords + 1;
  localparam int unsigned OutFrameWords = HeaderWords + OutPayloadWords + 1;

  // fault kinds a channel can inject into one cycle
  typedef enum int {
    INJ_NONE,
    INJ_CRC,
    INJ_SEQ,
    INJ_CYCLE,
    INJ_LENGTH,
    INJ_ID,
    INJ_FTYPE,
    INJ_LATE,
    INJ_MISSING,
    INJ_BABBLE,
    INJ_EARLY,
    INJ_STALL,
    INJ_STALL_LATE,
    INJ_HASH,
    INJ_CLOSE_BEAT,
    INJ_AFTER_CLOSE
  } inject_e;

  function automatic string inject_name(inject_e kind);
    case (kind)
      INJ_CRC: return "crc";
      INJ_SEQ: return "seq";
      INJ_CYCLE: return "cycle";
      INJ_LENGTH: return "length";
      INJ_ID: return "id";
      INJ_FTYPE: return "ftype";
      INJ_LATE: return "late";
      INJ_MISSING: return "missing";
      INJ_BABBLE: return "babble";
      INJ_EARLY: return "early";
      INJ_STALL: return "stall";
      INJ_STALL_LATE: return "stall_late";
      INJ_HASH: return "hash";
      INJ_CLOSE_BEAT: return "close_beat";
      INJ_AFTER_CLOSE: return "after_close";
      default: return "none";
    endcase
  endfunction

  // shared testbench time base, written by tb_top only
  longint unsigned clk_count;
  longint unsigned tick1_clock;
  int unsigned reset_epoch;
  bit hub_in_reset;
  bit tb_done;

  // failures of every check, the verdict of the test
  int unsigned error_count;

  function automatic void tb_fail(string text);
    error_count++;
    $display("ERROR %0d: %s", clk_count, text);

    // a run stopped by its wall-clock limit still shows its failures
    $fflush();
  endfunction

  // Icarus cannot select a member of a struct parameter, so the reset timing is read here
  function automatic int unsigned reset_timing(int unsigned field);
    core_cfg_t cfg;
    cfg = CoreCfgReset;
    case (field)
      CorePeriod:  return cfg.period;
      CoreWinOpen: return cfg.win_open;
      default:     return cfg.win_close;
    endcase
  endfunction

  // window timing in use, written by the model
  int unsigned cfg_period = reset_timing(CorePeriod);
  int unsigned cfg_win_open = reset_timing(CoreWinOpen);
  int unsigned cfg_win_close = reset_timing(CoreWinClose);

  function automatic longint unsigned tick_clock(int unsigned cycle);
    return tick1_clock + longint'(cycle - 1) * cfg_period;
  endfunction

  // channel stimulus controls, indexed by channel
  inject_e inj_kind[NumChan];
  int unsigned inj_cycle[NumChan];
  logic [63:0] hash_xor[NumChan];
  bit silent[NumChan];
  int unsigned send_offset[NumChan];
  bit send_offset_random = 1'b1;
  int unsigned tx_gap_pct[NumChan];
  int unsigned sync_ready_pct[NumChan];
  bit sync_hold[NumChan];
  int unsigned demand_flip_word[NumChan];
  logic [31:0] demand_flip_mask[NumChan];
  logic [31:0] demand_force_zero[NumChan][DemandWords];
  logic [31:0] demand_force_one[NumChan][DemandWords];
  int unsigned input_flip_word[NumChan];
  logic [31:0] input_flip_mask[NumChan];
  int unsigned input_skew[NumChan];
  bit analog_force[NumChan];
  int unsigned analog_force_point[NumChan];
  logic [15:0] analog_force_value[NumChan];
  logic [15:0] analog_base[NumAnalog];
  bit plant_inputs_static;

  // Demand of every channel before its own injected faults, for the latest cycles. Each entry
  // keeps the epoch, cycle and channel it holds, so an entry of an older cycle never matches.
  localparam int unsigned CleanCycles = 64;

  logic [NumOutputs-1:0] clean_demand[CleanCycles][NumChan];
  longint unsigned clean_tag[CleanCycles][NumChan];
  bit clean_valid[CleanCycles][NumChan];

  function automatic longint unsigned clean_key(int unsigned cycle, int unsigned chan);
    return {16'(reset_epoch), 32'(cycle), 16'(chan)};
  endfunction

  function automatic void clean_put(int unsigned cycle, int unsigned chan,
                                    logic [NumOutputs-1:0] demand);
    clean_demand[cycle%CleanCycles][chan] = demand;
    clean_tag[cycle%CleanCycles][chan] = clean_key(cycle, chan);
    clean_valid[cycle%CleanCycles][chan] = 1'b1;
  endfunction

  function automatic bit clean_known(int unsigned cycle, int unsigned chan);
    return clean_valid[cycle%CleanCycles][chan] &&
           clean_tag[cycle%CleanCycles][chan] == clean_key(cycle, chan);
  endfunction

  function automatic logic [NumOutputs-1:0] clean_get(int unsigned cycle, int unsigned chan);
    return clean_demand[cycle%CleanCycles][chan];
  endfunction

  // application state size and resync behaviour of the channel models
  int unsigned state_words = 64;
  int unsigned chunk_words = StateChunkMaxWords;

  typedef enum int {
    DF_NONE,
    DF_IGNORE,
    DF_STALL,
    DF_STALL_INSIDE,
    DF_BAD_CRC,
    DF_WRONG_INDEX,
    DF_NO_CREDIT,
    DF_WRONG_DATA,
    DF_OLD_CHUNK
  } donor_fault_e;

  // a donor fault applies to the next snapshot request only, then clears
  donor_fault_e donor_fault[NumChan];
  int unsigned donor_fault_chunk[NumChan];
  int unsigned donor_stall_clocks[NumChan];
  // the faulty chunk is held until this clock, 0 for none
  longint unsigned donor_fault_at[NumChan];
  bit scramble_state[NumChan];

  // the hub link is held for this many clocks after a SNAP_REQ, or inside a forwarded chunk
  int unsigned hold_after_request[NumChan];
  int unsigned hold_in_forward[NumChan];

  typedef enum int {
    LB_ECHO,
    LB_SILENT,
    LB_CORRUPT
  } loop_mode_e;

  loop_mode_e loop_mode[NumChan];

  // frames from the hub other than SYNC, as the channels received them, the latest ones kept
  typedef struct packed {
    int unsigned     chan;
    frame_type_e     ftype;
    int unsigned     cycle;
    int unsigned     word0;
    int unsigned     word1;
    int unsigned     index;
    bit              last;
    int unsigned     length;
    longint unsigned first;
    longint unsigned done;
  } hub_cmd_t;

  localparam int unsigned HubCmdDepth = 65536;

  hub_cmd_t hub_cmds[HubCmdDepth];
  int unsigned hub_cmd_total;

  function automatic void hub_cmd_push(hub_cmd_t record);
    hub_cmds[hub_cmd_total%HubCmdDepth] = record;
    hub_cmd_total++;
  endfunction

  // records held, oldest first from hub_cmd_first()
  function automatic int unsigned hub_cmd_held();
    return (hub_cmd_total < HubCmdDepth) ? hub_cmd_total : HubCmdDepth;
  endfunction

  function automatic hub_cmd_t hub_cmd_at(int unsigned age);
    return hub_cmds[(hub_cmd_total-hub_cmd_held()+age)%HubCmdDepth];
  endfunction

  // resync result taken by the reference model at a decision
  typedef struct packed {
    int unsigned decision;
    int unsigned chan;
    int unsigned donor;
    int unsigned cycle;
    int unsigned code;
  } resync_result_rec_t;

  // resync and loopback results seen by the channels
  int unsigned rejoin_starts[NumChan];
  int unsigned rejoin_commits[NumChan];
  int unsigned rejoin_aborts[NumChan];
  int unsigned rejoin_chunks[NumChan];
  int unsigned rejoin_bad_chunks[NumChan];
  int unsigned donor_requests[NumChan];
  int unsigned donor_credits[NumChan];
  int unsigned donor_chunks_sent[NumChan];
  int unsigned donor_late_credits[NumChan];
  int unsigned loop_patterns[NumChan];
  int unsigned loop_echoes[NumChan];

  // CRC-64 of each donor snapshot, for the latest cycles
  localparam int unsigned SnapshotCycles = 64;

  logic [63:0] snapshot_crc[SnapshotCycles];
  int unsigned snapshot_cycle[SnapshotCycles];
  bit snapshot_valid[SnapshotCycles];

  function automatic void snapshot_put(int unsigned cycle, logic [63:0] crc);
    snapshot_crc[cycle%SnapshotCycles] = crc;
    snapshot_cycle[cycle%SnapshotCycles] = cycle;
    snapshot_valid[cycle%SnapshotCycles] = 1'b1;
  endfunction

  function automatic bit snapshot_known(int unsigned cycle);
    return snapshot_valid[cycle%SnapshotCycles] && snapshot_cycle[cycle%SnapshotCycles] == cycle;
  endfunction

  // output module controls
  int unsigned om_ready_pct = 100;
  bit om_hold;
  logic [NumOutputs-1:0] readback_flip;
  logic [31:0] pulse_fail_mask;

  // with the gate set, readback frames wait and readback_release lets that many go
  bit readback_gate;
  int unsigned readback_release;

  // check codes, bit-serial and reflected, one word at a time from an all-ones start; the
  // caller inverts the result
  function automatic logic [31:0] crc32c_next(logic [31:0] crc, logic [31:0] word);
    logic [31:0] next;
    next = crc ^ word;
    for (int b = 0; b < 32; b++) next = next[0] ? ((next >> 1) ^ 32'h82F6_3B78) : (next >> 1);
    return next;
  endfunction

  function automatic logic [63:0] crc64_next(logic [63:0] crc, logic [31:0] word);
    logic [63:0] next;
    next = crc ^ 64'(word);
    for (int b = 0; b < 32; b++) next = next[0] ? ((next >> 1) ^ 64'hC96C_5795_D787_0F42) : (next >> 1);
    return next;
  endfunction

  function automatic logic [31:0] header0(frame_type_e ftype, int unsigned id, int unsigned seq);
    return {ftype, 8'(id), 16'(seq)};
  endfunction

  function automatic int unsigned mix32(int unsigned a, int unsigned b);
    int unsigned x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA77;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  // plant inputs seen at a cycle
  function automatic logic [31:0] plant_input_word(int unsigned cycle, int unsigned word);
    if (plant_inputs_static) return mix32(1, word);
    return mix32(cycle / 4, word + 1000) | mix32(cycle / 4 + 77, word);
  endfunction

  function automatic logic [15:0] plant_analog(int unsigned cycle, int unsigned point);
    return analog_base[point] + 16'(mix32(cycle / 8, point) % 64);
  endfunction

endpackage
