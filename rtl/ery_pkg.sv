package ery_pkg;

  // sizes
  localparam int unsigned NumChan = 4;
  localparam int unsigned ChanIdWidth = 2;
  localparam int unsigned WordWidth = 32;
  localparam int unsigned NumOutputs = 1024;
  localparam int unsigned NumInputs = 2048;
  localparam int unsigned NumAnalog = 256;
  localparam int unsigned GroupSize = 32;
  localparam int unsigned NumGroups = NumOutputs / GroupSize;
  localparam int unsigned GroupWidth = $clog2(NumGroups);
  localparam int unsigned AnalogWidth = 16;
  localparam int unsigned ProbationCycles = 16;

  // cycle frame payload layout, word addresses in the image bank
  localparam int unsigned DemandWords = NumOutputs / WordWidth;
  localparam int unsigned InputWords = NumInputs / WordWidth;
  localparam int unsigned AnalogWords = NumAnalog / 2;
  localparam int unsigned HashWords = 2;
  localparam int unsigned DemandBase = 0;
  localparam int unsigned InputBase = DemandBase + DemandWords;
  localparam int unsigned AnalogBase = InputBase + InputWords;
  localparam int unsigned HashBase = AnalogBase + AnalogWords;
  localparam int unsigned CyclePayloadWords = HashBase + HashWords;
  localparam int unsigned ImageAddrWidth = $clog2(CyclePayloadWords);
  localparam int unsigned HeaderWords = 3;
  localparam int unsigned CycleFrameWords = HeaderWords + CyclePayloadWords + 1;

  // agreed data: inputs then analog, four cycle slots
  localparam int unsigned AgreedWords = InputWords + AnalogWords;
  localparam int unsigned AgreedSlots = 4;
  localparam int unsigned AgreedAddrWidth = $clog2(AgreedWords * AgreedSlots);

  // sync frame payload: status, channel states, agreed data
  localparam int unsigned SyncPayloadWords = 2 + AgreedWords;

  // output frame payload: flags, pulse command, output image
  localparam int unsigned OutPayloadWords = 2 + DemandWords;

  // resync and loopback limits
  localparam int unsigned StateChunkMaxWords = 256;
  localparam int unsigned SnapshotMaxWords = 16384;
  localparam int unsigned SnapshotMaxChunks = SnapshotMaxWords / StateChunkMaxWords;
  localparam int unsigned LoopbackMaxWords = 64;

  // timing limits in clocks of clk_i
  localparam int unsigned ClkPerUs = 64;
  localparam int unsigned PeriodMin = 64_000;
  localparam int unsigned PeriodMax = 6_400_000;
  localparam int unsigned WindowMin = 1024;
  localparam int unsigned FirstTickDelay = 8192;
  localparam int unsigned TripLatencyMax = 64;
  localparam int unsigned OutputLatencyMax = 1024;

  // frame types, word 0 bits 31:24
  typedef enum logic [7:0] {
    FT_CYCLE     = 8'h01,
    FT_STATE     = 8'h02,
    FT_LOOPBACK  = 8'h03,
    FT_SYNC      = 8'h11,
    FT_SNAP_REQ  = 8'h12,
    FT_CREDIT    = 8'h13,
    FT_START     = 8'h14,
    FT_STATE_FWD = 8'h15,
    FT_COMMIT    = 8'h16,
    FT_ABORT     = 8'h17,
    FT_LOOP_PAT  = 8'h18,
    FT_OUTPUT    = 8'h21,
    FT_READBACK  = 8'h22
  } frame_type_e;

  typedef struct packed {
    frame_type_e ftype;
    logic [7:0]  id;
    logic [15:0] seq;
  } hdr_word0_t;

  typedef struct packed {
    logic        last_chunk;
    logic [6:0]  reserved;
    logic [7:0]  chunk_index;
    logic [15:0] length;
  } hdr_word2_t;

  // channel health
  typedef enum logic [2:0] {
    CH_INVALID   = 3'd0,
    CH_ACTIVE    = 3'd1,
    CH_SUSPECT   = 3'd2,
    CH_ISOLATED  = 3'd3,
    CH_RESYNC    = 3'd4,
    CH_PROBATION = 3'd5
  } chan_state_e;

  typedef enum logic [2:0] {
    MODE_NONE = 3'd0,
    MODE_1OO1 = 3'd1,
    MODE_1OO2 = 3'd2,
    MODE_2OO3 = 3'd3,
    MODE_2OO4 = 3'd4
  } sys_mode_e;

  // receiver verdict of one channel for one cycle
  typedef struct packed {
    logic frame_ok;
    logic done;
    logic crc;
    logic seq;
    logic cycle;
    logic length;
    logic id;
    logic ftype;
    logic window;
    logic late;
    logic missing;
    logic babble;
  } rx_status_t;

  localparam int unsigned RxStatusWidth = $bits(rx_status_t);

  // comparison results of one cycle, per channel bit
  typedef struct packed {
    logic [NumChan-1:0] compared;
    logic [NumChan-1:0] hash_attr;
    logic [NumChan-1:0] hash_major;
    logic               hash_split;
    logic [NumChan-1:0] demand_attr;
    logic [NumChan-1:0] demand_major;
    logic [NumChan-1:0] input_attr;
    logic [NumChan-1:0] analog_attr;
  } cmp_result_t;

  // software channel commands
  typedef enum logic [1:0] {
    CMD_NONE    = 2'd0,
    CMD_ISOLATE = 2'd1,
    CMD_RESYNC  = 2'd2,
    CMD_RESTART = 2'd3
  } chan_cmd_e;

  typedef struct packed {
    logic [NumChan-1:0] isolate;
    logic [NumChan-1:0] resync;
    logic               restart;
  } sw_cmd_t;

  // resync engine result at a decision, and the donor of a transfer still running
  typedef struct packed {
    logic                   committed;
    logic                   aborted;
    logic [ChanIdWidth-1:0] chan;
    logic                   running;
    logic [ChanIdWidth-1:0] donor;
  } resync_result_t;

  // health decision outcome
  typedef struct packed {
    chan_state_e [NumChan-1:0] state;
    logic [NumChan-1:0]        voting;
    sys_mode_e                 mode;
    logic                      startup;
    logic                      trip_no_voter;
    logic                      trip_degraded;
    logic                      trip_hash_split;
  } health_out_t;

  // trip causes, bit positions of TRIP_CAUSE
  typedef enum int unsigned {
    TC_NO_VOTER     = 0,
    TC_DEGRADED     = 1,
    TC_HASH_SPLIT   = 2,
    TC_WATCHDOG     = 3,
    TC_DUP          = 4,
    TC_ECC          = 5,
    TC_CFG_CRC      = 6,
    TC_SOFTWARE     = 7,
    TC_RESET        = 8,
    TC_PEER         = 9,
    TC_PAIR_PRIMARY = 10,
    TC_PAIR         = 11
  } trip_cause_e;

  localparam int unsigned NumTripCauses = 12;

  // vote pass inputs of one clock
  typedef struct packed {
    logic [GroupWidth-1:0]                 group;
    logic [NumChan-1:0][WordWidth-1:0]     demand;
    logic                                  last;
  } vote_word_t;

  // analog point table entry, two words
  typedef struct packed {
    logic                  enable;
    logic                  high_trip;
    logic                  group_en;
    logic [GroupWidth-1:0] group;
    logic [7:0]            filter;
    logic [15:0]           band;
    logic [15:0]           hysteresis;
    logic signed [15:0]    setpoint;
  } analog_entry_t;

  // diagnostics job table entry, two words
  typedef enum logic [3:0] {
    JOB_NONE     = 4'd0,
    JOB_PULSE    = 4'd1,
    JOB_SELFTEST = 4'd2,
    JOB_MARCH    = 4'd3,
    JOB_CFG_CRC  = 4'd4,
    JOB_LOOPBACK = 4'd5
  } job_type_e;

  typedef struct packed {
    logic [3:0]  weight;
    logic [11:0] budget;
    logic [15:0] interval;
    logic [15:0] param;
    logic [7:0]  target;
    logic [3:0]  reserved;
    job_type_e   jtype;
  } job_entry_t;

  localparam int unsigned NumJobs = 128;

  // The register file queues this many job table reads, and the scheduler keeps no more in
  // flight. It must be a power of two.
  localparam int unsigned JobReadsInFlight = 4;

  // sequence-of-events record
  typedef enum logic [5:0] {
    EV_NONE        = 6'd0,
    EV_SECOND      = 6'd1,
    EV_TRIP        = 6'd2,
    EV_TRIP_CLEAR  = 6'd3,
    EV_MODE        = 6'd4,
    EV_CHAN_STATE  = 6'd5,
    EV_CHAN_FAULT  = 6'd6,
    EV_OUT_CHANGE  = 6'd7,
    EV_RESYNC      = 6'd8,
    EV_DIAG_FAIL   = 6'd9,
    EV_PORT_REFUSE = 6'd10,
    EV_READBACK    = 6'd11,
    EV_CFG_COMMIT  = 6'd12,
    EV_ACK_REFUSE  = 6'd13,
    EV_PEER        = 6'd14,
    EV_PAIR        = 6'd15
  } event_type_e;

  typedef struct packed {
    event_type_e etype;
    logic [5:0]  aux;
    logic [19:0] usec;
    logic [31:0] data;
  } event_t;

  localparam int unsigned SoeDepth = 4096;

  // event offered by a unit to the recorder
  typedef struct packed {
    event_type_e etype;
    logic [5:0]  aux;
    logic [31:0] data;
  } event_req_t;

  // header of a command frame handed to a transmitter, held for the frame
  typedef struct packed {
    frame_type_e          ftype;
    logic [WordWidth-1:0] word1;
    hdr_word2_t           word2;
  } cmd_hdr_t;

  localparam int unsigned NumCmdPorts = 2;
  localparam int unsigned CmdPortResync = 0;
  localparam int unsigned CmdPortLoopback = 1;

  // resync result codes, counted per code
  typedef enum logic [3:0] {
    RS_COMMIT       = 4'd0,
    RS_DONOR        = 4'd1,
    RS_TIMEOUT      = 4'd2,
    RS_CHUNK_CRC    = 4'd3,
    RS_CHUNK_INDEX  = 4'd4,
    RS_CHUNK_CREDIT = 4'd5,
    RS_PAIR_HASH    = 4'd6,
    RS_MISMATCH     = 4'd7,
    RS_PAIR_LOST    = 4'd8,
    RS_ISOLATE      = 4'd9,
    RS_BUFFER_ECC   = 4'd10,
    RS_ROLE         = 4'd11
  } resync_code_e;

  localparam int unsigned NumResyncAborts = 11;

  // diagnostics results towards the proof-test tracker
  typedef enum logic [1:0] {
    JR_PASS    = 2'd0,
    JR_FAIL    = 2'd1,
    JR_OVERRUN = 2'd2,
    JR_NOT_RUN = 2'd3
  } job_result_e;

  localparam int unsigned JobIndexWidth = $clog2(NumJobs);

  typedef struct packed {
    logic                     valid;
    logic [JobIndexWidth-1:0] job;
    logic [ChanIdWidth-1:0]   chan;
    job_result_e              result;
  } job_report_t;

  // one job of the table sweep, as the tracker plans it
  typedef struct packed {
    logic                     valid;
    logic [JobIndexWidth-1:0] job;
    logic                     planned;
    logic [3:0]               weight;
    logic [15:0]              interval;
    logic [ChanIdWidth-1:0]   home;
  } job_plan_t;

  localparam int unsigned ProofEntries = NumJobs * NumChan;
  localparam int unsigned ProofRecordWords = 11;

  // RAM numbers of the march job
  typedef enum logic [3:0] {
    RAM_IMAGE0 = 4'd0,
    RAM_IMAGE1 = 4'd1,
    RAM_IMAGE2 = 4'd2,
    RAM_IMAGE3 = 4'd3,
    RAM_AGREED = 4'd4,
    RAM_XCHECK = 4'd5,
    RAM_ANALOG = 4'd6,
    RAM_ATAB   = 4'd7,
    RAM_JTAB   = 4'd8,
    RAM_PROOF  = 4'd9,
    RAM_SOE    = 4'd10,
    RAM_RESYNC = 4'd11
  } ram_id_e;

  // event sources in recording order at one clock
  typedef enum int unsigned {
    ES_SAFE   = 0,
    ES_HEALTH = 1,
    ES_OUT    = 2,
    ES_RESYNC = 3,
    ES_DIAG   = 4,
    ES_PORT   = 5,
    ES_PEER   = 6,
    ES_PAIR   = 7
  } event_source_e;

  localparam int unsigned NumEventSources = 8;
  localparam int unsigned SoeFifoDepth = 128;

  // register windows of the units, 64 words each from 0x400
  typedef enum int unsigned {
    WIN_RESYNC = 0,
    WIN_DIAG   = 1,
    WIN_SOE    = 2,
    WIN_PROOF  = 3,
    WIN_PORT   = 4,
    WIN_PEER   = 5,
    WIN_PAIR   = 6
  } window_e;

  localparam int unsigned NumWindows = 7;
  localparam int unsigned WindowIndexWidth = 6;
  localparam logic [15:0] WindowBase = 16'h0400;

  // held until ready; safety_ok allows writes of S registers
  typedef struct packed {
    logic                        valid;
    logic                        write;
    logic [WindowIndexWidth-1:0] index;
    logic [WordWidth-1:0]        wdata;
    logic [3:0]                  strb;
    logic                        safety_ok;
    logic                        port;
  } win_req_t;

  typedef struct packed {
    logic                 ready;
    logic [WordWidth-1:0] rdata;
    logic                 err;
  } win_rsp_t;

  localparam int unsigned WindowWaitMax = 8;

  // interrupt bits raised by the units
  localparam int unsigned IrqAckRefused = 7;
  localparam int unsigned IrqResync = 8;
  localparam int unsigned IrqOverrun = 9;
  localparam int unsigned IrqJobFail = 10;
  localparam int unsigned IrqOverdue = 11;
  localparam int unsigned IrqSoeFrozen = 12;
  localparam int unsigned IrqSoeLost = 13;
  localparam int unsigned IrqPeer = 14;
  localparam int unsigned NumIrq = 15;

  // safety peer link
  localparam int unsigned PeerTelegramWords = 6;
  localparam logic [7:0] PeerTelegramType = 8'h31;
  localparam logic [31:0] Crc32P4Poly = 32'hF4AC_FB13;
  localparam int unsigned PeerCrossWords = 2;
  localparam int unsigned PeerWdogWidth = 20;

  // Telegrams of the safety layer open with a header, a sequence number and an echo, and
  // close with the CRC. A link gives a type code and a length in words for each of its types,
  // one byte each from bits 7:0 up, in plain vectors because Icarus 13 takes no packed array
  // parameter.
  localparam int unsigned SafetyLeadWords = 3;
  localparam int unsigned SafetyMinWords = SafetyLeadWords + 1;
  localparam int unsigned SafetyTypeWidth = 2;

  localparam int unsigned PeerTypes = 1;
  localparam logic [8*PeerTypes-1:0] PeerTypeCodes = PeerTelegramType;
  localparam logic [8*PeerTypes-1:0] PeerTypeWords = 8'(PeerTelegramWords);

  typedef enum logic [1:0] {
    PEER_DISABLED = 2'd0,
    PEER_STARTUP  = 2'd1,
    PEER_OK       = 2'd2,
    PEER_FAILED   = 2'd3
  } peer_state_e;

  typedef enum logic [2:0] {
    PR_NONE     = 3'd0,
    PR_SHORT    = 3'd1,
    PR_LONG     = 3'd2,
    PR_CRC      = 3'd3,
    PR_TYPE     = 3'd4,
    PR_SEQUENCE = 3'd5,
    PR_WATCHDOG = 3'd6
  } peer_reason_e;

  typedef struct packed {
    logic                  action;
    logic                  enable;
    logic [GroupWidth-1:0] group;
  } peer_map_entry_t;

  // active peer link configuration, taken from the core bank
  typedef struct packed {
    logic [31:0]                               rx_id;
    logic [31:0]                               tx_id;
    logic [PeerWdogWidth-1:0]                  wdog;
    logic [PeerCrossWords-1:0][GroupWidth-1:0] tx_group;
    peer_map_entry_t [PeerCrossWords-1:0]      map;
    logic [7:0]                                startup_count;
    logic                                      auto_restart;
    logic                                      trip_on_loss;
    logic                                      enable;
  } peer_cfg_t;

  // hot-standby pairing
  typedef enum logic [1:0] {
    ROLE_ALONE   = 2'd0,
    ROLE_PRIMARY = 2'd1,
    ROLE_STANDBY = 2'd2
  } pair_role_e;

  localparam int unsigned PairEpochWidth = 16;
  localparam int unsigned PairWdogWidth = 20;
  localparam int unsigned PairTickWidth = 16;
  // a correction pulse can reach twice the largest slew
  localparam int unsigned PairAdjustWidth = PairTickWidth + 2;
  localparam int unsigned PairLimitWidth = 14;

  // pair link telegram types, indexed in the order of the code and length tables
  typedef enum logic [SafetyTypeWidth-1:0] {
    PT_DECISION = 2'd0,
    PT_TRIP     = 2'd1,
    PT_STATUS   = 2'd2,
    PT_RELEASE  = 2'd3
  } pair_type_e;

  localparam int unsigned PairTypes = 4;
  localparam int unsigned PairDecisionWords = 34;
  localparam int unsigned PairTripWords = 6;
  localparam int unsigned PairStatusWords = 11;
  localparam int unsigned PairReleaseWords = 6;
  localparam int unsigned PairTelegramWords = PairDecisionWords;
  localparam logic [8*PairTypes-1:0] PairTypeCodes = {8'h44, 8'h43, 8'h42, 8'h41};
  localparam logic [8*PairTypes-1:0] PairTypeWords = {
    8'(PairReleaseWords), 8'(PairStatusWords), 8'(PairTripWords), 8'(PairDecisionWords)
  };

  // active pairing configuration, taken from the core bank
  typedef struct packed {
    logic [PairLimitWidth-1:0] decide_limit;
    logic [PairTickWidth-1:0]  lock;
    logic [PairTickWidth-1:0]  slew;
    logic [PairTickWidth-1:0]  latency;
    logic [31:0]               id;
    logic [PairWdogWidth-1:0]  wdog;
    logic [7:0]                commit_wait;
    logic [7:0]                ready_count;
    logic [7:0]                startup_count;
    logic                      enable;
  } pair_cfg_t;

  // peer link state that a standby mirrors, decision telegram words 28 to 32
  typedef struct packed {
    logic [PeerCrossWords-1:0][31:0] held;
    logic [31:0]                     mark_seq;
    logic [31:0]                     next_seq;
    logic [PeerWdogWidth-1:0]        rt_count;
    logic                            marked;
    peer_state_e                     state;
  } peer_mirror_t;

  // configuration banks compared and swapped while paired: core, analog points, jobs
  localparam int unsigned NumCfgBanks = 3;

  // type code and length in words of type index kind of a safety link's tables
  function automatic logic [7:0] safety_type_byte(logic [8*4-1:0] table_bytes,
                                                  logic [SafetyTypeWidth-1:0] kind);
    logic [7:0] value;
    value = table_bytes[7:0];
    for (int t = 1; t < 4; t++) begin
      if (kind == SafetyTypeWidth'(t)) value = table_bytes[8*t+:8];
    end
    return value;
  endfunction

  // the index of the last word of a telegram of this type, from a table of word counts
  function automatic logic [7:0] safety_last_word(logic [8*4-1:0] word_table,
                                                  logic [SafetyTypeWidth-1:0] kind);
    return safety_type_byte(word_table, kind) - 8'd1;
  endfunction

  // secured diagnostic port
  localparam int unsigned IvWidth = 80;
  localparam int unsigned OtpKeyWidth = 80;
  localparam int unsigned TrivSetupRounds = 1152;
  localparam int unsigned TrivBitsPerClock = 8;
  localparam int unsigned TapIrWidth = 4;
  localparam int unsigned DiagDrWidth = 64;
  localparam logic [31:0] TapIdcode = 32'h1E5D_0001;

  typedef enum logic [TapIrWidth-1:0] {
    IR_IDCODE = 4'h1,
    IR_GETIV  = 4'h2,
    IR_DIAG   = 4'h8,
    IR_BYPASS = 4'hF
  } tap_instr_e;

  typedef enum logic [1:0] {
    DS_DONE    = 2'd0,
    DS_ERROR   = 2'd1,
    DS_PENDING = 2'd2,
    DS_INVALID = 2'd3
  } diag_status_e;

  // core configuration bank, word order of the register map
  typedef struct packed {
    logic [31:0] peer_rx_id;
    logic [31:0] peer_tx_id;
    logic [31:0] peer_wdog;
    logic [31:0] peer_map;
    logic [31:0] peer_ctrl;
    logic [31:0] resync_timeout;
    logic [31:0] ack_window;
    logic [31:0] wdog_max;
    logic [31:0] wdog_min;
    logic [31:0] degraded_cycles;
    logic [31:0] posttrip_records;
    logic [31:0] auto_resync;
    logic [31:0] group_1oo2;
    logic [31:0] xcheck_filter;
    logic [31:0] persist_limit;
    logic [31:0] win_close;
    logic [31:0] win_open;
    logic [31:0] period;
  } core_cfg_t;

  localparam int unsigned CoreCfgWords = $bits(core_cfg_t) / 32;

  // word order of core_cfg_t, last word first
  localparam core_cfg_t CoreCfgReset = {
    32'd0,  // peer_rx_id
    32'd0,  // peer_tx_id
    32'd300_000,  // peer_wdog
    32'd0,  // peer_map
    32'h0000_0300,  // peer_ctrl
    32'd16,  // resync_timeout
    32'd640_000,  // ack_window
    32'd112_000,  // wdog_max
    32'd16_000,  // wdog_min
    32'd1000,  // degraded_cycles
    32'd64,  // posttrip_records
    32'd0,  // auto_resync
    32'd0,  // group_1oo2
    32'd3,  // xcheck_filter
    32'd3,  // persist_limit
    32'd48_000,  // win_close
    32'd2_000,  // win_open
    32'd64_000  // period
  };

  // pairing words after the core words in the core bank, last word first
  localparam int unsigned CorePairWords = 7;
  localparam int unsigned CoreBankWords = CoreCfgWords + CorePairWords;
  // a flat vector, because Icarus Verilog takes no packed array parameter
  localparam logic [CorePairWords*32-1:0] CorePairReset = {
    32'd1_024,  // decide limit
    32'd256,  // lock
    32'd64,  // slew
    32'd0,  // latency
    32'd0,  // id
    32'd3_200,  // watchdog
    32'h1010_0300  // control
  };

  // peer link fields of the core bank
  function automatic peer_cfg_t peer_cfg(core_cfg_t core);
    peer_cfg_t cfg;
    logic [31:0] map_word;
    peer_map_entry_t [PeerCrossWords-1:0] map;
    logic [PeerCrossWords-1:0][GroupWidth-1:0] tx_group;

    // Icarus 13 rejects a variable index into a member of a packed struct, so the fields
    // are taken apart in plain vectors and assigned whole
    map_word = core.peer_map;
    for (int k = 0; k < PeerCrossWords; k++) begin
      map[k]      = peer_map_entry_t'(map_word[8*k+:$bits(peer_map_entry_t)]);
      tx_group[k] = map_word[16+8*k+:GroupWidth];
    end

    cfg.enable        = core.peer_ctrl[0];
    cfg.trip_on_loss  = core.peer_ctrl[1];
    cfg.auto_restart  = core.peer_ctrl[2];
    cfg.startup_count = core.peer_ctrl[15:8];
    cfg.map           = map;
    cfg.tx_group      = tx_group;
    cfg.wdog  = core.peer_wdog[PeerWdogWidth-1:0];
    cfg.tx_id = core.peer_tx_id;
    cfg.rx_id = core.peer_rx_id;
    return cfg;
  endfunction

  // evaluation passes of the sweep
  typedef enum logic [1:0] {
    PASS_COMPARE = 2'd0,
    PASS_AGREED  = 2'd1,
    PASS_VOTE    = 2'd2
  } pass_e;

  // one word address of the four banks, as the sweep hands it on
  typedef struct packed {
    pass_e                             pass;
    logic [ImageAddrWidth-1:0]         addr;
    logic [NumChan-1:0][WordWidth-1:0] data;
    logic [NumChan-1:0]                uncorr;
    logic                              last;
  } sweep_word_t;

  // agreed data word written to the agreed store
  typedef struct packed {
    logic [AgreedAddrWidth-3:0] index;
    logic [WordWidth-1:0]       data;
  } agreed_word_t;

  // one voted group of 32 outputs, 1 means energize
  typedef struct packed {
    logic [WordWidth-1:0]  local_energize;
    logic [GroupWidth-1:0] group;
    logic [WordWidth-1:0]  energize;
    logic                  last;
  } vote_out_t;

  // pulse-test command riding in the output frame
  typedef struct packed {
    logic                  valid;
    logic [GroupWidth-1:0] group;
    logic [WordWidth-1:0]  mask;
  } pulse_cmd_t;

  typedef struct packed {
    logic                  valid;
    logic                  pass;
    logic [GroupWidth-1:0] group;
    logic [WordWidth-1:0]  fail_mask;
  } pulse_result_t;

  localparam int unsigned HealthEvents = 2 * NumChan + 1;

  // health manager decision state, also loaded through the test port
  typedef struct packed {
    chan_state_e [NumChan-1:0]   state;
    logic [NumChan-1:0][7:0]     persist;
    logic [NumChan-1:0][4:0]     probation;
    logic [31:0]                 degraded_remaining;
    logic [HealthEvents-1:0]     pending;
    logic [7:0]                  drops;
  } health_state_t;

  // static inputs of the health manager
  typedef struct packed {
    logic [7:0]         persist_limit;
    logic [31:0]        degraded_cycles;
    logic [NumChan-1:0] auto_resync;
  } health_cfg_t;

  // outcome of a health decision, the live state it replaces
  typedef struct packed {
    health_out_t               health;
    logic [NumChan-1:0][4:0]   probation;
    logic [NumChan-1:0][7:0]   persist;
    logic [31:0]               remaining;
  } health_result_t;

  typedef struct packed {
    logic [HealthEvents-1:0] pending;
    logic                    valid;
    event_req_t              record;
    logic [7:0]              drops;
  } health_events_t;

  // next state of the live registers with the decoded controls that load them
  typedef struct packed {
    health_result_t result;
    health_events_t events;
    logic           exchange;
    logic           commit;
  } health_next_t;

  // Health manager inputs of one decision. The load leads, so that the self-test table's
  // patterns, written for the narrower word, still mean the same with it zero.
  typedef struct packed {
    logic                              load;
    health_result_t                    load_result;
    logic                              decide;
    logic [NumChan-1:0][RxStatusWidth-1:0] rx_status;
    cmp_result_t                       cmp;
    resync_result_t                    resync;
    sw_cmd_t                           cmd;
    logic                              tripped;
  } health_in_t;

  // Voter inputs of one clock. The peer trip word leads, so that the self-test table's
  // patterns, written for the narrower word, still mean the same with it zero.
  typedef struct packed {
    logic [WordWidth-1:0] peer_trip;
    logic                 valid;
    vote_word_t           word;
    logic [NumChan-1:0]   voting;
    sys_mode_e            mode;
    logic                 group_1oo2;
    logic                 group_trip;
  } vote_in_t;

  // status gathered for the register file
  typedef struct packed {
    logic [31:0]                   cycle;
    logic [31:0]                   eval_cycle;
    health_out_t                   health;
    logic [NumChan-1:0][4:0]       probation_count;
    logic [NumChan-1:0][7:0]       persist_count;
    logic [31:0]                   degraded_remaining;
    logic                          tripped;
    logic                          maintenance;
    logic [NumTripCauses-1:0]      trip_latched;
    logic [NumTripCauses-1:0]      trip_present;
    logic                          trip_frame_accepted;
    logic [3:0]                    ack_status;
    logic [NumChan-1:0][RxStatusWidth-1:0] rx_status;
    cmp_result_t                   cmp;
    logic [15:0]                   xcheck_alarms;
    logic [15:0]                   analog_alarms;
    logic [15:0]                   eval_latency;
    logic [15:0]                   eval_latency_max;
    logic [15:0]                   ecc_corrected;
    logic [15:0]                   ecc_uncorrectable;
    logic [NumGroups-1:0]          readback_alarm;
    logic [15:0]                   readback_faults;
    pulse_result_t                 pulse_result;
    logic [31:0]                   output_frames;
  } status_t;

  // channel sets
  localparam int unsigned ChanCountWidth = $clog2(NumChan + 1);

  function automatic logic [ChanCountWidth-1:0] count_chan(logic [NumChan-1:0] mask);
    logic [ChanCountWidth-1:0] count;
    count = '0;
    for (int c = 0; c < NumChan; c++) begin
      count = count + ChanCountWidth'(mask[c]);
    end
    return count;
  endfunction

  // index of the lowest set bit, 0 for an empty mask
  function automatic logic [GroupWidth-1:0] lowest_set(logic [NumGroups-1:0] mask);
    logic [GroupWidth-1:0] index;
    index = '0;
    for (int i = NumGroups - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = GroupWidth'(i);
      end
    end
    return index;
  endfunction

endpackage
