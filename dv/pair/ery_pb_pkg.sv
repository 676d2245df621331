package ery_pb_pkg;

  import ery_pkg::*;

  localparam int unsigned NumSides = 2;
  localparam int unsigned SideA = 0;
  localparam int unsigned SideB = 1;

  // clock of side A in ps; side B runs 100 ppm slower
  localparam real ClockPeriodPs = 15625.0;
  localparam real DriftPpm = 100.0;

  // pairing window and core bank words past the peer link fields
  localparam logic [15:0] RegPairWindow = 16'h0A00;
  localparam logic [15:0] RegPairStatus = RegPairWindow + 16'h00;
  localparam logic [15:0] RegPairCmd = RegPairWindow + 16'h04;
  localparam logic [15:0] RegPairEpoch = RegPairWindow + 16'h08;
  localparam logic [15:0] RegPairHandover = RegPairWindow + 16'h0C;
  localparam logic [15:0] RegPairHandovers = RegPairWindow + 16'h10;
  localparam logic [15:0] RegPairTakeovers = RegPairWindow + 16'h14;
  localparam logic [15:0] RegPairTickError = RegPairWindow + 16'h18;
  localparam logic [15:0] RegPairMatched = RegPairWindow + 16'h24;

  localparam int unsigned PairCoreWords = 25;
  localparam int unsigned CorePeriod = 0;
  localparam int unsigned CoreWinClose = 2;
  localparam int unsigned CorePairCtrl = 18;
  localparam int unsigned CorePairWdog = 19;
  localparam int unsigned CorePairId = 20;
  localparam int unsigned CorePairLatency = 21;
  localparam int unsigned CorePairSlew = 22;
  localparam int unsigned CorePairLock = 23;
  localparam int unsigned CorePairDecideLimit = 24;

  // PAIR_STATUS fields
  localparam int unsigned PsReady = 3;
  localparam int unsigned PsLocked = 4;
  localparam int unsigned PsReleased = 9;
  localparam int unsigned PsRefused = 11;
  localparam int unsigned PsOtherTripped = 12;
  localparam int unsigned PsNotSettled = 15;

  localparam int unsigned TcPairPrimaryBit = 10;
  localparam int unsigned TcPairBit = 11;

  localparam int unsigned SyncWords = HeaderWords + SyncPayloadWords + 1;
  localparam int unsigned OutWords = HeaderWords + OutPayloadWords + 1;
  localparam int unsigned ReadbackWords = HeaderWords + OutPayloadWords + 1;

  localparam logic [7:0] TgDecision = 8'h41;
  localparam logic [7:0] TgTrip = 8'h42;
  localparam logic [7:0] TgStatus = 8'h43;
  localparam logic [7:0] TgRelease = 8'h44;

  // testbench time base, in clocks of a free-running 64 MHz reference
  longint unsigned ref_clock = 0;
  int unsigned error_count = 0;

  function automatic void pb_fail(string text);
    error_count++;
    $display("ERROR %0d: %s", ref_clock, text);
    $fflush();
  endfunction

  function automatic string side_name(int unsigned side);
    return side == SideA ? "A" : "B";
  endfunction

  function automatic string role_name(logic [1:0] role);
    case (role)
      2'd0: return "ALONE";
      2'd1: return "PRIMARY";
      2'd2: return "STANDBY";
      default: return "BAD";
    endcase
  endfunction

  // core bank values in force on both hubs, reset values first
  logic [31:0] core_words[PairCoreWords] = '{
    32'd64_000, 32'd2_000, 32'd48_000, 32'd3, 32'd3, 32'd0, 32'd0, 32'd64, 32'd1000,
    32'd16_000, 32'd112_000, 32'd640_000, 32'd16, 32'h0000_0300, 32'd0, 32'd300_000,
    32'd0, 32'd0, 32'h1010_0300, 32'd3200, 32'd0, 32'd0, 32'd64, 32'd256, 32'd1024
  };

  // stimulus knobs
  int unsigned link_latency = 64;
  bit hub_clock_run[NumSides] = '{1'b1, 1'b1};

  // pair_side_i of each hub, changed only while its reset is asserted
  bit side_strap[NumSides] = '{1'b0, 1'b1};

  // per direction, index is the sending side
  int unsigned link_loss_pct[NumSides] = '{default: 0};
  int unsigned link_corrupt_pct[NumSides] = '{default: 0};
  int unsigned link_repeat_pct[NumSides] = '{default: 0};
  int unsigned link_jitter[NumSides] = '{default: 0};
  bit link_cut[NumSides] = '{default: 1'b0};

  // channel frames withheld from one hub, cycles from..to inclusive
  int unsigned drop_from[NumSides][NumChan] = '{default: '{default: 0}};
  int unsigned drop_to[NumSides][NumChan] = '{default: '{default: 0}};

  // expected plant behaviour, set by the tests
  bit trip_allowed = 1'b0;
  bit split_allowed = 1'b0;
  bit hold_allowed = 1'b0;

  // Demand stops moving from this cycle on, 0 for never. Outputs that a lost primary's frames
  // leave held must not be energized by the demand meanwhile, or the readback check of the
  // standby trips it, so the tests hold the demand before a takeover.
  int unsigned demand_frozen = 0;

  // demand of every channel at a cycle; most outputs energized, a few bits move every cycle
  function automatic logic [31:0] demand_word(int unsigned cycle, int unsigned word);
    logic [31:0] mix;
    int unsigned step;
    step = (demand_frozen != 0 && cycle >= demand_frozen) ? demand_frozen : cycle;
    mix = 32'((step + 7) * 32'h9E37_79B1 ^ (word + 3) * 32'h85EB_CA77);
    mix = mix ^ (mix >> 13);
    return ~(mix & 32'h0101_0303);
  endfunction

  function automatic logic [NumOutputs-1:0] demand_image(int unsigned cycle);
    logic [NumOutputs-1:0] image;
    for (int w = 0; w < DemandWords; w++) image[32*w+:32] = demand_word(cycle, w);
    return image;
  endfunction

  function automatic logic [31:0] crc32c_next(logic [31:0] crc, logic [31:0] word);
    logic [31:0] next;
    next = crc ^ word;
    for (int b = 0; b < 32; b++) next = next[0] ? ((next >> 1) ^ 32'h82F6_3B78) : (next >> 1);
    return next;
  endfunction

  function automatic logic [31:0] core_crc();
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < PairCoreWords; i++) crc = crc32c_next(crc, core_words[i]);
    return ~crc;
  endfunction

  // takeover time of the specification, in clocks
  function automatic longint unsigned takeover_bound();
    return 64 * longint'(core_words[CorePairWdog]) + 3 * longint'(core_words[CorePeriod]) +
           core_words[CorePairSlew] + core_words[CoreWinClose] + link_latency + 1126;
  endfunction

  // claims: side A odd epochs, side B even ones, 0 counted as side B
  function automatic int unsigned next_claim(int unsigned side, int unsigned epoch);
    int unsigned next;
    next = epoch + 1;
    if (next % 2 != (side == SideA ? 1 : 0)) next++;
    return next;
  endfunction

  function automatic bit epoch_of_side(int unsigned side, int unsigned epoch);
    return (epoch % 2 == 1) == (side == SideA);
  endfunction

endpackage
