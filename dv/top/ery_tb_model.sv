module ery_tb_model
  import ery_pkg::*;
  import ery_tb_pkg::*;
(
  input logic                              clk_i,
  input logic                              rst_ni,

  // channel links, as seen at the hub
  input logic [NumChan-1:0]                ch_rx_tvalid_i,
  input logic [NumChan-1:0]                ch_rx_tready_i,
  input logic [NumChan-1:0][WordWidth-1:0] ch_rx_tdata_i,
  input logic [NumChan-1:0]                ch_rx_tlast_i,
  input logic [NumChan-1:0]                ch_tx_tvalid_i,
  input logic [NumChan-1:0]                ch_tx_tready_i,
  input logic [NumChan-1:0][WordWidth-1:0] ch_tx_tdata_i,
  input logic [NumChan-1:0]                ch_tx_tlast_i,

  // output module link and enables
  input logic                              om_tx_tvalid_i,
  input logic                              om_tx_tready_i,
  input logic [WordWidth-1:0]              om_tx_tdata_i,
  input logic                              om_tx_tlast_i,
  input logic                              om_rx_tvalid_i,
  input logic                              om_rx_tready_i,
  input logic [WordWidth-1:0]              om_rx_tdata_i,
  input logic                              om_rx_tlast_i,
  input logic                              out_enable_i,
  input logic                              out_enable_n_i,

  input logic                              pair_side_i
);

  localparam int unsigned FilterMax = 15;
  localparam int unsigned FrameCheckSlack = 6000;
  localparam int unsigned CmdPendingMax = 64;
  localparam int unsigned FaultDepth = 64;
  localparam int unsigned RxMaxWords = 1024;
  localparam int unsigned CycleRing = 64;
  localparam int unsigned OmQueueDepth = 16;
  localparam int unsigned ResyncResultsMax = 1024;
  localparam int unsigned ChunkIndexMax = 256;
  localparam int unsigned RoleHistoryDepth = 32;
  localparam int unsigned ReadbackWords = HeaderWords + OutPayloadWords + 1;

  // A frame starts with its vote pass. A standby that votes alone starts the pass at
  // PAIR_DECIDE_LIMIT, and its frame may follow by this many clocks of pipeline.
  localparam int unsigned StandbyFrameSlack = 16;

  // the boundary of a cycle lies after its vote pass, at most this far past the evaluation start
  localparam int unsigned BoundaryLatest = OutputLatencyMax + 64;

  // configuration
  logic [31:0] core_active[CoreBankWords];
  logic [31:0] core_shadow[CoreBankWords];
  logic [31:0] analog_active[2*NumAnalog];
  logic [31:0] analog_shadow[2*NumAnalog];
  logic [31:0] job_active[2*NumJobs];
  logic [31:0] job_shadow[2*NumJobs];
  logic [31:0] core_crc_reg;
  logic [31:0] analog_crc_reg;
  logic [31:0] job_crc_reg;
  int unsigned job_commits;
  int unsigned job_commit_cycle;

  // pulse tests carried by per-cycle output frames
  int unsigned pulse_frames;
  logic [31:0] pulse_last_flags;
  logic [31:0] pulse_last_mask;
  bit commit_waiting[3];
  longint unsigned commit_request[3];
  int unsigned commit_state[3];
  int unsigned commit_result[3];

  // health
  chan_state_e state[NumChan];
  int unsigned probation[NumChan];
  int unsigned persist[NumChan];
  sys_mode_e mode;
  int unsigned degraded_remaining;
  bit hash_split_present;
  logic [NumTripCauses-1:0] trip_latched;
  longint unsigned last_cause_time;
  bit trip_frame_accepted;
  logic [NumChan-1:0] cmd_isolate;
  logic [NumChan-1:0] cmd_resync;
  bit cmd_restart;

  // CHAN_CMD writes with their clock; one written after evaluation has started waits for the
  // next decision
  typedef struct packed {
    logic [NumChan-1:0] mask;
    chan_cmd_e          cmd;
    longint unsigned    when;
  } chan_cmd_rec_t;

  chan_cmd_rec_t cmd_pending[CmdPendingMax];
  int unsigned cmd_pending_count;
  bit restart_refused;

  // acknowledge
  bit ack_armed;
  longint unsigned ack_arm_time;
  logic [3:0] ack_status;
  bit release_pending;
  longint unsigned tripped_since;
  longint unsigned released_at;

  // comparison filters
  logic [3:0] xcheck_count[NumInputs];
  logic [3:0] deviation_count[NumAnalog][NumChan];
  bit analog_trip[NumAnalog];

  // agreed data store, slot = cycle mod 4
  logic [31:0] agreed_slot[AgreedSlots][AgreedWords];
  bit agreed_valid[AgreedSlots];
  int unsigned agreed_cycle[AgreedSlots];

  // receiver model
  typedef struct packed {
    longint unsigned stamp;
    logic [11:0]     bits;
  } fault_t;

  // receiver faults of each channel in time order, a ring per channel
  fault_t faults[NumChan][FaultDepth];
  int unsigned fault_head[NumChan];
  int unsigned fault_tail[NumChan];
  logic [31:0] rx_words[NumChan][RxMaxWords];
  int unsigned rx_size[NumChan];
  longint unsigned rx_first[NumChan];
  bit rx_discard[NumChan];
  bit rx_seq_known[NumChan];
  logic [15:0] rx_seq_next[NumChan];
  int unsigned win_cycle[NumChan];
  bit win_ended[NumChan];
  bit win_ok[NumChan];
  bit win_crc_bad[NumChan];
  longint unsigned win_end[NumChan];
  logic [31:0] win_payload[NumChan][CyclePayloadWords];

  // results of the latest evaluation
  int unsigned eval_cycle;
  longint unsigned eval_start;
  bit eval_start_exact;
  logic [11:0] exp_rx[NumChan];
  logic [11:0] exp_rx_mask[NumChan];
  logic [31:0] exp_cmp;
  logic [NumChan-1:0] exp_voting;
  logic [NumChan-1:0] exp_compare;
  logic [NumOutputs-1:0] exp_image;
  bit exp_startup;

  // Per-cycle expectations for the output frames, for the latest cycles. Every slot keeps the
  // cycle it holds, and each flag set below has a tag of its own.
  logic [NumOutputs-1:0] cycle_image[CycleRing];
  bit cycle_trip[CycleRing];
  longint unsigned cycle_eval_start[CycleRing];
  bit cycle_exact[CycleRing];
  sys_mode_e cycle_mode[CycleRing];
  logic [31:0] cycle_group1oo2[CycleRing];
  logic [31:0] cycle_groups_tripped[CycleRing];
  int unsigned cycle_tag[CycleRing];
  bit cycle_known[CycleRing];
  int unsigned frame_seen_tag[CycleRing];
  bit frame_seen_valid[CycleRing];
  int unsigned frame_checked_tag[CycleRing];
  bit frame_checked_valid[CycleRing];
  int unsigned cycles_checked;
  int unsigned last_checked_cycle;

  // output image against the vote of the fault-free demand
  int unsigned independent_tag[CycleRing];
  bit independent_valid[CycleRing];
  logic [NumOutputs-1:0] clean_vote_result;
  int unsigned independent_cycles;
  int unsigned independent_outputs;
  int unsigned independent_mismatches;
  int unsigned single_channel_exceptions;
  int unsigned plant_trip_exceptions;
  int unsigned peer_exceptions;

  // sync expectations taken at each tick
  logic [31:0] sync_word0[CycleRing];
  logic [31:0] sync_word1[CycleRing];
  logic [31:0] sync_open0[CycleRing];
  logic [31:0] sync_word2[CycleRing];
  int unsigned sync_tag[CycleRing];
  bit sync_valid[CycleRing];
  int unsigned next_tick;
  int unsigned next_eval;
  logic [31:0] sync_frame[NumChan][RxMaxWords];
  int unsigned sync_size[NumChan];
  longint unsigned sync_first[NumChan];
  int unsigned syncs_checked;

  // output link monitor; whole frames wait in a ring for their evaluation
  logic [31:0] om_frame[RxMaxWords];
  int unsigned om_size;
  longint unsigned om_first_valid;
  bit om_valid_seen;
  bit om_cut_seen;
  logic [31:0] om_queue[OmQueueDepth][OutFrameWords];
  longint unsigned om_queue_first[OmQueueDepth];
  longint unsigned om_queue_last[OmQueueDepth];
  int unsigned om_head;
  int unsigned om_tail;
  logic [31:0] check_frame[OutFrameWords];

  // watchdog and enables
  bit en_low_seen;
  longint unsigned en_low_time;
  longint unsigned last_trip_frame_end;
  bit wd_started;
  longint unsigned wd_last;
  bit wd_fired;
  int unsigned en_expect;
  longint unsigned en_from;
  longint unsigned en_high_last;
  int unsigned enable_errors;

  // measurements
  bit measure_trip;
  longint unsigned measure_trip_start;
  int unsigned trip_to_disable;
  int unsigned trip_to_frame;
  bit trip_disable_seen;
  bit trip_frame_seen;
  int unsigned latency_max;
  int unsigned latency_count;
  int unsigned latency_worst_cycle;
  int unsigned campaign_isolations;
  int unsigned check_errors;
  int unsigned seen_epoch;

  // pairing of a hub without a partner
  pair_role_e pair_role;
  logic [15:0] pair_epoch;
  bit pair_side;
  bit wdog_armed;
  longint unsigned wdog_earliest;
  longint unsigned wdog_latest;
  longint unsigned claim_clock;
  longint unsigned settled_at;
  int unsigned settle_cycle;
  bit isolate_resync;
  int unsigned takeovers_unready;
  int unsigned handover_refusals;
  bit handover_refused;
  int unsigned standby_waits[3];
  int unsigned standby_alone_cycles;

  // Role and epoch from each change on, for frames other than the per-cycle ones. A change
  // whose clock is known only to a range may show anywhere from its start to its end.
  longint unsigned role_from[RoleHistoryDepth];
  longint unsigned role_sure[RoleHistoryDepth];
  pair_role_e role_value[RoleHistoryDepth];
  logic [15:0] role_epoch[RoleHistoryDepth];
  int unsigned role_changes;

  // per-cycle role, epoch and vote pass start of a cycle voted alone
  pair_role_e cycle_role[CycleRing];
  logic [15:0] cycle_epoch[CycleRing];
  bit cycle_alone[CycleRing];
  longint unsigned cycle_vote_start[CycleRing];

  // readback link monitor
  logic [31:0] rb_words[ReadbackWords];
  int unsigned rb_size;
  int unsigned last_whole_cycle;

  // readback compare basis, the last frame sent whole with each trip flag
  logic [NumOutputs-1:0] rb_basis_image[2];
  int unsigned rb_basis_cycle[2];
  bit rb_basis_valid[2];
  logic [31:0] rb_alarm;
  int unsigned rb_faults;
  int unsigned rb_compares;

  // resync engine, driven by the link traffic and the decisions
  typedef enum int {
    ENG_IDLE,
    ENG_RUN,
    ENG_HOLD,
    ENG_CLOSE
  } engine_e;

  engine_e engine;
  localparam int unsigned ResyncQueueDepth = 16;

  // channels waiting for a resync, in the order they entered RESYNC
  int unsigned resync_queue[ResyncQueueDepth];
  int unsigned resync_head;
  int unsigned resync_tail;
  int unsigned resync_chan;
  int unsigned resync_donor;
  int unsigned resync_cycle;
  int unsigned resync_code;
  bit resync_failed;
  bit pair_known;
  bit pair_ok;
  logic [63:0] pair_hash;
  int unsigned chunk_next;
  int unsigned credits_out;
  bit last_chunk_in;
  bit all_forwarded;
  int unsigned chunks_forwarded;
  // the snapshot as the donor sent it, with the first word and length of each chunk
  logic [31:0] snapshot_words[SnapshotMaxWords];
  int unsigned snapshot_size;
  int unsigned chunk_first[ChunkIndexMax];
  int unsigned chunk_length[ChunkIndexMax];
  int unsigned chunk_count;
  longint unsigned forwarded_at;
  longint unsigned last_chunk_at;
  bit marker_commit;
  bit marker_early;
  bit marker_early_commit;
  longint unsigned hold_at;
  logic [NumChan-1:0] last_major;
  bit last_found;
  int unsigned resync_started;
  int unsigned resync_committed;
  int unsigned resync_aborts[ResyncAbortCodes+1];
  int unsigned resync_latest;
  bit resync_any;
  resync_result_rec_t resync_results[ResyncResultsMax];
  int unsigned resync_result_count;

  // an uncorrectable word placed in the chunk buffer by the testbench
  bit buffer_ecc_armed;
  longint unsigned buffer_ecc_at;
  int unsigned buffer_ecc_chunks;

  function automatic void reset_resync();
    engine = ENG_IDLE;
    resync_head = 0;
    resync_tail = 0;
    resync_started = 0;
    resync_committed = 0;
    foreach (resync_aborts[i]) resync_aborts[i] = 0;
    resync_latest = 0;
    resync_any = 1'b0;
    resync_result_count = 0;
    last_major = '0;
    last_found = 1'b0;
    chunks_forwarded = 0;
    resync_chan = 0;
    resync_donor = 0;
    resync_cycle = 0;
    buffer_ecc_armed = 1'b0;
    buffer_ecc_chunks = 0;
  endfunction

  function automatic void arm_buffer_ecc(longint unsigned when);
    buffer_ecc_armed = 1'b1;
    buffer_ecc_at = when;
  endfunction

  function automatic void resync_fail(int unsigned code);
    if (!resync_failed || code < resync_code) resync_code = code;
    resync_failed = 1'b1;
  endfunction

  function automatic logic [63:0] snapshot_crc64();
    logic [63:0] crc;
    crc = '1;
    for (int i = 0; i < snapshot_size; i++) crc = crc64_next(crc, snapshot_words[i]);
    return ~crc;
  endfunction

  function automatic bit is_voting(chan_state_e value);
    return value == CH_ACTIVE || value == CH_SUSPECT;
  endfunction

  // transfer complete or failed: the result waits for a decision
  function automatic void resync_update();
    if (engine != ENG_RUN) return;
    if (resync_failed) begin
      engine = ENG_HOLD;
      hold_at = clk_count;
    end else if (all_forwarded && pair_known && pair_ok) begin
      if (snapshot_crc64() != pair_hash) resync_fail(RS_MISMATCH);
      else resync_code = RS_COMMIT;
      engine = ENG_HOLD;
      hold_at = clk_count;
    end
  endfunction

  function automatic void resync_start(int unsigned cycle);
    logic [NumChan-1:0] voting;
    logic [NumChan-1:0] group;
    for (int c = 0; c < NumChan; c++) voting[c] = is_voting(state[c]);
    while (resync_head != resync_tail && state[resync_queue[resync_head%ResyncQueueDepth]] != CH_RESYNC) begin
      resync_head++;
    end
    if (engine != ENG_IDLE || resync_head == resync_tail || popcount(voting) < 2) return;
    group = (last_found && (last_major & voting) != 0) ? (last_major & voting) : voting;
    for (int c = NumChan - 1; c >= 0; c--) if (group[c]) resync_donor = c;
    resync_chan = resync_queue[resync_head%ResyncQueueDepth];
    resync_head++;
    resync_cycle = cycle;
    engine = ENG_RUN;
    resync_failed = 1'b0;
    resync_code = RS_COMMIT;
    marker_early = 1'b0;
    pair_known = 1'b0;
    pair_ok = 1'b0;
    chunk_next = 0;
    credits_out = 0;
    last_chunk_in = 1'b0;
    all_forwarded = 1'b0;
    chunks_forwarded = 0;
    chunk_count = 0;
    snapshot_size = 0;
    resync_started++;
  endfunction

  // A last beat on the tick clock still counts as transferring, so the timeout is checked before
  // the links of that clock and the start after them.
  function automatic void resync_timeout(int unsigned cycle);
    if (engine == ENG_RUN && cycle == resync_cycle + cfg(CoreResyncTimeout)) begin
      resync_fail(RS_TIMEOUT);
      resync_update();
    end
  endfunction

  // a frame of the donor's link as the engine sees it
  function automatic void resync_chunk(int unsigned chan, bit good);
    int unsigned length;
    bit open_result;
    open_result = engine == ENG_RUN || (engine == ENG_HOLD && !resync_failed);
    if (chan != resync_donor || !open_result) return;
    if (!good) begin
      resync_fail(RS_CHUNK_CRC);
      engine = ENG_HOLD;
      hold_at = clk_count;
      return;
    end
    if (rx_words[chan][1] != resync_cycle) return;
    if (rx_words[chan][2][23:16] != chunk_next || last_chunk_in) resync_fail(RS_CHUNK_INDEX);
    else if (credits_out == 0) resync_fail(RS_CHUNK_CREDIT);
    if (resync_failed) begin
      engine = ENG_HOLD;
      hold_at = clk_count;
      return;
    end
    length = rx_words[chan][2][15:0];
    if (chunk_count < ChunkIndexMax) begin
      chunk_first[chunk_count] = snapshot_size;
      chunk_length[chunk_count] = length;
      chunk_count++;
    end
    for (int i = 0; i < length; i++) begin
      if (snapshot_size < SnapshotMaxWords) begin
        snapshot_words[snapshot_size] = rx_words[chan][HeaderWords+i];
        snapshot_size++;
      end
    end
    credits_out--;
    chunk_next++;
    last_chunk_in = rx_words[chan][2][31];
    if (last_chunk_in) last_chunk_at = clk_count;
  endfunction

  // a whole frame that left the hub on a channel link
  // A forwarded chunk with its CRC word inverted carries a buffer word that read uncorrectable.
  // The read lies between the injection and the last beat, so the trip is timed from the
  // injection with the slack of an inexact cause.
  function automatic void buffer_ecc_chunk(int unsigned chan, logic [31:0] crc,
                                           int unsigned index);
    int unsigned size;
    size = sync_size[chan];
    if (!buffer_ecc_armed || sync_frame[chan][size-1] != ~crc) begin
      model_error($sformatf("chunk %0d forwarded with CRC word %08h, expected %08h", index,
                            sync_frame[chan][size-1], crc));
      return;
    end
    if (sync_frame[chan][2][15:0] != chunk_length[index] ||
        size != chunk_length[index] + HeaderWords + 1) begin
      model_error($sformatf("chunk %0d with a buffer error forwarded as %0d words, length %0d",
                            index, size, sync_frame[chan][2][15:0]));
    end
    buffer_ecc_armed = 1'b0;
    buffer_ecc_chunks++;
    chunks_forwarded++;
    latch_cause(TC_ECC, buffer_ecc_at, 1'b0);
    if (engine == ENG_RUN || (engine == ENG_HOLD && !resync_failed)) begin
      resync_fail(RsBufferEcc);
      engine = ENG_HOLD;
      hold_at = buffer_ecc_at;
    end
  endfunction

  // word of a buffered chunk, 0 past its end
  function automatic logic [31:0] chunk_word(int unsigned index, int unsigned offset);
    if (offset >= chunk_length[index] || chunk_first[index] + offset >= snapshot_size) return '0;
    return snapshot_words[chunk_first[index]+offset];
  endfunction

  function automatic logic [31:0] sync_frame_crc(int unsigned chan, int unsigned count);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < count; i++) crc = crc32c_next(crc, sync_frame[chan][i]);
    return ~crc;
  endfunction

  function automatic void hub_frame_done(int unsigned chan);
    frame_type_e ftype;
    int unsigned index;
    int unsigned size;
    logic [31:0] crc;
    ftype = frame_type_e'(sync_frame[chan][0][31:24]);
    index = sync_frame[chan][2][23:16];
    size = sync_size[chan];
    if (!role_fits(sync_first[chan], sync_frame[chan][2][26:24], 1'b0, '0, 1'b0)) begin
      model_error($sformatf("%s to channel %0d started at %0d with role bits %0d", ftype.name(),
                            chan, sync_first[chan], sync_frame[chan][2][26:24]));
    end
    case (ftype)
      FT_SNAP_REQ: begin
        if (engine == ENG_IDLE || chan != resync_donor || sync_frame[chan][HeaderWords] != resync_cycle) begin
          model_error($sformatf("SNAP_REQ for cycle %0d to channel %0d, model engine %s donor %0d cycle %0d",
                                sync_frame[chan][HeaderWords], chan, engine.name(), resync_donor, resync_cycle));
        end
      end
      FT_START: begin
        if (engine == ENG_IDLE || chan != resync_chan || sync_frame[chan][HeaderWords] != resync_cycle ||
            sync_frame[chan][HeaderWords+1] != resync_donor) begin
          model_error($sformatf("FT_START cycle %0d donor %0d to channel %0d, model rejoiner %0d donor %0d cycle %0d",
                                sync_frame[chan][HeaderWords], sync_frame[chan][HeaderWords+1], chan, resync_chan,
                                resync_donor, resync_cycle));
        end
      end
      FT_CREDIT: if (chan == resync_donor && (engine == ENG_RUN || engine == ENG_HOLD)) credits_out++;
      FT_STATE_FWD: begin
        crc = sync_frame_crc(chan, size - 1);
        if (chan != resync_chan || index != chunks_forwarded || index >= chunk_count) begin
          model_error($sformatf("chunk %0d forwarded to channel %0d, %0d buffered", index, chan,
                                chunk_count));
        end else if (sync_frame[chan][size-1] != crc) begin
          buffer_ecc_chunk(chan, crc, index);
        end else begin
          for (int i = 0; i < sync_frame[chan][2][15:0]; i++) begin
            if (sync_frame[chan][HeaderWords+i] != chunk_word(index, i)) begin
              model_error($sformatf("forwarded chunk %0d word %0d differs from the donor's", index, i));
              break;
            end
          end
          chunks_forwarded++;
          if (sync_frame[chan][2][31]) begin
            all_forwarded = 1'b1;
            forwarded_at = clk_count;
            resync_update();
          end
        end
      end
      FT_COMMIT, FT_ABORT: begin
        // the hub may decide before the model's evaluation time, so an early marker waits for it
        if ((engine == ENG_RUN || engine == ENG_HOLD) && chan == resync_chan && !marker_early) begin
          marker_early = 1'b1;
          marker_early_commit = ftype == FT_COMMIT;
          return;
        end
        if (engine != ENG_CLOSE || chan != resync_chan || (ftype == FT_COMMIT) != marker_commit) begin
          model_error($sformatf("%s to channel %0d, model engine %s rejoiner %0d commit %0b",
                                ftype.name(), chan, engine.name(), resync_chan, marker_commit));
        end
        engine = ENG_IDLE;
      end
      default: ;
    endcase
  endfunction

  // channel states after the decision being made
  chan_state_e next_state[NumChan];

  // the decision takes a waiting result or ends a running transfer
  function automatic void resync_decide(int unsigned cycle, logic [NumChan-1:0] voting_before,
                                        logic [NumChan-1:0] voting_after, bit found,
                                        logic [NumChan-1:0] major, logic [63:0] major_hash,
                                        bit restart, logic [NumChan-1:0] isolate);
    bit take;
    bit ended;
    resync_result_rec_t result;
    ended = 1'b0;
    if (!(engine == ENG_RUN || engine == ENG_HOLD)) return;

    // The decision samples the engine once the compare pass has read its 226 addresses, so a
    // result held before that is taken here, even when it came after the verdicts.
    take = engine == ENG_HOLD && hold_at < eval_start + CyclePayloadWords;
    if (voting_before[resync_donor] && !voting_after[resync_donor]) begin
      resync_fail(RS_DONOR);
      ended = 1'b1;
    end
    if (popcount(voting_after) < 2) begin
      resync_fail(RS_PAIR_LOST);
      ended = 1'b1;
    end
    if (isolate[resync_chan] || isolate[resync_donor] || restart) begin
      resync_fail(RS_ISOLATE);
      ended = 1'b1;
    end
    if (engine == ENG_RUN && cycle == resync_cycle) begin
      pair_known = 1'b1;
      pair_ok = found && major[resync_donor] && popcount(major & voting_before) >= 2;
      pair_hash = major_hash;
      if (!pair_ok) begin
        resync_fail(RS_PAIR_HASH);
        ended = 1'b1;
      end
    end
    if (ended) take = 1'b1;
    if (!take) begin
      resync_update();
      return;
    end
    result.decision = cycle;
    result.chan = resync_chan;
    result.donor = resync_donor;
    result.cycle = resync_cycle;
    result.code = resync_code;
    if (resync_result_count < ResyncResultsMax) resync_results[resync_result_count] = result;
    else model_error($sformatf("more than %0d resync results", ResyncResultsMax));
    resync_result_count++;
    resync_latest = resync_code;
    resync_any = 1'b1;
    if (resync_code == RS_COMMIT) begin
      resync_committed++;
      marker_commit = 1'b1;
      if (!restart && !isolate[resync_chan]) begin
        next_state[resync_chan] = CH_PROBATION;
        probation[resync_chan] = 0;
      end
      rx_seq_known[resync_chan] = 1'b0;
    end else begin
      resync_aborts[resync_code]++;
      marker_commit = 1'b0;
      if (!restart) next_state[resync_chan] = CH_ISOLATED;
    end
    engine = ENG_CLOSE;
    if (marker_early) begin
      if (marker_early_commit != marker_commit) begin
        model_error($sformatf("%s to channel %0d, model result code %0d",
                              marker_early_commit ? "FT_COMMIT" : "FT_ABORT", resync_chan,
                              resync_code));
      end
      marker_early = 1'b0;
      engine = ENG_IDLE;
    end
  endfunction

  function automatic bit marker_pending();
    return engine == ENG_CLOSE;
  endfunction

  function automatic bit engine_idle();
    return engine == ENG_IDLE;
  endfunction

  // the engine state as RESYNC_STATUS shows it
  function automatic logic [31:0] resync_status_word();
    logic [31:0] word = '0;
    word[1:0] = (engine == ENG_RUN) ? 2'd1 : (engine == ENG_HOLD) ? 2'd2 :
                (engine == ENG_CLOSE) ? 2'd3 : 2'd0;
    word[3:2] = 2'(resync_chan);
    word[5:4] = 2'(resync_donor);
    for (int i = resync_head; i != resync_tail; i++) word[8+resync_queue[i%ResyncQueueDepth]] = 1'b1;
    word[15:12] = 4'(resync_latest);
    word[16] = resync_any;
    word[31:24] = 8'(chunks_forwarded);
    return word;
  endfunction

  function automatic void model_error(string text);
    check_errors++;
    tb_fail({"model: ", text});
  endfunction

  function automatic logic [31:0] cfg(int unsigned index);
    return core_active[index];
  endfunction

  function automatic void reset_model();
    foreach (core_active[i]) core_active[i] = core_reset_word(i);
    foreach (core_shadow[i]) core_shadow[i] = core_reset_word(i);
    foreach (analog_active[i]) analog_active[i] = '0;
    foreach (analog_shadow[i]) analog_shadow[i] = '0;
    foreach (job_active[i]) job_active[i] = '0;
    foreach (job_shadow[i]) job_shadow[i] = '0;
    core_crc_reg = '0;
    analog_crc_reg = '0;
    job_crc_reg = '0;
    for (int b = 0; b < 3; b++) begin
      commit_waiting[b] = 1'b0;
      commit_state[b] = 0;
      commit_result[b] = 0;
    end
    cfg_period = reset_timing(CorePeriod);
    cfg_win_open = reset_timing(CoreWinOpen);
    cfg_win_close = reset_timing(CoreWinClose);
    for (int c = 0; c < NumChan; c++) begin
      state[c] = CH_PROBATION;
      probation[c] = 0;
      persist[c] = 0;
      fault_head[c] = 0;
      fault_tail[c] = 0;
      rx_size[c] = 0;
      rx_discard[c] = 1'b1;
      rx_seq_known[c] = 1'b0;
      win_cycle[c] = 0;
      win_ended[c] = 1'b0;
      sync_size[c] = 0;
      exp_rx[c] = '0;
      exp_rx_mask[c] = '0;
    end
    mode = MODE_NONE;
    degraded_remaining = 0;
    hash_split_present = 1'b0;
    trip_latched = '0;
    trip_latched[TC_RESET] = 1'b1;
    trip_latched[TC_NO_VOTER] = 1'b1;
    tripped_since = clk_count;
    released_at = 0;
    last_cause_time = clk_count;
    trip_frame_accepted = 1'b0;
    cmd_isolate = '0;
    cmd_resync = '0;
    cmd_restart = 1'b0;
    cmd_pending_count = 0;
    restart_refused = 1'b0;
    ack_armed = 1'b0;
    ack_status = '0;
    release_pending = 1'b0;
    foreach (xcheck_count[i]) xcheck_count[i] = '0;
    for (int p = 0; p < NumAnalog; p++) begin
      for (int c = 0; c < NumChan; c++) deviation_count[p][c] = '0;
    end
    foreach (analog_trip[p]) analog_trip[p] = 1'b0;
    foreach (agreed_valid[s]) begin
      agreed_valid[s] = 1'b0;
      agreed_cycle[s] = 0;
    end
    eval_cycle = 0;
    exp_cmp = '0;
    exp_voting = '0;
    exp_compare = '0;
    exp_image = '0;
    for (int i = 0; i < CycleRing; i++) begin
      cycle_known[i] = 1'b0;
      frame_seen_valid[i] = 1'b0;
      frame_checked_valid[i] = 1'b0;
      independent_valid[i] = 1'b0;
      sync_valid[i] = 1'b0;
    end
    last_checked_cycle = 0;
    next_tick = 1;
    next_eval = 1;
    om_size = 0;
    om_valid_seen = 1'b0;
    om_cut_seen = 1'b0;
    om_head = 0;
    om_tail = 0;
    wd_started = 1'b0;
    wd_fired = 1'b0;
    en_expect = 0;
    en_from = clk_count;
    reset_resync();
    reset_pairing();
  endfunction

  initial reset_model();

  // causes present now, without the momentary ones
  function automatic logic [NumTripCauses-1:0] present_causes();
    logic [NumTripCauses-1:0] present = '0;
    present[TC_NO_VOTER] = (mode == MODE_NONE);
    present[TC_DEGRADED] = (mode == MODE_1OO1) && (degraded_remaining == 0);
    present[TC_HASH_SPLIT] = hash_split_present;
    if (tb_top.u_peer_ref.trip_present()) present |= NumTripCauses'(32'h1 << ery_tb_peer_pkg::TripPeer);
    return present;
  endfunction

  function automatic bit tripped();
    return trip_latched != 0;
  endfunction

  // trip state at an earlier clock of the current cycle
  function automatic bit tripped_at(longint unsigned when);
    if (tripped()) return tripped_since <= when || released_at > when;
    return released_at > when;
  endfunction

  // a cause latched at a known clock
  function automatic void latch_cause(int unsigned cause, longint unsigned when, bit exact);
    if (!trip_latched[cause]) begin
      if (!tripped()) tripped_since = when;
      last_cause_time = when;
      trip_frame_accepted = 1'b0;
      if (ack_armed) begin
        ack_armed = 1'b0;
        ack_status[0] = 1'b0;
      end
      if (!tripped() || en_expect != 0) begin
        en_expect = 0;
        en_from = when + (exact ? TripLatencyMax : OutputLatencyMax + TripLatencyMax);
        if (!exact && en_high_last > en_from) begin
          model_error($sformatf("enable high at %0d, later than %0d after cause %0d", en_high_last,
                                en_from, cause));
        end
      end
      release_pending = 1'b0;
      if (!exact) trip_frame_accepted = last_trip_frame_end > when;
      en_low_seen = 1'b0;
    end
    trip_latched[cause] = 1'b1;
  endfunction

  // pairing

  function automatic void reset_pairing();
    pair_role = ROLE_ALONE;
    pair_epoch = '0;
    pair_side = pair_side_i;
    wdog_armed = 1'b0;
    claim_clock = 0;
    settled_at = 0;
    settle_cycle = 0;
    isolate_resync = 1'b0;
    takeovers_unready = 0;
    handover_refusals = 0;
    handover_refused = 1'b0;
    foreach (standby_waits[b]) standby_waits[b] = 0;
    standby_alone_cycles = 0;
    role_changes = 0;
    role_push(0, 0);
    foreach (cycle_alone[i]) cycle_alone[i] = 1'b0;
    rb_size = 0;
    last_whole_cycle = 0;
    foreach (rb_basis_valid[f]) rb_basis_valid[f] = 1'b0;
    rb_alarm = '0;
    rb_faults = 0;
    rb_compares = 0;
  endfunction

  function automatic void role_push(longint unsigned from, longint unsigned sure);
    int unsigned index;
    index = role_changes % RoleHistoryDepth;
    role_from[index] = from;
    role_sure[index] = sure;
    role_value[index] = pair_role;
    role_epoch[index] = pair_epoch;
    role_changes++;
  endfunction

  // output frames of a claim show STANDBY until it has settled
  function automatic pair_role_e marked_role(pair_role_e role, longint unsigned when);
    if (role == ROLE_PRIMARY && when >= claim_clock && (settled_at == 0 || when < settled_at)) begin
      return ROLE_STANDBY;
    end
    return role;
  endfunction

  // header word 2 bits 26:24
  function automatic logic [2:0] role_bits(pair_role_e role);
    return {role != ROLE_ALONE && pair_side, role};
  endfunction

  function automatic logic [31:0] header_word2(pair_role_e role, int unsigned length);
    return {5'b0, role_bits(role), 8'b0, 16'(length)};
  endfunction

  function automatic bit role_entry_fits(int unsigned index, longint unsigned when, logic [2:0] bits,
                                         bit has_epoch, logic [15:0] epoch, bit marked);
    pair_role_e role;
    role = marked ? marked_role(role_value[index], when) : role_value[index];
    return bits == role_bits(role) && (!has_epoch || epoch == role_epoch[index]);
  endfunction

  // role bits and epoch of a frame built on a clock, against the changes around that clock
  function automatic bit role_fits(longint unsigned when, logic [2:0] bits, bit has_epoch,
                                   logic [15:0] epoch, bit marked);
    int unsigned held;
    int unsigned index;
    held = (role_changes < RoleHistoryDepth) ? role_changes : RoleHistoryDepth;
    for (int unsigned age = 0; age < held; age++) begin
      index = (role_changes - 1 - age) % RoleHistoryDepth;
      if (role_from[index] > when) continue;
      if (role_entry_fits(index, when, bits, has_epoch, epoch, marked)) return 1'b1;
      if (when >= role_sure[index] || age + 1 == held) return 1'b0;
      index = (role_changes - 2 - age) % RoleHistoryDepth;
      return role_entry_fits(index, when, bits, has_epoch, epoch, marked);
    end
    return 1'b0;
  endfunction

  // lowest epoch of the hub's side above its own, held at the highest of that side
  function automatic logic [15:0] claim_epoch(logic [15:0] epoch);
    logic [16:0] next;
    logic [16:0] highest;
    highest = pair_side ? 17'd65_534 : 17'd65_535;
    next = 17'(epoch) + ((epoch[0] == !pair_side) ? 17'd2 : 17'd1);
    return 16'((next > highest) ? highest : next);
  endfunction

  function automatic void latency_restart();
    latency_max = 0;
    latency_count = 0;
    latency_worst_cycle = 0;
  endfunction

  // PAIR_CTRL bit 0 committed at the boundary after this evaluation start
  function automatic void pair_enable_change(longint unsigned start, bit enable);
    longint unsigned wdog;
    if (enable == (pair_role != ROLE_ALONE)) return;
    pair_role = enable ? ROLE_STANDBY : ROLE_ALONE;
    pair_epoch = '0;
    role_push(start + 1, start + BoundaryLatest);
    wdog_armed = enable;
    wdog = longint'(cfg(CorePairWdog)) * ClkPerUs;
    wdog_earliest = start + 1 + wdog - ClkPerUs;
    wdog_latest = start + BoundaryLatest + wdog + ClkPerUs;
  endfunction

  // Takeover at a tick once the pair watchdog had expired on the clock before. With no partner
  // the standby is never ready, so the claim also latches TC_PAIR, which the caller does after
  // the SYNC snapshot of the tick.
  function automatic bit pair_tick(int unsigned cycle);
    if (pair_role != ROLE_STANDBY || !wdog_armed || clk_count <= wdog_earliest) return 1'b0;
    if (clk_count <= wdog_latest) begin
      model_error($sformatf("pair watchdog expires between %0d and %0d, tick %0d falls inside; choose another PAIR_WDOG",
                            wdog_earliest, wdog_latest, cycle));
      wdog_armed = 1'b0;
      return 1'b0;
    end
    wdog_armed = 1'b0;
    pair_role = ROLE_PRIMARY;
    pair_epoch = claim_epoch(pair_epoch);
    role_push(clk_count, clk_count + 2);
    claim_clock = clk_count;
    settled_at = 0;
    settle_cycle = cycle;
    isolate_resync = 1'b1;
    takeovers_unready++;
    latency_restart();
    return 1'b1;
  endfunction

  // A readback is compared with the last frame sent whole that has its trip flag, and a good
  // readback of a frame of the claim's first vote pass or later settles the claim.
  function automatic void readback_done();
    logic [31:0] crc;
    logic [31:0] alarm;
    bit flag;
    bit good;
    good = rb_size == ReadbackWords;
    if (good) begin
      crc = '1;
      for (int i = 0; i < ReadbackWords - 1; i++) crc = crc32c_next(crc, rb_words[i]);
      good = ~crc == rb_words[ReadbackWords-1] && rb_words[0][31:24] == FT_READBACK &&
             rb_words[2][15:0] == OutPayloadWords;
    end
    flag = good && rb_words[HeaderWords][0];
    if (!good || !rb_basis_valid[flag] || rb_words[1] != rb_basis_cycle[flag]) begin
      rb_faults++;
    end else begin
      alarm = '0;
      for (int g = 0; g < NumGroups; g++) begin
        alarm[g] = rb_words[HeaderWords+2+g] != rb_basis_image[flag][32*g+:32];
      end
      rb_alarm = alarm;
      rb_compares++;
    end
    if (!good || rb_words[1] != last_whole_cycle) return;
    if (pair_role == ROLE_PRIMARY && settled_at == 0 && rb_words[1] >= settle_cycle) begin
      settled_at = clk_count + 1;
    end
  endfunction

  function automatic bit claim_open();
    return pair_role == ROLE_PRIMARY && settled_at == 0;
  endfunction

  // a handover request has no partner to go to, so it is always refused
  function automatic int unsigned do_pair_cmd();
    handover_refused = 1'b1;
    if (handover_refusals < 255) handover_refusals++;
    return (pair_role != ROLE_PRIMARY || claim_open()) ? 1 : 2;
  endfunction

  function automatic logic [31:0] pair_status_word();
    logic [31:0] word = '0;
    word[1:0] = pair_role;
    word[2] = pair_side;
    word[11] = handover_refused;
    word[15] = claim_open();
    return word;
  endfunction

  // link state, watchdog expiry and marked telegram left out; the settling bit while the
  // readback that settles the claim may be on its way
  function automatic logic [31:0] pair_status_mask();
    logic [31:0] mask = 32'h02FF_DF3F;
    if (claim_open() && last_checked_cycle >= settle_cycle) mask[15] = 1'b0;
    return mask;
  endfunction

  // software actions, called with the clock of the access
  function automatic void sw_trip(longint unsigned when);
    latch_cause(TC_SOFTWARE, when, 1'b1);
  endfunction

  function automatic void do_ack_arm(longint unsigned when);
    ack_armed = 1'b1;
    ack_arm_time = when;
    ack_status = 4'b0001;
  endfunction

  // returns the refusal bit, or 0 when the trip is released
  function automatic int do_ack_confirm(longint unsigned when);
    int refusal = 0;
    logic [3:1] reasons;
    reasons[3] = !ack_armed || when - ack_arm_time > cfg(CoreAckWindow);
    reasons[1] = present_causes() != 0;
    reasons[2] = !trip_frame_accepted;
    if (reasons[3]) refusal = 3;
    else if (reasons[1]) refusal = 1;
    else if (reasons[2]) refusal = 2;
    ack_armed = 1'b0;
    ack_status[0] = 1'b0;
    // every reason that holds is shown, the return value names the first
    if (refusal != 0) begin
      ack_status[3:1] |= reasons;
      return refusal;
    end
    trip_latched = '0;
    released_at = when;
    release_pending = 1'b1;
    en_expect = 2;
    return 0;
  endfunction

  function automatic void do_chan_cmd(logic [NumChan-1:0] mask, chan_cmd_e cmd);
    chan_cmd_rec_t record;
    record.mask = mask;
    record.cmd = cmd;
    record.when = clk_count;
    if (cmd_pending_count == CmdPendingMax) begin
      model_error($sformatf("more than %0d CHAN_CMD writes waiting", CmdPendingMax));
      return;
    end
    cmd_pending[cmd_pending_count] = record;
    cmd_pending_count++;
  endfunction

  function automatic void take_commands(longint unsigned start);
    chan_cmd_rec_t record;
    int unsigned kept;
    kept = 0;
    for (int i = 0; i < cmd_pending_count; i++) begin
      record = cmd_pending[i];
      if (record.when >= start) begin
        cmd_pending[kept] = record;
        kept++;
        continue;
      end
      case (record.cmd)
        CMD_ISOLATE: cmd_isolate |= record.mask;
        CMD_RESYNC: cmd_resync |= record.mask;
        CMD_RESTART: cmd_restart = 1'b1;
        default: ;
      endcase
    end
    cmd_pending_count = kept;
  endfunction

  // commit of bank 0 (core) or 1 (analog), called after the request write
  function automatic void do_commit(int unsigned bank, longint unsigned when);
    logic [31:0] crc;
    bit crc_ok;
    bit rules_ok;
    rules_ok = 1'b1;
    crc = '1;
    if (bank == 0) begin
      for (int i = 0; i < CoreBankWords; i++) crc = crc32c_next(crc, core_shadow[i]);
      crc_ok = (~crc == core_crc_reg);
      rules_ok = core_rules_ok();
    end else if (bank == 1) begin
      for (int i = 0; i < 2 * NumAnalog; i++) crc = crc32c_next(crc, analog_shadow[i]);
      crc_ok = (~crc == analog_crc_reg);
    end else begin
      for (int i = 0; i < 2 * NumJobs; i++) crc = crc32c_next(crc, job_shadow[i]);
      crc_ok = (~crc == job_crc_reg);
    end
    if (!crc_ok) begin
      commit_result[bank] = 2;
      commit_state[bank] = 0;
    end else if (!rules_ok) begin
      commit_result[bank] = 3;
      commit_state[bank] = 0;
    end else begin
      commit_waiting[bank] = 1'b1;
      commit_request[bank] = when;
      commit_state[bank] = 2;
      standby_waits[bank] = 0;
    end
  endfunction

  function automatic bit core_rules_ok();
    logic [31:0] w[CoreBankWords];
    foreach (w[i]) w[i] = core_shadow[i];
    if (w[CorePeriod] < PeriodMin || w[CorePeriod] > PeriodMax) return 1'b0;
    if (w[CoreWinOpen] >= w[CoreWinClose]) return 1'b0;
    if (w[CoreWinClose] >= w[CorePeriod]) return 1'b0;
    if (w[CoreWinClose] - w[CoreWinOpen] < WindowMin) return 1'b0;
    if (w[CorePersistLimit] < 1 || w[CorePersistLimit] > 255) return 1'b0;
    if (w[CoreXcheckFilter] < 1 || w[CoreXcheckFilter] > 15) return 1'b0;
    if (w[CoreWdogMin] >= w[CoreWdogMax]) return 1'b0;
    if (w[CoreAckWindow] == 0) return 1'b0;
    if (w[CorePeerWdog] < 1 || w[CorePeerWdog] >= (1 << PeerWdogWidth)) return 1'b0;
    if (w[CorePeerCtrl][15:8] == 0) return 1'b0;
    if (w[CorePairCtrl][15:8] < 2 || w[CorePairCtrl][23:16] == 0) return 1'b0;
    if (w[CorePairCtrl][31:24] == 0) return 1'b0;
    if (w[CorePairWdog] < 1 || w[CorePairWdog] >= (1 << PairWdogWidth)) return 1'b0;
    if (w[CorePairLatency] > 65_535) return 1'b0;
    if (w[CorePairSlew] < 1 || w[CorePairSlew] > 65_535) return 1'b0;
    if (w[CorePairLock] < 1 || w[CorePairLock] > 65_535) return 1'b0;
    if (w[CorePairDecideLimit] < 1 || w[CorePairDecideLimit] > 16_383) return 1'b0;
    if (w[CorePairCtrl][0] && !pair_rules_ok(w)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit pair_rules_ok(logic [31:0] w[CoreBankWords]);
    longint unsigned shortest_span;
    shortest_span = longint'(w[CoreWinClose]) + w[CorePairSlew] + w[CorePairDecideLimit] + 1_024;
    if (shortest_span >= w[CorePeriod]) return 1'b0;
    if (64 * longint'(w[CorePairWdog]) < 3 * longint'(w[CorePeriod]) + 4_096) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [31:0] core_reset_word(int unsigned index);
    if (index < CoreCfgWords) return CoreCfgReset[32*index+:32];
    return CorePairReset[(index-CoreCfgWords)*32+:32];
  endfunction

  // A paired standby swaps a matched bank only on a match with the primary's decision, which a
  // hub without a partner never has, so the bank waits and is rejected after PAIR_CTRL bits 31:24
  // boundaries with a CRC mismatch.
  function automatic void standby_commits(longint unsigned start);
    for (int b = 0; b < 3; b++) begin
      if (!commit_waiting[b] || commit_request[b] >= start) continue;
      standby_waits[b]++;
      if (standby_waits[b] >= cfg(CorePairCtrl) >> 24) begin
        commit_waiting[b] = 1'b0;
        commit_state[b] = 0;
        commit_result[b] = 2;
      end
    end
  endfunction

  // swap at the configuration boundary of an evaluation
  function automatic void apply_commits(longint unsigned start);
    logic [31:0] old;
    if (pair_role == ROLE_STANDBY && core_active[CorePairCtrl][0]) begin
      standby_commits(start);
      return;
    end
    if (commit_waiting[0] && commit_request[0] < start) begin
      foreach (core_active[i]) core_active[i] = core_shadow[i];
      commit_waiting[0] = 1'b0;
      commit_state[0] = 0;
      commit_result[0] = 1;
      cfg_period = core_active[CorePeriod];
      cfg_win_open = core_active[CoreWinOpen];
      cfg_win_close = core_active[CoreWinClose];
      pair_enable_change(start, core_active[CorePairCtrl][0]);
    end
    if (commit_waiting[1] && commit_request[1] < start) begin
      foreach (analog_active[i]) begin
        old = analog_active[i];
        analog_active[i] = analog_shadow[i];
        analog_shadow[i] = old;
      end
      commit_waiting[1] = 1'b0;
      commit_state[1] = 0;
      commit_result[1] = 1;
    end
    if (commit_waiting[2] && commit_request[2] < start) begin
      foreach (job_active[i]) begin
        old = job_active[i];
        job_active[i] = job_shadow[i];
        job_shadow[i] = old;
      end
      commit_waiting[2] = 1'b0;
      commit_state[2] = 0;
      commit_result[2] = 1;
      job_commits++;
      job_commit_cycle = eval_cycle;
    end
  endfunction

  // a commit that the hub took at a later boundary than the model
  function automatic void defer_commit(int unsigned bank, longint unsigned when);
    commit_request[bank] = when;
  endfunction

  function automatic logic [31:0] commit_status_word();
    logic [31:0] word = '0;
    for (int b = 0; b < 3; b++) begin
      word[4*b+:2] = commit_state[b];
      word[4*b+2+:2] = commit_result[b];
    end
    return word;
  endfunction

  // analog table fields
  function automatic analog_entry_t analog_entry(int unsigned point);
    return analog_entry_t'({analog_active[2*point+1], analog_active[2*point]});
  endfunction

  function automatic int signed analog_value(int unsigned chan, int unsigned point);
    logic [31:0] word = win_payload[chan][AnalogBase + point / 2];
    logic signed [15:0] value = (point % 2) ? word[31:16] : word[15:0];
    return int'(value);
  endfunction

  // mid-value selection over a channel set
  function automatic int signed select_value(int unsigned point, logic [NumChan-1:0] set,
                                             bit high_trip);
    int signed values[NumChan];
    int signed value;
    int unsigned count;
    int position;
    count = 0;

    // insertion sort, ascending
    for (int c = 0; c < NumChan; c++) begin
      if (!set[c]) continue;
      value = analog_value(c, point);
      position = count;
      while (position > 0 && values[position-1] > value) begin
        values[position] = values[position-1];
        position--;
      end
      values[position] = value;
      count++;
    end
    case (count)
      4: return high_trip ? values[2] : values[1];
      3: return values[1];
      2: return high_trip ? values[1] : values[0];
      1: return values[0];
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned popcount(logic [NumChan-1:0] set);
    int unsigned count = 0;
    for (int c = 0; c < NumChan; c++) count += set[c];
    return count;
  endfunction

  // window of a clock, 0 when outside every window
  function automatic int unsigned window_of(longint unsigned when);
    longint unsigned offset;
    int unsigned cycle;
    if (when < tick1_clock) return 0;
    cycle = int'((when - tick1_clock) / cfg_period) + 1;
    offset = when - tick_clock(cycle);
    if (offset >= cfg_win_open && offset <= cfg_win_close) return cycle;
    return 0;
  endfunction

  function automatic void push_fault(int unsigned chan, longint unsigned when, logic [11:0] bits);
    fault_t fault;
    fault.stamp = when;
    fault.bits = bits;
    if (fault_tail[chan] - fault_head[chan] == FaultDepth) begin
      model_error($sformatf("chan %0d: more than %0d receiver faults waiting", chan, FaultDepth));
      return;
    end
    faults[chan][fault_tail[chan]%FaultDepth] = fault;
    fault_tail[chan]++;
  endfunction

  function automatic logic [31:0] rx_crc(int unsigned chan, int unsigned count);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < count; i++) crc = crc32c_next(crc, rx_words[chan][i]);
    return ~crc;
  endfunction

  // receiver checks of one whole frame
  function automatic void rx_frame_done(int unsigned chan, longint unsigned last);
    logic [11:0] bits = '0;
    rx_status_t flags;
    logic [31:0] word0;
    logic [15:0] length;
    int unsigned cycle;
    int unsigned size;
    bit is_cycle;
    size = rx_size[chan];
    if (rx_discard[chan]) begin
      rx_discard[chan] = 1'b0;
      return;
    end
    cycle = window_of(rx_first[chan]);
    if (cycle != 0 && win_cycle[chan] != cycle) begin
      win_cycle[chan] = cycle;
      win_ended[chan] = 1'b0;
      win_ok[chan] = 1'b0;
      win_crc_bad[chan] = 1'b0;
    end
    flags = '0;

    if (size < HeaderWords + 1 ||
        rx_crc(chan, size - 1) != rx_words[chan][size-1]) begin
      flags.crc = 1'b1;
      rx_seq_known[chan] = 1'b0;
      if (size >= 1 && rx_words[chan][0][31:24] == FT_STATE) resync_chunk(chan, 1'b0);
      if (cycle != 0 && !win_ended[chan] && last <= tick_clock(cycle) + cfg_win_close) begin
        win_ended[chan] = 1'b1;
        win_ok[chan] = 1'b0;
        win_crc_bad[chan] = 1'b1;
        win_end[chan] = last;
      end
      push_fault(chan, last, flags);
      return;
    end

    word0 = rx_words[chan][0];
    is_cycle = (word0[31:24] == FT_CYCLE);
    length = rx_words[chan][2][15:0];
    if (word0[23:16] != chan) flags.id = 1'b1;
    if (!(word0[31:24] == FT_CYCLE || word0[31:24] == FT_STATE || word0[31:24] == FT_LOOPBACK)) begin
      flags.ftype = 1'b1;
    end
    if (rx_seq_known[chan] && word0[15:0] != rx_seq_next[chan]) flags.seq = 1'b1;
    rx_seq_next[chan] = word0[15:0] + 1;
    rx_seq_known[chan] = 1'b1;
    if (size != length + 4 || (is_cycle && length != CyclePayloadWords) ||
        (word0[31:24] == FT_STATE && length > StateChunkMaxWords) ||
        (word0[31:24] == FT_LOOPBACK && length > LoopbackMaxWords)) begin
      flags.length = 1'b1;
    end

    if (word0[31:24] == FT_STATE) begin
      resync_chunk(chan, !(flags.length || flags.id || flags.seq));
    end

    if (is_cycle) begin
      if (cycle == 0) begin
        flags.window = 1'b1;
      end else begin
        if (rx_words[chan][1] != cycle) flags.cycle = 1'b1;
        if (last > tick_clock(cycle) + cfg_win_close) begin
          flags.late = 1'b1;
        end else if (win_ended[chan]) begin
          flags.babble = 1'b1;
        end else begin
          win_ended[chan] = 1'b1;
          win_ok[chan] = (flags == 0);
          win_end[chan] = last;
          if (flags == 0) begin
            for (int p = 0; p < CyclePayloadWords; p++) begin
              win_payload[chan][p] = rx_words[chan][HeaderWords+p];
            end
          end
        end
      end
    end
    if (flags != 0) push_fault(chan, last, flags);
  endfunction

  // hash groups and majority over a set
  function automatic logic [63:0] chan_hash(int unsigned chan);
    return {win_payload[chan][HashBase+1], win_payload[chan][HashBase]};
  endfunction

  task automatic hash_majority(input logic [NumChan-1:0] set, output logic [NumChan-1:0] major,
                               output bit found, output logic [63:0] major_hash);
    logic [63:0] hash[NumChan];
    int unsigned size[NumChan];
    int unsigned best = 0;
    int unsigned best_size = 0;
    bit unique_best = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      hash[c] = {win_payload[c][HashBase+1], win_payload[c][HashBase]};
    end
    for (int c = 0; c < NumChan; c++) begin
      size[c] = 0;
      if (!set[c]) continue;
      for (int d = 0; d < NumChan; d++) if (set[d] && hash[d] == hash[c]) size[c]++;
    end
    for (int c = 0; c < NumChan; c++) begin
      if (!set[c]) continue;
      if (size[c] > best_size) begin
        best_size = size[c];
        best = c;
        unique_best = 1'b1;
      end else if (size[c] == best_size && hash[c] != hash[best]) begin
        unique_best = 1'b0;
      end
    end
    major = '0;
    major_hash = hash[best];
    found = unique_best && best_size >= 2;
    if (found) for (int c = 0; c < NumChan; c++) major[c] = set[c] && hash[c] == hash[best];
  endtask

  // demand reference, dissenters and matches over a set
  task automatic demand_compare(input logic [NumChan-1:0] set, input logic [NumChan-1:0] candidates,
                                output logic [NumChan-1:0] dissent,
                                output logic [NumChan-1:0] match);
    int unsigned members = popcount(set);
    int unsigned zeros;
    int unsigned ones;
    logic bit_value;
    dissent = '0;
    match = candidates;
    for (int w = 0; w < DemandWords; w++) begin
      for (int b = 0; b < 32; b++) begin
        zeros = 0;
        ones = 0;
        for (int c = 0; c < NumChan; c++) begin
          if (!set[c]) continue;
          if (win_payload[c][w][b]) ones++;
          else zeros++;
        end
        if (ones >= 2 && ones > zeros) bit_value = 1'b1;
        else if (zeros >= 2 && zeros > ones) bit_value = 1'b0;
        else continue;
        for (int c = 0; c < NumChan; c++) begin
          if (candidates[c] && win_payload[c][w][b] != bit_value) match[c] = 1'b0;
          if (set[c] && members >= 3 && win_payload[c][w][b] != bit_value &&
              ((bit_value && ones == members - 1) || (!bit_value && zeros == members - 1))) begin
            dissent[c] = 1'b1;
          end
        end
      end
    end
  endtask

  // input discrepancy filters over the voting channels of the compare set
  function automatic logic [NumChan-1:0] input_compare(logic [NumChan-1:0] set);
    logic [NumChan-1:0] attributed = '0;
    int unsigned members = popcount(set);
    int unsigned ones;
    int unsigned point;
    logic value;
    for (int w = 0; w < InputWords; w++) begin
      for (int b = 0; b < 32; b++) begin
        point = 32 * w + b;
        ones = 0;
        for (int c = 0; c < NumChan; c++) if (set[c]) ones += win_payload[c][InputBase+w][b];
        if (ones == 0 || ones == members) begin
          xcheck_count[point] = 0;
          continue;
        end
        if (xcheck_count[point] != FilterMax) xcheck_count[point]++;
        if (xcheck_count[point] < cfg(CoreXcheckFilter) || members < 3) continue;
        if (ones == 1 || ones == members - 1) begin
          value = (ones == 1);
          for (int c = 0; c < NumChan; c++) begin
            if (set[c] && win_payload[c][InputBase+w][b] == value) attributed[c] = 1'b1;
          end
        end
      end
    end
    return attributed;
  endfunction

  // analog deviation filters over the voting channels of the compare set
  function automatic logic [NumChan-1:0] analog_compare(logic [NumChan-1:0] set);
    logic [NumChan-1:0] attributed = '0;
    logic [NumChan-1:0] out_of_band;
    analog_entry_t entry;
    int signed selected;
    int signed diff;
    int unsigned filter;
    for (int p = 0; p < NumAnalog; p++) begin
      entry = analog_entry(p);
      if (!entry.enable) continue;
      selected = select_value(p, set, entry.high_trip);
      out_of_band = '0;
      for (int c = 0; c < NumChan; c++) begin
        if (!set[c]) continue;
        diff = analog_value(c, p) - selected;
        if (diff < 0) diff = -diff;
        out_of_band[c] = diff > int'(entry.band);
        if (out_of_band[c]) begin
          if (deviation_count[p][c] != FilterMax) deviation_count[p][c]++;
        end else begin
          deviation_count[p][c] = 0;
        end
      end
      filter = (entry.filter[3:0] == 0) ? 1 : entry.filter[3:0];
      for (int c = 0; c < NumChan; c++) begin
        if (!set[c] || deviation_count[p][c] < filter) continue;
        if (popcount(set) >= 3 && (out_of_band & set & ~(1 << c)) == 0) attributed[c] = 1'b1;
      end
    end
    return attributed;
  endfunction

  // verdicts of one cycle at the start of its evaluation
  task automatic take_verdicts(input int unsigned cycle, input logic [NumChan-1:0] expected,
                               output logic [NumChan-1:0] frame_ok);
    longint unsigned close_clock = tick_clock(cycle) + cfg_win_close;
    longint unsigned latest = 0;
    bit all_ended = (expected != 0);
    bit exact = 1'b1;
    bit crc_last = 1'b0;
    bit any_fault;
    longint unsigned previous_start;
    fault_t fault;
    for (int c = 0; c < NumChan; c++) begin
      if (win_cycle[c] != cycle) win_ended[c] = 1'b0;
      if (!expected[c]) continue;
      if (!win_ended[c]) all_ended = 1'b0;
      else if (win_end[c] > latest) begin
        latest = win_end[c];
        crc_last = win_crc_bad[c];
      end else if (win_end[c] == latest && win_crc_bad[c]) begin
        crc_last = 1'b1;
      end
      if (!(win_ended[c] && win_ok[c])) exact = 1'b0;
    end
    previous_start = eval_start;
    eval_start = all_ended ? latest + 1 : close_clock + 1;
    eval_start_exact = exact && all_ended && !crc_last;

    // A start that falls before the boundary of the previous evaluation waits for it, and that
    // boundary is known only to a range.
    if (eval_cycle != 0 && eval_start <= previous_start + BoundaryLatest) eval_start_exact = 1'b0;

    // Every fault before the verdict clock fails the cycle, also one of a STATE or LOOPBACK
    // frame and the end of an earlier late frame, whose bit alone is left open.
    for (int c = 0; c < NumChan; c++) begin
      exp_rx[c] = '0;
      exp_rx_mask[c] = 12'hBFF;
      any_fault = 1'b0;
      while (fault_head[c] != fault_tail[c]) begin
        fault = faults[c][fault_head[c]%FaultDepth];
        if (fault.stamp > eval_start) break;
        fault_head[c]++;
        if (fault.stamp < eval_start) any_fault = 1'b1;
        if (fault.stamp == eval_start || fault.bits == 12'h004) begin
          exp_rx_mask[c] &= ~fault.bits;
        end else begin
          exp_rx[c] |= fault.bits;
        end
      end
      frame_ok[c] = (win_cycle[c] == cycle) && win_ended[c] && win_ok[c] && !any_fault;
      exp_rx[c][11] = frame_ok[c];
      exp_rx[c][1] = !((win_cycle[c] == cycle) && win_ended[c]);
      if (win_cycle[c] == cycle && win_crc_bad[c]) exp_rx_mask[c][1] = 1'b0;
      if (!expected[c]) exp_rx_mask[c] = '0;

      // a frame still open at the close may be reported late at once
      if (!frame_ok[c]) exp_rx_mask[c][2] = 1'b0;
    end
  endtask

  // Every expected frame of the cycle has ended two clocks ago. A window that reaches the next
  // tick is evaluated from here, so that the decision comes before that tick as on the hub.
  function automatic bit frames_ended(int unsigned cycle);
    bit any = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      if (!(is_voting(state[c]) || state[c] == CH_PROBATION)) continue;
      if (win_cycle[c] != cycle || !win_ended[c] || win_end[c] + 2 > clk_count) return 1'b0;
      any = 1'b1;
    end
    return any;
  endfunction

  // one whole evaluation of a cycle
  task automatic evaluate(input int unsigned cycle);
    logic [NumChan-1:0] expected;
    logic [NumChan-1:0] voting_before;
    logic [NumChan-1:0] frame_ok;
    logic [NumChan-1:0] compare;
    logic [NumChan-1:0] reference;
    logic [NumChan-1:0] major;
    logic [NumChan-1:0] hash_equal;
    logic [NumChan-1:0] hash_attr;
    logic [NumChan-1:0] dissent;
    logic [NumChan-1:0] match;
    logic [NumChan-1:0] demand_match;
    logic [63:0] major_hash;
    logic [NumChan-1:0] input_attr;
    logic [NumChan-1:0] analog_attr;
    logic [NumChan-1:0] voting_after;
    logic [NumChan-1:0] cmp_set;
    sys_mode_e old_mode;
    bit found;
    bit startup;
    bit split;
    bit was_tripped;
    bit hard;
    bit disagree;
    int unsigned ready_count;
    int unsigned members;
    int unsigned quorum;
    int unsigned zeros;
    int unsigned slot;
    int signed selected;
    analog_entry_t entry;
    logic [31:0] groups_tripped;
    logic [31:0] agreed_word;
    int unsigned ones;
    logic [31:0] auto_resync;
    logic [31:0] group1oo2;
    bit alone;
    longint unsigned vote_start;

    for (int c = 0; c < NumChan; c++) begin
      expected[c] = is_voting(state[c]) || state[c] == CH_PROBATION;
      voting_before[c] = is_voting(state[c]);
    end
    take_verdicts(cycle, expected, frame_ok);
    take_commands(eval_start);

    // the first decision after a claim isolates every channel in RESYNC
    if (isolate_resync) begin
      for (int c = 0; c < NumChan; c++) if (state[c] == CH_RESYNC) cmd_isolate[c] = 1'b1;
      isolate_resync = 1'b0;
    end
    alone = pair_role == ROLE_STANDBY;
    vote_start = alone ? eval_start + cfg(CorePairDecideLimit) : eval_start;
    compare = expected & frame_ok;
    startup = (voting_before == 0);
    reference = startup ? compare : (voting_before & compare);

    // compare pass
    hash_majority(reference, major, found, major_hash);
    hash_attr = found ? (reference & ~major) : '0;
    split = !startup && popcount(reference) >= 3 && !found;
    demand_compare(reference, compare, dissent, demand_match);
    for (int c = 0; c < NumChan; c++) begin
      hash_equal[c] = compare[c] && found && chan_hash(c) == major_hash;
      match[c] = hash_equal[c] && demand_match[c];
    end
    cmp_set = voting_before & compare;
    input_attr = input_compare(cmp_set);
    analog_attr = analog_compare(cmp_set);
    if (startup) begin
      hash_attr = '0;
      dissent = '0;
      input_attr = '0;
      analog_attr = '0;
    end
    exp_compare = compare;
    exp_cmp = {analog_attr, input_attr, demand_match, dissent, 3'b000, split, hash_equal, hash_attr,
               compare};
    exp_startup = startup;

    // health decision
    was_tripped = tripped();
    old_mode = mode;
    for (int c = 0; c < NumChan; c++) next_state[c] = state[c];
    if (cmd_restart && was_tripped) begin
      for (int c = 0; c < NumChan; c++) begin
        next_state[c] = CH_PROBATION;
        probation[c] = 0;
        persist[c] = 0;
      end
      restart_refused = 1'b0;
    end else begin
      if (cmd_restart) restart_refused = 1'b1;
      for (int c = 0; c < NumChan; c++) begin
        hard = !frame_ok[c] || hash_attr[c];
        disagree = (dissent[c] || input_attr[c] || analog_attr[c]) && !startup;
        if (cmd_isolate[c] && state[c] != CH_ISOLATED) begin
          next_state[c] = CH_ISOLATED;
          continue;
        end
        case (state[c])
          CH_ACTIVE: begin
            if (hard) next_state[c] = CH_ISOLATED;
            else if (disagree) begin
              persist[c] = 1;
              if (cfg(CorePersistLimit) == 1) next_state[c] = CH_ISOLATED;
              else next_state[c] = CH_SUSPECT;
            end
          end
          CH_SUSPECT: begin
            if (hard) next_state[c] = CH_ISOLATED;
            else if (cmd_resync[c]) next_state[c] = CH_RESYNC;
            else if (disagree) begin
              persist[c]++;
              if (persist[c] >= cfg(CorePersistLimit)) next_state[c] = CH_ISOLATED;
            end else persist[c] = 0;
          end
          CH_ISOLATED: begin
            auto_resync = cfg(CoreAutoResync);
            if (cmd_resync[c] || auto_resync[c]) next_state[c] = CH_RESYNC;
          end
          CH_PROBATION: begin
            if (startup) begin
              if (frame_ok[c] && match[c]) begin
                if (probation[c] < ProbationCycles) probation[c]++;
              end else probation[c] = 0;
            end else if (!frame_ok[c]) begin
              next_state[c] = CH_ISOLATED;
            end else if (popcount(reference) >= 2 && found) begin
              if (match[c]) begin
                probation[c]++;
                if (probation[c] >= ProbationCycles) next_state[c] = CH_ACTIVE;
              end else next_state[c] = CH_ISOLATED;
            end
          end
          default: ;
        endcase
      end
      if (startup) begin
        ready_count = 0;
        for (int c = 0; c < NumChan; c++) begin
          if (next_state[c] == CH_PROBATION && probation[c] == ProbationCycles) ready_count++;
        end
        if (ready_count >= 2) begin
          for (int c = 0; c < NumChan; c++) begin
            if (next_state[c] == CH_PROBATION && probation[c] == ProbationCycles) begin
              next_state[c] = CH_ACTIVE;
            end
          end
        end
      end
    end
    for (int c = 0; c < NumChan; c++) voting_after[c] = is_voting(next_state[c]);
    resync_decide(cycle, voting_before, voting_after, found, major, major_hash,
                  cmd_restart && was_tripped, cmd_isolate);
    for (int c = 0; c < NumChan; c++) begin
      if (state[c] != CH_RESYNC && next_state[c] == CH_RESYNC) begin
        if (resync_tail - resync_head == ResyncQueueDepth) begin
          model_error($sformatf("more than %0d channels waiting for a resync", ResyncQueueDepth));
        end else begin
          resync_queue[resync_tail%ResyncQueueDepth] = c;
          resync_tail++;
        end
      end
    end
    last_found = found;
    last_major = found ? major : '0;
    cmd_isolate = '0;
    cmd_resync = '0;
    cmd_restart = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      if (state[c] != CH_ISOLATED && next_state[c] == CH_ISOLATED) campaign_isolations++;
      state[c] = next_state[c];
      voting_after[c] = is_voting(state[c]);
    end
    members = popcount(voting_after);
    case (members)
      4: mode = MODE_2OO4;
      3: mode = MODE_2OO3;
      2: mode = MODE_1OO2;
      1: mode = MODE_1OO1;
      default: mode = MODE_NONE;
    endcase
    if (mode == MODE_1OO1) begin
      if (old_mode != MODE_1OO1) degraded_remaining = cfg(CoreDegradedCycles);
      else if (degraded_remaining != 0) degraded_remaining--;
    end else begin
      degraded_remaining = 0;
    end
    hash_split_present = split;
    if (mode == MODE_NONE) latch_cause(TC_NO_VOTER, vote_start, 1'b0);
    if (mode == MODE_1OO1 && degraded_remaining == 0) latch_cause(TC_DEGRADED, vote_start, 1'b0);
    if (split) latch_cause(TC_HASH_SPLIT, vote_start, 1'b0);
    exp_voting = voting_after;

    // agreed pass
    slot = cycle % AgreedSlots;
    agreed_cycle[slot] = cycle;
    agreed_valid[slot] = (members != 0);
    for (int w = 0; w < InputWords; w++) begin
      agreed_word = '0;
      if (members != 0) begin
        for (int b = 0; b < 32; b++) begin
          ones = 0;
          for (int c = 0; c < NumChan; c++) if (voting_after[c]) ones += win_payload[c][InputBase+w][b];
          agreed_word[b] = (2 * ones > members);
        end
      end
      agreed_slot[slot][w] = agreed_word;
    end
    groups_tripped = '0;
    for (int p = 0; p < NumAnalog; p++) begin
      entry = analog_entry(p);
      selected = (members != 0) ? select_value(p, voting_after, entry.high_trip) : 0;
      if (p % 2 == 0) agreed_slot[slot][InputWords + p / 2][15:0] = 16'(selected);
      else agreed_slot[slot][InputWords + p / 2][31:16] = 16'(selected);
      if (!entry.enable) begin
        analog_trip[p] = 1'b0;
      end else if (members != 0) begin
        if (entry.high_trip) begin
          if (!analog_trip[p] && selected >= int'(entry.setpoint)) analog_trip[p] = 1'b1;
          else if (analog_trip[p] && selected < int'(entry.setpoint) - int'(entry.hysteresis)) begin
            analog_trip[p] = 1'b0;
          end
        end else begin
          if (!analog_trip[p] && selected <= int'(entry.setpoint)) analog_trip[p] = 1'b1;
          else if (analog_trip[p] && selected > int'(entry.setpoint) + int'(entry.hysteresis)) begin
            analog_trip[p] = 1'b0;
          end
        end
      end
      if (entry.enable && entry.group_en && analog_trip[p]) groups_tripped[entry.group] = 1'b1;
    end

    // vote pass
    quorum = (members >= 3) ? 2 : 1;
    group1oo2 = cfg(CoreGroup1oo2);
    for (int o = 0; o < NumOutputs; o++) begin
      zeros = 0;
      for (int c = 0; c < NumChan; c++) begin
        if (voting_after[c] && !win_payload[c][DemandBase + o / 32][o % 32]) zeros++;
      end
      exp_image[o] = 1'b1;
      if (members == 0 || zeros >= quorum) exp_image[o] = 1'b0;
      if (group1oo2[o/32] && zeros != 0) exp_image[o] = 1'b0;
      if (groups_tripped[o / 32]) exp_image[o] = 1'b0;
      if (tripped_at(eval_start)) exp_image[o] = 1'b0;
    end

    eval_cycle = cycle;
    slot = cycle % CycleRing;
    cycle_mode[slot] = mode;
    cycle_group1oo2[slot] = cfg(CoreGroup1oo2);
    cycle_groups_tripped[slot] = groups_tripped;
    cycle_image[slot] = exp_image;
    cycle_trip[slot] = tripped_at(eval_start);
    cycle_eval_start[slot] = eval_start;
    cycle_exact[slot] = eval_start_exact;
    cycle_tag[slot] = cycle;
    cycle_known[slot] = 1'b1;
    cycle_role[slot] = pair_role;
    cycle_epoch[slot] = pair_epoch;
    cycle_alone[slot] = alone;
    cycle_vote_start[slot] = vote_start;
    tb_top.u_peer_ref.vote_pass(cycle, eval_start);
    apply_commits(eval_start);

    // outputs dropped with no cause found at this decision
    if (en_expect == 1 && en_low_seen) begin
      model_error($sformatf("outputs disabled at %0d without a cause", en_low_time));
      en_low_seen = 1'b0;
    end
  endtask

  function automatic bit cycle_evaluated(int unsigned cycle);
    return cycle_known[cycle%CycleRing] && cycle_tag[cycle%CycleRing] == cycle;
  endfunction

  // per-cycle results for the tests, 0 for a cycle not evaluated
  function automatic longint unsigned eval_start_of(int unsigned cycle);
    return cycle_evaluated(cycle) ? cycle_eval_start[cycle%CycleRing] : 0;
  endfunction

  function automatic bit trip_of(int unsigned cycle);
    return cycle_evaluated(cycle) ? cycle_trip[cycle%CycleRing] : 1'b0;
  endfunction

  // vote of the demand every sending channel had before its own faults
  task automatic clean_vote(input int unsigned cycle, output bit known,
                            output logic [NumOutputs-1:0] vote);
    int unsigned senders;
    int unsigned quorum;
    int unsigned zeros;
    logic [NumOutputs-1:0] demand[NumChan];
    bit sent[NumChan];
    senders = 0;
    known = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      sent[c] = clean_known(cycle, c);
      if (sent[c]) begin
        demand[c] = clean_get(cycle, c);
        senders++;
      end
    end
    if (senders == 0) return;
    quorum = (senders >= 3) ? 2 : 1;
    for (int o = 0; o < NumOutputs; o++) begin
      zeros = 0;
      for (int c = 0; c < NumChan; c++) if (sent[c] && !demand[c][o]) zeros++;
      vote[o] = zeros < quorum;
    end
    known = 1'b1;
  endtask

  // a de-energized output is excused only where one channel may cause it
  task automatic independent_check(input int unsigned cycle, input logic [NumOutputs-1:0] image);
    logic [NumOutputs-1:0] vote;
    logic [31:0] group1oo2;
    logic [31:0] groups_tripped;
    logic [NumOutputs-1:0] peer_kept;
    bit single;
    bit known;
    int unsigned slot;
    slot = cycle % CycleRing;
    if ((independent_valid[slot] && independent_tag[slot] == cycle) || !cycle_evaluated(cycle)) return;
    clean_vote(cycle, known, vote);
    if (!known) return;
    independent_valid[slot] = 1'b1;
    independent_tag[slot] = cycle;
    independent_cycles++;
    single = cycle_mode[slot] == MODE_1OO2 || cycle_mode[slot] == MODE_1OO1;
    group1oo2 = cycle_group1oo2[slot];
    groups_tripped = cycle_groups_tripped[slot];
    peer_kept = tb_top.u_peer_ref.pass_mask(cycle) & ~tb_top.u_peer_ref.pass_loose_mask(cycle);
    for (int o = 0; o < NumOutputs; o++) begin
      independent_outputs++;
      if (image[o] == vote[o]) continue;
      if (!image[o] && (single || group1oo2[o/32])) begin
        single_channel_exceptions++;
      end else if (!image[o] && groups_tripped[o/32]) begin
        plant_trip_exceptions++;
      end else if (!image[o] && !peer_kept[o]) begin
        peer_exceptions++;
      end else begin
        independent_mismatches++;
        if (independent_mismatches <= 4) begin
          model_error($sformatf("cycle %0d output %0d is %0b, fault-free vote %0b", cycle, o,
                                image[o], vote[o]));
        end
      end
    end
  endtask

  function automatic string independent_summary();
    return $sformatf("%0d cycles, %0d outputs, %0d mismatches, %0d single-channel exceptions, %0d analog group trips",
                     independent_cycles, independent_outputs, independent_mismatches,
                     single_channel_exceptions, plant_trip_exceptions);
  endfunction

  // role bits and epoch of an output frame other than the per-cycle one
  function automatic void frame_role_check(longint unsigned first_valid);
    if (!role_fits(first_valid, check_frame[2][26:24], 1'b1, check_frame[HeaderWords][31:16], 1'b1)) begin
      model_error($sformatf("output frame of cycle %0d offered at %0d with role bits %0d and epoch %0d",
                            check_frame[1], first_valid, check_frame[2][26:24],
                            check_frame[HeaderWords][31:16]));
    end
  endfunction

  // checks of one whole output frame, held in check_frame
  task automatic check_output(input longint unsigned first_valid, input longint unsigned last_beat);
    int unsigned cycle;
    int unsigned slot;
    logic [31:0] flags;
    logic [NumOutputs-1:0] image;
    logic [NumOutputs-1:0] expected_image;
    logic [NumOutputs-1:0] peer_loose;
    int unsigned latency;
    longint unsigned standby_latest;
    pair_role_e expected_role;
    cycle = check_frame[1];
    slot = cycle % CycleRing;
    flags = check_frame[HeaderWords];
    for (int w = 0; w < DemandWords; w++) image[32*w+:32] = check_frame[HeaderWords+2+w];
    if (!flags[0] && cycle != 0) independent_check(cycle, image);
    if (!flags[0] && flags[1]) begin
      pulse_frames++;
      pulse_last_flags = flags;
      pulse_last_mask = check_frame[HeaderWords+1];
    end
    if (flags[0] && (image != 0 || flags[1])) begin
      model_error($sformatf("trip frame of cycle %0d with energized outputs or pulse test", cycle));
    end
    if (cycle == 0 || !cycle_evaluated(cycle)) begin
      if (!flags[0]) model_error($sformatf("output frame for unevaluated cycle %0d", cycle));
      frame_role_check(first_valid);
      return;
    end
    if (frame_checked_valid[slot] && frame_checked_tag[slot] == cycle) begin
      if (!flags[0]) model_error($sformatf("second output frame for cycle %0d without trip", cycle));
      frame_role_check(first_valid);
      return;
    end
    if (flags[0] && !cycle_trip[slot] && last_cause_time > cycle_eval_start[slot]) begin
      frame_role_check(first_valid);
      return;
    end

    // the per-cycle frame takes the role and epoch of its vote pass
    expected_role = marked_role(cycle_role[slot], first_valid);
    if (check_frame[2][26:24] != role_bits(expected_role) || flags[31:16] != cycle_epoch[slot]) begin
      model_error($sformatf("cycle %0d output frame with role bits %0d and epoch %0d, expected %s (%0d) and %0d",
                            cycle, check_frame[2][26:24], flags[31:16], expected_role.name(),
                            role_bits(expected_role), cycle_epoch[slot]));
    end
    frame_checked_valid[slot] = 1'b1;
    frame_checked_tag[slot] = cycle;
    last_checked_cycle = cycle;
    cycles_checked++;
    if (flags[0] != cycle_trip[slot]) begin
      model_error($sformatf("cycle %0d trip flag %0b, expected %0b", cycle, flags[0],
                            cycle_trip[slot]));
    end
    expected_image = cycle_image[slot] & tb_top.u_peer_ref.pass_mask(cycle);
    peer_loose = tb_top.u_peer_ref.pass_loose_mask(cycle);
    if (((image ^ expected_image) & ~peer_loose) != 0) begin
      for (int o = 0; o < NumOutputs; o++) begin
        if (image[o] != expected_image[o] && !peer_loose[o]) begin
          model_error($sformatf("cycle %0d output %0d is %0b, expected %0b", cycle, o, image[o],
                                expected_image[o]));
          break;
        end
      end
    end
    if (cycle_exact[slot] && cycle_alone[slot]) begin
      standby_latest = cycle_vote_start[slot] + StandbyFrameSlack;
      if (standby_latest < cycle_eval_start[slot] + OutputLatencyMax) begin
        standby_latest = cycle_eval_start[slot] + OutputLatencyMax;
      end
      standby_alone_cycles++;
      if (first_valid < cycle_vote_start[slot] || first_valid > standby_latest) begin
        model_error($sformatf("cycle %0d voted alone: output frame at %0d, evaluation start %0d, expected from %0d to %0d",
                              cycle, first_valid, cycle_eval_start[slot], cycle_vote_start[slot],
                              standby_latest));
      end
    end else if (cycle_exact[slot] && first_valid >= cycle_eval_start[slot]) begin
      latency = int'(first_valid - cycle_eval_start[slot]);
      if (latency > OutputLatencyMax) begin
        model_error($sformatf("cycle %0d output frame %0d clocks after evaluation start", cycle,
                              latency));
      end

      // the target counts from the last beat of the last frame, or the close clock
      latency_count++;
      if (latency + 1 > latency_max) begin
        latency_max = latency + 1;
        latency_worst_cycle = cycle;
      end
    end
  endtask

  function automatic void report_latency(string name);
    $display("output latency over %0d cycles, worst %0d clocks at cycle %0d", latency_count,
             latency_max, latency_worst_cycle);
    $display("TARGET %s %0d %0d %s", name, latency_max, OutputLatencyMax,
             (latency_count != 0 && latency_max <= OutputLatencyMax) ? "PASS" : "FAIL");
  endfunction

  task automatic drain_outputs();
    int unsigned slot;
    while (om_head != om_tail) begin
      slot = om_head % OmQueueDepth;
      if (om_queue[slot][1] > eval_cycle) break;
      for (int i = 0; i < OutFrameWords; i++) check_frame[i] = om_queue[slot][i];
      om_head++;
      check_output(om_queue_first[slot], om_queue_last[slot]);
    end
  endtask

  // output frame bookkeeping that cannot wait for the evaluation
  task automatic om_frame_done(input longint unsigned last);
    int unsigned cycle;
    int unsigned slot;
    logic [31:0] crc;
    bit good;
    good = 1'b0;
    if (om_size == OutFrameWords) begin
      crc = '1;
      for (int i = 0; i < OutFrameWords - 1; i++) crc = crc32c_next(crc, om_frame[i]);
      good = ~crc == om_frame[OutFrameWords-1] && om_frame[0][31:24] == FT_OUTPUT;
    end
    if (!good) begin
      om_cut_seen = 1'b1;
      return;
    end
    cycle = om_frame[1];
    slot = cycle % CycleRing;
    last_whole_cycle = cycle;
    for (int w = 0; w < DemandWords; w++) begin
      rb_basis_image[om_frame[HeaderWords][0]][32*w+:32] = om_frame[HeaderWords+2+w];
    end
    rb_basis_cycle[om_frame[HeaderWords][0]] = cycle;
    rb_basis_valid[om_frame[HeaderWords][0]] = 1'b1;
    if (om_frame[HeaderWords][0]) last_trip_frame_end = last;
    if (om_frame[HeaderWords][0] && last > last_cause_time) trip_frame_accepted = 1'b1;

    // the frame after a cut is the trip frame, never a per-cycle frame
    if (om_cut_seen && om_frame[HeaderWords][0]) begin
      frame_seen_valid[slot] = 1'b1;
      frame_seen_tag[slot] = cycle;
    end
    om_cut_seen = 1'b0;
    if (cycle != 0 && !(frame_seen_valid[slot] && frame_seen_tag[slot] == cycle)) begin
      frame_seen_valid[slot] = 1'b1;
      frame_seen_tag[slot] = cycle;
      if (wd_started && last - wd_last < cfg(CoreWdogMin)) latch_cause(TC_WATCHDOG, last, 1'b1);
      wd_started = 1'b1;
      wd_last = last;
      wd_fired = 1'b0;
      if (release_pending && !om_frame[HeaderWords][0]) begin
        release_pending = 1'b0;
        en_expect = 1;
        en_from = last + 2;
      end
    end
    if (om_tail - om_head == OmQueueDepth) begin
      model_error($sformatf("more than %0d output frames waiting for their evaluation",
                            OmQueueDepth));
    end else begin
      for (int i = 0; i < OutFrameWords; i++) om_queue[om_tail%OmQueueDepth][i] = om_frame[i];
      om_queue_first[om_tail%OmQueueDepth] = om_first_valid;
      om_queue_last[om_tail%OmQueueDepth] = last;
      om_tail++;
    end
    drain_outputs();
  endtask

  // sync frame checks against the tick snapshot
  function automatic void sync_done(int unsigned chan);
    int unsigned cycle;
    int unsigned slot;
    int unsigned tick_slot;
    logic [31:0] expected;
    if (sync_size[chan] != SyncFrameWords) return;
    cycle = sync_frame[chan][1];
    tick_slot = cycle % CycleRing;
    if (!(sync_valid[tick_slot] && sync_tag[tick_slot] == cycle)) begin
      model_error($sformatf("chan %0d sync for cycle %0d without a tick", chan, cycle));
      return;
    end
    syncs_checked++;
    if (sync_frame[chan][2] != sync_word2[tick_slot]) begin
      model_error($sformatf("chan %0d sync %0d header word 2 %08h, expected %08h", chan, cycle,
                            sync_frame[chan][2], sync_word2[tick_slot]));
    end
    if (((sync_frame[chan][HeaderWords] ^ sync_word0[tick_slot]) & ~sync_open0[tick_slot]) != 0) begin
      model_error($sformatf("chan %0d sync %0d word 0 %08h, expected %08h", chan, cycle,
                            sync_frame[chan][HeaderWords], sync_word0[tick_slot]));
    end
    if (sync_frame[chan][HeaderWords+1] != sync_word1[tick_slot]) begin
      model_error($sformatf("chan %0d sync %0d states %08h, expected %08h", chan, cycle,
                            sync_frame[chan][HeaderWords+1], sync_word1[tick_slot]));
    end
    slot = (cycle - 2) % AgreedSlots;
    for (int w = 0; w < AgreedWords; w++) begin
      expected = (sync_word0[tick_slot][8]) ? agreed_slot[slot][w] : '0;
      if (sync_frame[chan][HeaderWords+2+w] != expected) begin
        model_error($sformatf("chan %0d sync %0d agreed word %0d %08h, expected %08h", chan, cycle,
                              w, sync_frame[chan][HeaderWords+2+w], expected));
        break;
      end
    end
  endfunction

  function automatic void take_tick(int unsigned cycle);
    logic [31:0] word0;
    logic [31:0] word1;
    int unsigned slot;
    bit claimed;
    claimed = pair_tick(cycle);
    word0 = '0;
    word1 = '0;
    slot = (cycle - 2) % AgreedSlots;
    word0[2:0] = mode;
    word0[3] = tripped();
    word0[4] = (mode == MODE_NONE);
    word0[8] = cycle > 2 && agreed_valid[slot] && agreed_cycle[slot] == cycle - 2;
    word0[31:16] = pair_epoch;
    for (int c = 0; c < NumChan; c++) word1[4*c+:3] = state[c];
    sync_word0[cycle%CycleRing] = word0;
    sync_word1[cycle%CycleRing] = word1;
    sync_word2[cycle%CycleRing] = header_word2(pair_role, SyncPayloadWords);

    // the cause of a claim is latched after its tick, so the tripped bit is open there
    sync_open0[cycle%CycleRing] = claimed ? 32'h0000_0008 : '0;
    sync_tag[cycle%CycleRing] = cycle;
    sync_valid[cycle%CycleRing] = 1'b1;
    if (pair_role != ROLE_STANDBY && !claimed) resync_start(cycle);
    if (claimed) latch_cause(TC_PAIR, clk_count, 1'b1);
  endfunction

  function automatic void start_trip_measure();
    measure_trip = 1'b1;
    measure_trip_start = clk_count;
    trip_disable_seen = 1'b0;
    trip_frame_seen = 1'b0;
  endfunction

  final $display("independent output check: %s", independent_summary());

  // link monitors, tick, evaluation and enable checks
  always @(posedge clk_i) begin
    if (!rst_ni || hub_in_reset || seen_epoch != reset_epoch) begin
      if (seen_epoch != reset_epoch) begin
        reset_model();
        seen_epoch = reset_epoch;
      end
      if (!rst_ni && clk_count > 2 && (out_enable_i || !out_enable_n_i)) begin
        model_error("enable pair active during reset");
      end
    end else begin
      if (clk_count == tick_clock(next_tick)) resync_timeout(next_tick);

      for (int c = 0; c < NumChan; c++) begin
        if (ch_rx_tvalid_i[c] && ch_rx_tready_i[c]) begin
          if (rx_size[c] == 0) rx_first[c] = clk_count;
          if (rx_size[c] < RxMaxWords) begin
            rx_words[c][rx_size[c]] = ch_rx_tdata_i[c];
            rx_size[c]++;
          end
          if (ch_rx_tlast_i[c]) begin
            rx_frame_done(c, clk_count);
            rx_size[c] = 0;
          end
        end
        if (ch_tx_tvalid_i[c] && ch_tx_tready_i[c]) begin
          if (sync_size[c] == 0) sync_first[c] = clk_count;
          if (sync_size[c] < RxMaxWords) begin
            sync_frame[c][sync_size[c]] = ch_tx_tdata_i[c];
            sync_size[c]++;
          end
          if (ch_tx_tlast_i[c]) begin
            if (sync_frame[c][0][31:24] == FT_SYNC) sync_done(c);
            else hub_frame_done(c);
            sync_size[c] = 0;
          end
        end
      end

      if (om_tx_tvalid_i && !om_valid_seen && om_size == 0) begin
        om_valid_seen = 1'b1;
        om_first_valid = clk_count;
        if (measure_trip && !trip_frame_seen && clk_count > measure_trip_start &&
            om_tx_tdata_i[31:24] == FT_OUTPUT) begin
          trip_frame_seen = 1'b1;
          trip_to_frame = int'(clk_count - measure_trip_start);
        end
      end
      if (om_tx_tvalid_i && om_tx_tready_i) begin
        if (om_size < RxMaxWords) begin
          om_frame[om_size] = om_tx_tdata_i;
          om_size++;
        end
        if (om_tx_tlast_i) begin
          om_frame_done(clk_count);
          om_size = 0;
          om_valid_seen = 1'b0;
        end
      end

      if (om_rx_tvalid_i && om_rx_tready_i) begin
        if (rb_size < ReadbackWords) rb_words[rb_size] = om_rx_tdata_i;
        rb_size++;
        if (om_rx_tlast_i) begin
          readback_done();
          rb_size = 0;
        end
      end

      if (clk_count == tick_clock(next_tick)) begin
        take_tick(next_tick);
        next_tick++;
      end
      if (next_eval < next_tick && (clk_count >= tick_clock(next_eval) + cfg_win_close + 2 ||
                                    (cfg_win_close + 2 >= cfg_period && frames_ended(next_eval)))) begin
        evaluate(next_eval);
        next_eval++;
        drain_outputs();
      end

      if (wd_started && !wd_fired && clk_count - wd_last > cfg(CoreWdogMax)) begin
        wd_fired = 1'b1;
        latch_cause(TC_WATCHDOG, clk_count, 1'b1);
      end
      if (ack_armed && clk_count - ack_arm_time > cfg(CoreAckWindow)) begin
        ack_armed = 1'b0;
        ack_status[0] = 1'b0;
      end

      if (out_enable_i === out_enable_n_i) model_error("enable pair not complementary");
      if (out_enable_i) en_high_last = clk_count;
      if (clk_count >= en_from) begin
        if (en_expect == 0 && out_enable_i) begin
          enable_errors++;
          if (enable_errors < 4) model_error($sformatf("outputs enabled while tripped"));
        end else if (en_expect == 1 && !out_enable_i && !en_low_seen) begin
          en_low_seen = 1'b1;
          en_low_time = clk_count;
        end
      end
      if (measure_trip && !trip_disable_seen && !out_enable_i) begin
        trip_disable_seen = 1'b1;
        trip_to_disable = int'(clk_count - measure_trip_start);
      end
    end
  end

endmodule
