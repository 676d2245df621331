module ery_tb_chan_bfm
  import ery_pkg::*;
  import ery_tb_pkg::*;
#(
  parameter int unsigned Chan = 0
) (
  input  logic                 clk_i,

  // channel to hub
  output logic                 tx_tvalid_o,
  input  logic                 tx_tready_i,
  output logic [WordWidth-1:0] tx_tdata_o,
  output logic                 tx_tlast_o,

  // hub to channel
  input  logic                 rx_tvalid_i,
  output logic                 rx_tready_o,
  input  logic [WordWidth-1:0] rx_tdata_i,
  input  logic                 rx_tlast_i
);

  localparam int unsigned AppWords = 64;
  localparam int unsigned HistoryCycles = 40;
  localparam int unsigned SeenCycles = 256;
  localparam int unsigned FrameMaxWords = HeaderWords + StateChunkMaxWords + 1;
  localparam int unsigned RxMaxWords = 1024;
  localparam int unsigned TxSlots = 32;

  logic [31:0] app_state[SnapshotMaxWords];
  logic [31:0] app_next[SnapshotMaxWords];
  int unsigned app_size;
  int unsigned tx_seq;
  int unsigned sync_seq;
  int unsigned seen_epoch;
  int unsigned syncs_received;
  int unsigned frames_sent;
  logic [31:0] rx_words[RxMaxWords];
  int unsigned rx_size;
  bit rx_overflow;
  longint unsigned rx_first;
  int unsigned rx_hold_left;

  // status and first agreed word of every good sync frame, for the latest cycles
  logic [31:0] sync_status_seen[SeenCycles];
  logic [31:0] sync_agreed0_seen[SeenCycles];
  int unsigned sync_seen_cycle[SeenCycles];
  bit sync_seen_valid[SeenCycles];

  // state after each sync step and the sync frames, for snapshots and replay, by cycle
  logic [31:0] state_hist[HistoryCycles][SnapshotMaxWords];
  int unsigned state_hist_size[HistoryCycles];
  logic [31:0] sync_hist[HistoryCycles][SyncFrameWords];
  int unsigned hist_cycle[HistoryCycles];
  bit hist_valid[HistoryCycles];
  int unsigned last_sync_cycle;

  // a scrambled state or a skipped sync leaves the demand out of the fault-free vote
  bit state_faulty;

  // donor
  bit donor_active;
  bit donor_ready;
  bit donor_done;
  int unsigned donor_cycle;
  int unsigned donor_next;
  int unsigned donor_credit;
  logic [31:0] donor_words[SnapshotMaxWords];
  int unsigned donor_size;
  donor_fault_e donor_fault_now;

  // rejoining channel
  bit rejoin_active;
  bit rejoin_last;
  int unsigned rejoin_cycle;
  int unsigned rejoin_next;
  logic [31:0] rejoin_words[SnapshotMaxWords];
  int unsigned rejoin_size;
  bit rejoin_spoiled;

  // frames waiting for their send time; cycle frames and command answers keep their own order
  typedef struct packed {
    int unsigned     cycle;
    inject_e         kind;
    longint unsigned start;
    bit              is_cycle;
    int unsigned     seq_add;
    logic [31:0]     crc_flip;
    int unsigned     stall_at;
    int unsigned     stall_len;
  } tx_job_t;

  // Each waiting frame sits in a slot of its own, and tx_order lists the slots in queue order.
  tx_job_t tx_job[TxSlots];
  logic [31:0] tx_words[TxSlots][FrameMaxWords];
  int unsigned tx_size[TxSlots];
  bit tx_used[TxSlots];
  int unsigned tx_order[TxSlots];
  int unsigned tx_count;

  // frame under construction
  logic [31:0] build_words[FrameMaxWords];
  int unsigned build_size;

  // frame on the link
  logic [31:0] drive_words[FrameMaxWords];
  int unsigned drive_size;

  initial begin
    for (int i = 0; i < AppWords; i++) app_state[i] = 0;
    app_size = AppWords;
    tx_tvalid_o = 1'b0;
    tx_tdata_o = '0;
    tx_tlast_o = 1'b0;
    rx_tready_o = 1'b0;
  end

  function automatic logic [31:0] rotl(logic [31:0] value, int unsigned amount);
    if (amount % 32 == 0) return value;
    return (value << (amount % 32)) | (value >> (32 - amount % 32));
  endfunction

  function automatic int unsigned hist_slot(int unsigned cycle);
    return cycle % HistoryCycles;
  endfunction

  function automatic bit hist_known(int unsigned cycle);
    return hist_valid[hist_slot(cycle)] && hist_cycle[hist_slot(cycle)] == cycle;
  endfunction

  function automatic bit sync_seen_known(int unsigned cycle);
    return sync_seen_valid[cycle%SeenCycles] && sync_seen_cycle[cycle%SeenCycles] == cycle;
  endfunction

  function automatic logic [31:0] sync_status_of(int unsigned cycle);
    return sync_status_seen[cycle%SeenCycles];
  endfunction

  function automatic logic [31:0] sync_agreed0_of(int unsigned cycle);
    return sync_agreed0_seen[cycle%SeenCycles];
  endfunction

  // a word past the end of the state reads 0
  function automatic logic [31:0] app_word(int unsigned index);
    return (index < app_size) ? app_state[index] : 32'h0;
  endfunction

  // application step from own state and the agreed data of the sync frame in a history slot
  function automatic void app_step(int unsigned cycle, int unsigned slot);
    for (int i = 0; i < app_size; i++) begin
      if (i < AppWords) begin
        app_next[i] = rotl(app_state[i], 5) ^ app_word((i + 13) % AppWords) ^ mix32(cycle, i) ^
                      sync_hist[slot][HeaderWords+2+(i*3)%AgreedWords];
      end else begin
        app_next[i] = rotl(app_state[i], 3) ^ app_word(i % AppWords) ^ i;
      end
    end
    for (int i = 0; i < app_size; i++) app_state[i] = app_next[i];
  endfunction

  function automatic logic [63:0] state_hash();
    logic [63:0] crc;
    crc = '1;
    for (int i = 0; i < app_size; i++) crc = crc64_next(crc, app_state[i]);
    return ~crc;
  endfunction

  // frame building: header, payload words, then the length field and the crc
  function automatic void frame_begin(frame_type_e ftype, int unsigned seq, int unsigned cycle);
    build_words[0] = header0(ftype, Chan, seq);
    build_words[1] = cycle;
    build_words[2] = 0;
    build_size = HeaderWords;
  endfunction

  function automatic void frame_add(logic [31:0] word);
    build_words[build_size] = word;
    build_size++;
  endfunction

  function automatic void frame_end();
    logic [31:0] crc;
    build_words[2] = build_size - HeaderWords;
    crc = '1;
    for (int i = 0; i < build_size; i++) crc = crc32c_next(crc, build_words[i]);
    build_words[build_size] = ~crc;
    build_size++;
  endfunction

  function automatic logic [31:0] rx_crc(int unsigned count);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < count; i++) crc = crc32c_next(crc, rx_words[i]);
    return ~crc;
  endfunction

  // frame queued behind the others of its class
  function automatic void queue_frame(tx_job_t job);
    int slot;
    slot = -1;
    for (int i = TxSlots - 1; i >= 0; i--) if (!tx_used[i]) slot = i;
    if (slot < 0) begin
      tb_fail($sformatf("chan %0d: more than %0d frames waiting to be sent", Chan, TxSlots));
      return;
    end
    tx_used[slot] = 1'b1;
    tx_job[slot] = job;
    for (int i = 0; i < build_size; i++) tx_words[slot][i] = build_words[i];
    tx_size[slot] = build_size;
    tx_order[tx_count] = slot;
    tx_count++;
  endfunction

  function automatic void unqueue(int unsigned position);
    tx_used[tx_order[position]] = 1'b0;
    for (int i = position; i + 1 < tx_count; i++) tx_order[i] = tx_order[i+1];
    tx_count--;
  endfunction

  function automatic tx_job_t command_job(longint unsigned start);
    tx_job_t job;
    job.cycle = 0;
    job.kind = INJ_NONE;
    job.start = start;
    job.is_cycle = 1'b0;
    job.seq_add = 0;
    job.crc_flip = '0;
    job.stall_at = '1;
    job.stall_len = 0;
    return job;
  endfunction

  // cycle frame payload into the frame being built
  function automatic void build_cycle_payload(int unsigned cycle);
    logic [63:0] hash;
    logic [31:0] word;
    logic [15:0] low;
    logic [15:0] high;
    int unsigned point;
    logic [NumOutputs-1:0] clean;
    logic [31:0] common_one;
    logic [31:0] common_zero;

    // demand
    for (int w = 0; w < DemandWords; w++) begin
      word = ~(app_word(w) & app_word(w + 32) & rotl(app_word(w), 7));

      // a force set alike on every channel is plant demand, not a fault
      common_one = '1;
      common_zero = '1;
      for (int c = 0; c < NumChan; c++) begin
        common_one &= demand_force_one[c][w];
        common_zero &= demand_force_zero[c][w];
      end
      clean[32*w+:32] = (word | common_one) & ~common_zero;
      if (w == demand_flip_word[Chan]) word ^= demand_flip_mask[Chan];
      word |= demand_force_one[Chan][w];
      word &= ~demand_force_zero[Chan][w];
      frame_add(word);
    end
    if (!state_faulty) clean_put(cycle, Chan, clean);

    // inputs
    for (int w = 0; w < InputWords; w++) begin
      word = plant_input_word(cycle - input_skew[Chan], w);
      if (w == input_flip_word[Chan]) word ^= input_flip_mask[Chan];
      frame_add(word);
    end

    // analog, a small per-channel offset within any band used
    for (int w = 0; w < AnalogWords; w++) begin
      point = 2 * w;
      low = plant_analog(cycle, point) + 16'(Chan);
      high = plant_analog(cycle, point + 1) + 16'(Chan);
      if (analog_force[Chan] && analog_force_point[Chan] == point) low = analog_force_value[Chan];
      if (analog_force[Chan] && analog_force_point[Chan] == point + 1) high = analog_force_value[Chan];
      frame_add({high, low});
    end

    hash = state_hash() ^ hash_xor[Chan];
    if (inj_kind[Chan] == INJ_HASH && inj_cycle[Chan] == cycle) hash ^= 64'h1 << (8 * Chan + 3);
    frame_add(hash[31:0]);
    frame_add(hash[63:32]);
  endfunction

  // cycle frame for one cycle with its injection
  function automatic void queue_cycle_frame(int unsigned cycle);
    tx_job_t job;
    inject_e kind;
    longint unsigned tick;
    int unsigned offset;
    kind = (inj_cycle[Chan] == cycle) ? inj_kind[Chan] : INJ_NONE;
    if (silent[Chan] || kind == INJ_MISSING) return;
    frame_begin(FT_CYCLE, 0, cycle);
    build_cycle_payload(cycle);
    frame_end();
    job = command_job(0);
    job.is_cycle = 1'b1;
    case (kind)
      INJ_CRC: job.crc_flip = 32'h0000_0100;
      INJ_SEQ: job.seq_add = 3;
      INJ_CYCLE: build_words[1] = cycle + 1;
      INJ_LENGTH: build_words[2] = CyclePayloadWords - 1;
      INJ_ID: build_words[0] = header0(FT_CYCLE, Chan ^ 1, 0);
      INJ_FTYPE: build_words[0] = header0(frame_type_e'(8'h05), Chan, 0);
      default: ;
    endcase

    tick = tick_clock(cycle);
    offset = send_offset_random ? $urandom_range(4000, 64) : send_offset[Chan];
    case (kind)
      INJ_LATE: job.start = tick + cfg_win_close - 100;
      INJ_EARLY: job.start = tick + cfg_win_open - 400;
      INJ_STALL_LATE: job.start = tick + cfg_win_close - 2000;
      INJ_CLOSE_BEAT: job.start = tick + cfg_win_close - (CycleFrameWords - 1);
      INJ_AFTER_CLOSE: job.start = tick + cfg_win_close - (CycleFrameWords - 2);
      default: job.start = tick + cfg_win_open + offset;
    endcase
    if (kind == INJ_STALL) begin
      job.stall_at = 100;
      job.stall_len = 1000;
    end else if (kind == INJ_STALL_LATE) begin
      job.stall_at = 100;
      job.stall_len = 4000;
    end
    job.cycle = cycle;
    job.kind = kind;
    queue_frame(job);

    // a second whole frame in the same window, the same words again
    if (kind == INJ_BABBLE) begin
      job.kind = INJ_NONE;
      job.start = 0;
      queue_frame(job);
    end
  endfunction

  // donor snapshot chunks, sent against credits in index order
  function automatic void donor_build(int unsigned cycle);
    int unsigned slot;
    logic [63:0] crc;
    slot = hist_slot(cycle);
    donor_size = state_hist_size[slot];
    crc = '1;
    for (int i = 0; i < donor_size; i++) begin
      donor_words[i] = state_hist[slot][i];
      crc = crc64_next(crc, donor_words[i]);
    end
    donor_ready = 1'b1;
    snapshot_put(cycle, ~crc);
  endfunction

  function automatic void chunk_frame(int unsigned cycle, int unsigned index);
    int unsigned first;
    int unsigned count;
    bit last;
    first = index * chunk_words;
    count = donor_size - first;
    if (count > chunk_words) count = chunk_words;
    last = first + count >= donor_size;
    frame_begin(FT_STATE, 0, cycle);
    for (int i = 0; i < count; i++) frame_add((first + i < donor_size) ? donor_words[first+i] : 32'h0);
    frame_end();
    build_words[2] = {last, 7'b0, 8'(index), 16'(count)};
  endfunction

  function automatic bit chunk_is_last(int unsigned index, int unsigned size);
    return (index + 1) * chunk_words >= size;
  endfunction

  function automatic void donor_send();
    tx_job_t job;
    bit faulty;
    while (donor_active && donor_ready && !donor_done &&
           (donor_credit != 0 || (donor_fault_now == DF_NO_CREDIT && donor_next == 0))) begin
      chunk_frame(donor_cycle, donor_next);
      job = command_job(0);
      faulty = donor_fault_now != DF_NONE && donor_fault_chunk[Chan] == donor_next;
      if (faulty) begin
        case (donor_fault_now)
          DF_STALL: job.start = clk_count + donor_stall_clocks[Chan];
          DF_STALL_INSIDE: begin
            job.stall_at = (build_size > 8) ? build_size / 2 : 1;
            job.stall_len = donor_stall_clocks[Chan];
          end
          DF_BAD_CRC: job.crc_flip = 32'h0001_0000;
          DF_WRONG_INDEX: build_words[2][23:16] = 8'(donor_next + 1);
          DF_WRONG_DATA: build_words[HeaderWords] ^= 32'h0000_0800;
          default: ;
        endcase
        if (donor_fault_at[Chan] != 0) job.start = donor_fault_at[Chan];
      end
      if (donor_credit != 0) donor_credit--;
      if (chunk_is_last(donor_next, donor_size)) donor_done = 1'b1;
      donor_next++;
      queue_frame(job);
    end
  endfunction

  // unsent chunks of an abandoned snapshot are dropped
  function automatic void drop_queued_chunks();
    tx_job_t job;
    for (int i = tx_count - 1; i >= 0; i--) begin
      job = tx_job[tx_order[i]];
      if (!job.is_cycle && tx_words[tx_order[i]][0][31:24] == FT_STATE) unqueue(i);
    end
  endfunction

  function automatic void take_snap_req();
    int unsigned cycle;
    cycle = rx_words[HeaderWords];
    donor_requests[Chan]++;
    if (hold_after_request[Chan] != 0) begin
      rx_hold_left = hold_after_request[Chan];
      hold_after_request[Chan] = 0;
    end
    if (rx_words[1] != cycle) begin
      tb_fail($sformatf("chan %0d: SNAP_REQ word 1 %0d, payload %0d", Chan, rx_words[1], cycle));
    end
    drop_queued_chunks();

    // a chunk of the previous snapshot, still holding its cycle, after the new request
    if (donor_fault[Chan] == DF_OLD_CHUNK) begin
      if (donor_size != 0) begin
        chunk_frame(donor_cycle, donor_next);
        queue_frame(command_job(0));
      end
      donor_fault[Chan] = DF_NONE;
    end
    donor_fault_now = donor_fault[Chan];
    donor_fault[Chan] = DF_NONE;
    donor_active = donor_fault_now != DF_IGNORE;
    donor_ready = 1'b0;
    donor_done = 1'b0;
    donor_cycle = cycle;
    donor_next = 0;
    donor_credit = 0;
    donor_size = 0;
    if (hist_known(cycle)) donor_build(cycle);
    donor_send();
  endfunction

  function automatic void take_credit();
    donor_credits[Chan]++;
    if (!donor_active) return;
    if (donor_done) begin
      donor_late_credits[Chan]++;
      return;
    end
    if (donor_fault_now == DF_NONE && rx_words[HeaderWords] != donor_next + donor_credit) begin
      tb_fail($sformatf("chan %0d: credit for chunk %0d, expected %0d", Chan, rx_words[HeaderWords],
                        donor_next + donor_credit));
    end
    donor_credit++;
    donor_send();
  endfunction

  // rejoining channel, by the rules of the resync model
  function automatic void rejoin_error(string text);
    tb_fail($sformatf("chan %0d rejoiner: %s", Chan, text));
  endfunction

  function automatic void take_start();
    if (rejoin_active) begin
      rejoin_error("FT_START during a transfer");
      return;
    end
    if (rx_words[1] != rx_words[HeaderWords]) rejoin_error("FT_START cycle words differ");
    rejoin_starts[Chan]++;
    rejoin_active = 1'b1;
    rejoin_last = 1'b0;
    rejoin_cycle = rx_words[HeaderWords];
    rejoin_next = 0;
    rejoin_size = 0;
    rejoin_spoiled = 1'b0;
  endfunction

  function automatic void take_forward();
    int unsigned length;
    length = rx_words[2][15:0];
    if (!rejoin_active || rejoin_last) begin
      rejoin_error("FT_STATE_FWD outside a transfer or after the last chunk");
      return;
    end
    if (rx_words[2][23:16] != rejoin_next) begin
      rejoin_error($sformatf("chunk %0d forwarded, expected %0d", rx_words[2][23:16], rejoin_next));
      return;
    end
    if (rx_words[1] != rejoin_cycle) rejoin_error($sformatf("chunk of cycle %0d", rx_words[1]));
    if (length == 0 || length > StateChunkMaxWords) rejoin_error($sformatf("chunk of %0d words", length));
    for (int i = 0; i < length; i++) begin
      if (rejoin_size < SnapshotMaxWords) begin
        rejoin_words[rejoin_size] = rx_words[HeaderWords+i];
        rejoin_size++;
      end
    end
    rejoin_chunks[Chan]++;
    rejoin_next++;
    rejoin_last = rx_words[2][31];
  endfunction

  // the loaded state is used from the commit on, stepped by the syncs received since
  function automatic void take_commit();
    logic [63:0] crc;
    if (!rejoin_active || !rejoin_last || rejoin_spoiled) begin
      rejoin_error("FT_COMMIT without a whole snapshot");
      return;
    end
    if (rx_words[HeaderWords] != rejoin_cycle) rejoin_error("FT_COMMIT of another cycle");
    crc = '1;
    for (int i = 0; i < rejoin_size; i++) crc = crc64_next(crc, rejoin_words[i]);
    crc = ~crc;
    if (!snapshot_known(rejoin_cycle) || snapshot_crc[rejoin_cycle%SnapshotCycles] != crc) begin
      rejoin_error($sformatf("committed snapshot of cycle %0d differs from the donor state",
                             rejoin_cycle));
    end
    for (int i = 0; i < rejoin_size; i++) app_state[i] = rejoin_words[i];
    app_size = rejoin_size;
    for (int c = rejoin_cycle + 1; c <= last_sync_cycle; c++) begin
      if (hist_known(c)) app_step(c, hist_slot(c));
    end
    rejoin_commits[Chan]++;
    rejoin_active = 1'b0;
    state_faulty = 1'b0;
  endfunction

  function automatic void take_abort();
    if (!rejoin_active) begin
      rejoin_error("FT_ABORT outside a transfer");
      return;
    end
    if (rx_words[HeaderWords] != rejoin_cycle) rejoin_error("FT_ABORT of another cycle");
    rejoin_aborts[Chan]++;
    rejoin_active = 1'b0;
  endfunction

  // loopback pattern echoed whole, dropped or with one word changed
  function automatic void take_loop_pattern();
    int unsigned cycle;
    int unsigned length;
    cycle = rx_words[1];
    length = rx_words[2][15:0];
    loop_patterns[Chan]++;
    if (length == 0 || length > LoopbackMaxWords) tb_fail($sformatf("chan %0d: pattern of %0d words",
                                                                    Chan, length));
    frame_begin(FT_LOOPBACK, 0, cycle);
    for (int i = 0; i < length; i++) begin
      frame_add(rx_words[HeaderWords+i]);
      if (rx_words[HeaderWords+i] != (rotl(cycle, i % 32) ^ i)) begin
        tb_fail($sformatf("chan %0d: pattern word %0d is %08h", Chan, i, rx_words[HeaderWords+i]));
      end
    end
    if (loop_mode[Chan] == LB_SILENT) return;
    if (loop_mode[Chan] == LB_CORRUPT) build_words[HeaderWords+length-1] ^= 32'h0000_0004;
    frame_end();
    queue_frame(command_job(0));
    loop_echoes[Chan]++;
  endfunction

  // sync frame: application step and the cycle frame
  function automatic void take_sync();
    int unsigned cycle;
    int unsigned slot;
    // role and side in bits 26:24 come from the pairing control
    if ((rx_words[2] & ~32'h0700_0000) != SyncPayloadWords || rx_size != SyncFrameWords) begin
      tb_fail($sformatf("chan %0d: sync length field %0d, %0d words", Chan, rx_words[2], rx_size));
      return;
    end
    cycle = rx_words[1];
    syncs_received++;
    sync_status_seen[cycle%SeenCycles] = rx_words[HeaderWords];
    sync_agreed0_seen[cycle%SeenCycles] = rx_words[HeaderWords+2];
    sync_seen_cycle[cycle%SeenCycles] = cycle;
    sync_seen_valid[cycle%SeenCycles] = 1'b1;
    if (app_size < state_words) begin
      for (int i = app_size; i < state_words; i++) app_state[i] = 0;
    end
    app_size = state_words;
    if (last_sync_cycle != 0 && cycle != last_sync_cycle + 1) state_faulty = 1'b1;

    // the slot of this cycle replaces the one of HistoryCycles cycles ago
    slot = hist_slot(cycle);
    for (int i = 0; i < SyncFrameWords; i++) sync_hist[slot][i] = rx_words[i];
    app_step(cycle, slot);
    if (scramble_state[Chan]) begin
      state_faulty = 1'b1;
      for (int i = 0; i < app_size; i++) app_state[i] ^= mix32(cycle, i + 5000);
      scramble_state[Chan] = 1'b0;
    end
    for (int i = 0; i < app_size; i++) state_hist[slot][i] = app_state[i];
    state_hist_size[slot] = app_size;
    hist_cycle[slot] = cycle;
    hist_valid[slot] = 1'b1;
    last_sync_cycle = cycle;
    if (donor_active && !donor_ready && donor_cycle == cycle) begin
      donor_build(cycle);
      donor_send();
    end
    queue_cycle_frame(cycle);
  endfunction

  // A forwarded chunk whose CRC word is inverted carries a word that was uncorrectable in the
  // hub's buffer. It must keep its declared length, and it is discarded, so the snapshot can no
  // longer be committed.
  function automatic void take_spoiled_forward();
    if (!rejoin_active || rejoin_last) rejoin_error("spoiled FT_STATE_FWD outside a transfer");
    if (rx_words[2][15:0] + 4 != rx_size) begin
      rejoin_error($sformatf("spoiled chunk of %0d words with length field %0d", rx_size,
                             rx_words[2][15:0]));
    end
    if (rx_words[0][23:16] != Chan || rx_words[0][15:0] != 16'(sync_seq)) begin
      rejoin_error("spoiled chunk with a wrong ID or sequence number");
    end
    sync_seq = rx_words[0][15:0] + 1;
    rejoin_bad_chunks[Chan]++;
    rejoin_spoiled = 1'b1;
  endfunction

  // every hub frame: crc, id, sequence and length, then by type
  function automatic void take_hub_frame();
    hub_cmd_t record;
    frame_type_e ftype;
    logic [31:0] crc;
    if (rx_size < HeaderWords + 1) begin
      tb_fail($sformatf("chan %0d: hub frame of %0d words", Chan, rx_size));
      return;
    end
    crc = rx_crc(rx_size - 1);
    if (rx_words[0][31:24] == FT_STATE_FWD && rx_words[rx_size-1] == ~crc) begin
      take_spoiled_forward();
      return;
    end
    if (crc != rx_words[rx_size-1]) begin
      tb_fail($sformatf("chan %0d: hub frame with bad crc", Chan));
      return;
    end
    ftype = frame_type_e'(rx_words[0][31:24]);
    if (rx_words[0][23:16] != Chan) tb_fail($sformatf("chan %0d: hub frame id %0d", Chan, rx_words[0][23:16]));
    if (rx_words[0][15:0] != 16'(sync_seq)) begin
      tb_fail($sformatf("chan %0d: hub frame seq %0d, expected %0d", Chan, rx_words[0][15:0],
                        16'(sync_seq)));
    end
    sync_seq = rx_words[0][15:0] + 1;
    if (rx_words[2][15:0] + 4 != rx_size) begin
      tb_fail($sformatf("chan %0d: %s frame length field %0d, %0d words", Chan, ftype.name(),
                        rx_words[2][15:0], rx_size));
      return;
    end
    if (ftype != FT_SYNC) begin
      record.chan = Chan;
      record.ftype = ftype;
      record.cycle = rx_words[1];
      record.word0 = (rx_size > 4) ? rx_words[HeaderWords] : 0;
      record.word1 = (rx_size > 5) ? rx_words[HeaderWords+1] : 0;
      record.index = rx_words[2][23:16];
      record.last = rx_words[2][31];
      record.length = rx_words[2][15:0];
      record.first = rx_first;
      record.done = clk_count;
      hub_cmd_push(record);
    end
    case (ftype)
      FT_SYNC: take_sync();
      FT_SNAP_REQ: take_snap_req();
      FT_CREDIT: take_credit();
      FT_START: take_start();
      FT_STATE_FWD: take_forward();
      FT_COMMIT: take_commit();
      FT_ABORT: take_abort();
      FT_LOOP_PAT: take_loop_pattern();
      default: tb_fail($sformatf("chan %0d: unexpected hub frame type %02h", Chan, rx_words[0][31:24]));
    endcase
  endfunction

  // hub link receive side
  always @(posedge clk_i) begin
    if (hub_in_reset || seen_epoch != reset_epoch) begin
      rx_size = 0;
      rx_overflow = 1'b0;
      for (int i = 0; i < SeenCycles; i++) sync_seen_valid[i] = 1'b0;
      for (int i = 0; i < HistoryCycles; i++) hist_valid[i] = 1'b0;
      last_sync_cycle = 0;
      sync_seq = 0;
      seen_epoch = reset_epoch;
      rejoin_active = 1'b0;
      donor_active = 1'b0;
      drop_queued_chunks();
    end else begin
      if (rx_tvalid_i && rx_size == 0 && rx_first == 0) rx_first = clk_count;
      if (rx_tvalid_i && rx_tready_o) begin
        if (rx_size < RxMaxWords) begin
          rx_words[rx_size] = rx_tdata_i;
          rx_size++;
        end else if (!rx_overflow) begin
          rx_overflow = 1'b1;
          tb_fail($sformatf("chan %0d: hub frame longer than %0d words", Chan, RxMaxWords));
        end
        if (rx_tlast_i) begin
          take_hub_frame();
          rx_size = 0;
          rx_overflow = 1'b0;
          rx_first = 0;
        end else if (rx_size == 40 && rx_words[0][31:24] == FT_STATE_FWD &&
                     hold_in_forward[Chan] != 0) begin
          rx_hold_left = hold_in_forward[Chan];
          hold_in_forward[Chan] = 0;
        end
      end
    end
    if (rx_hold_left != 0) rx_hold_left--;
    rx_tready_o <= !sync_hold[Chan] && rx_hold_left == 0 &&
                   ($urandom_range(99, 0) < sync_ready_pct[Chan]);
  end

  // hub link transmit side; sequence and crc are set when the frame starts
  task automatic drive_frame(input tx_job_t job);
    bit gaps;
    logic [31:0] crc;
    gaps = !(job.kind == INJ_CLOSE_BEAT || job.kind == INJ_AFTER_CLOSE || job.kind == INJ_LATE);
    drive_words[0][15:0] = 16'(tx_seq + job.seq_add);
    crc = '1;
    for (int i = 0; i < drive_size - 1; i++) crc = crc32c_next(crc, drive_words[i]);
    drive_words[drive_size-1] = ~crc ^ job.crc_flip;
    tx_seq++;
    for (int i = 0; i < drive_size; i++) begin
      tx_tvalid_o <= 1'b1;
      tx_tdata_o <= drive_words[i];
      tx_tlast_o <= (i == drive_size - 1);
      do @(posedge clk_i); while (!tx_tready_i);
      if (i == job.stall_at) begin
        tx_tvalid_o <= 1'b0;
        repeat (job.stall_len) @(posedge clk_i);
      end else if (gaps && tx_gap_pct[Chan] != 0 && $urandom_range(99, 0) < tx_gap_pct[Chan]) begin
        tx_tvalid_o <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk_i);
      end
    end
    tx_tvalid_o <= 1'b0;
    tx_tlast_o <= 1'b0;
    if (job.is_cycle) frames_sent++;
    else if (drive_words[0][31:24] == FT_STATE) donor_chunks_sent[Chan]++;
  endtask

  // first job whose start has come and that no earlier job of its class holds back, as a
  // position in tx_order
  function automatic int pick_job();
    tx_job_t job;
    bit cycle_blocked;
    bit command_blocked;
    cycle_blocked = 1'b0;
    command_blocked = 1'b0;
    for (int i = 0; i < tx_count; i++) begin
      job = tx_job[tx_order[i]];
      if (job.is_cycle ? cycle_blocked : command_blocked) continue;
      if (clk_count + 1 >= job.start) return i;
      if (job.is_cycle) cycle_blocked = 1'b1;
      else command_blocked = 1'b1;
    end
    return -1;
  endfunction

  initial begin
    tx_job_t job;
    int position;
    int unsigned slot;
    forever begin
      @(posedge clk_i);
      if (tb_done) continue;
      position = pick_job();
      if (position < 0) continue;
      slot = tx_order[position];
      job = tx_job[slot];
      for (int i = 0; i < tx_size[slot]; i++) drive_words[i] = tx_words[slot][i];
      drive_size = tx_size[slot];
      unqueue(position);
      drive_frame(job);
    end
  end

endmodule
