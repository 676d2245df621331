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

  localparam int unsigned StateWords = 64;

  logic [31:0] app_state[StateWords];
  int unsigned tx_seq;
  int unsigned sync_seq;
  int unsigned seen_epoch;
  int unsigned syncs_received;
  int unsigned frames_sent;
  word_q_t rx_frame;

  // status and first agreed word of every good sync frame, by cycle
  logic [31:0] sync_status_seen[int unsigned];
  logic [31:0] sync_agreed0_seen[int unsigned];

  // frames waiting for their send time
  typedef struct {
    int unsigned     cycle;
    inject_e         kind;
    longint unsigned start;
  } tx_job_t;

  tx_job_t tx_jobs[$];
  word_q_t tx_frames[$];

  initial begin
    foreach (app_state[i]) app_state[i] = '0;
    tx_tvalid_o = 1'b0;
    tx_tdata_o = '0;
    tx_tlast_o = 1'b0;
    rx_tready_o = 1'b0;
  end

  function automatic logic [31:0] rotl(logic [31:0] value, int unsigned amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  // application step from own state and the agreed data of the sync frame
  function automatic void app_step(int unsigned cycle, input word_q_t sync);
    logic [31:0] next[StateWords];
    for (int i = 0; i < StateWords; i++) begin
      next[i] = rotl(app_state[i], 5) ^ app_state[(i + 13) % StateWords] ^ mix32(cycle, i) ^
                sync[HeaderWords + 2 + (i * 3) % AgreedWords];
    end
    foreach (app_state[i]) app_state[i] = next[i];
  endfunction

  function automatic logic [63:0] state_hash();
    word_q_t words;
    foreach (app_state[i]) words.push_back(app_state[i]);
    return crc64_words(words);
  endfunction

  function automatic void copy_state_from(input logic [31:0] donor[StateWords]);
    foreach (app_state[i]) app_state[i] = donor[i];
  endfunction

  function automatic void build_cycle_payload(output word_q_t payload, input int unsigned cycle);
    logic [63:0] hash;
    logic [31:0] word;
    logic [15:0] low;
    logic [15:0] high;
    int unsigned point;
    payload.delete();

    // demand
    for (int w = 0; w < DemandWords; w++) begin
      word = ~(app_state[w] & app_state[w + 32] & rotl(app_state[w], 7));
      if (w == demand_flip_word[Chan]) word ^= demand_flip_mask[Chan];
      word |= demand_force_one[Chan][w];
      word &= ~demand_force_zero[Chan][w];
      payload.push_back(word);
    end

    // inputs
    for (int w = 0; w < InputWords; w++) begin
      word = plant_input_word(cycle - input_skew[Chan], w);
      if (w == input_flip_word[Chan]) word ^= input_flip_mask[Chan];
      payload.push_back(word);
    end

    // analog, a small per-channel offset within any band used
    for (int w = 0; w < AnalogWords; w++) begin
      point = 2 * w;
      low = plant_analog(cycle, point) + 16'(Chan);
      high = plant_analog(cycle, point + 1) + 16'(Chan);
      if (analog_force[Chan] && analog_force_point[Chan] == point) low = analog_force_value[Chan];
      if (analog_force[Chan] && analog_force_point[Chan] == point + 1) high = analog_force_value[Chan];
      payload.push_back({high, low});
    end

    hash = state_hash() ^ hash_xor[Chan];
    if (inj_kind[Chan] == INJ_HASH && inj_cycle[Chan] == cycle) hash ^= 64'h1 << (8 * Chan + 3);
    payload.push_back(hash[31:0]);
    payload.push_back(hash[63:32]);
  endfunction

  // cycle frame for one cycle with its injection
  function automatic void queue_cycle_frame(int unsigned cycle);
    word_q_t payload;
    word_q_t frame;
    tx_job_t job;
    inject_e kind;
    longint unsigned tick;
    int unsigned offset;
    kind = (inj_cycle[Chan] == cycle) ? inj_kind[Chan] : INJ_NONE;
    if (silent[Chan] || kind == INJ_MISSING) return;
    build_cycle_payload(payload, cycle);
    build_frame(frame, FT_CYCLE, Chan, tx_seq, cycle, payload);
    case (kind)
      INJ_CRC: frame[frame.size() - 1] ^= 32'h0000_0100;
      INJ_SEQ: begin
        frame[0] = header0(FT_CYCLE, Chan, tx_seq + 3);
        frame[frame.size() - 1] = crc32c_words(frame, frame.size() - 1);
      end
      INJ_CYCLE: begin
        frame[1] = cycle + 1;
        frame[frame.size() - 1] = crc32c_words(frame, frame.size() - 1);
      end
      INJ_LENGTH: begin
        frame[2] = CyclePayloadWords - 1;
        frame[frame.size() - 1] = crc32c_words(frame, frame.size() - 1);
      end
      INJ_ID: begin
        frame[0] = header0(FT_CYCLE, Chan ^ 1, tx_seq);
        frame[frame.size() - 1] = crc32c_words(frame, frame.size() - 1);
      end
      INJ_FTYPE: begin
        frame[0] = header0(frame_type_e'(8'h05), Chan, tx_seq);
        frame[frame.size() - 1] = crc32c_words(frame, frame.size() - 1);
      end
      default: ;
    endcase
    tx_seq++;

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
    job.cycle = cycle;
    job.kind = kind;
    tx_jobs.push_back(job);
    tx_frames.push_back(frame);

    // a second whole frame in the same window
    if (kind == INJ_BABBLE) begin
      build_frame(frame, FT_CYCLE, Chan, tx_seq, cycle, payload);
      tx_seq++;
      job.kind = INJ_NONE;
      job.start = 0;
      tx_jobs.push_back(job);
      tx_frames.push_back(frame);
    end
  endfunction

  // sync frame checks and application step
  function automatic void take_sync(input word_q_t frame);
    int unsigned cycle;
    if (frame.size() < HeaderWords + 1) begin
      tb_fail($sformatf("chan %0d: hub frame of %0d words", Chan, frame.size()));
      return;
    end
    if (crc32c_words(frame, frame.size() - 1) != frame[frame.size() - 1]) begin
      tb_fail($sformatf("chan %0d: hub frame with bad crc", Chan));
      return;
    end
    if (frame[0][31:24] != FT_SYNC) begin
      tb_fail($sformatf("chan %0d: unexpected hub frame type %02h", Chan, frame[0][31:24]));
      return;
    end
    if (frame[0][23:16] != Chan) tb_fail($sformatf("chan %0d: sync id %0d", Chan, frame[0][23:16]));
    if (frame[0][15:0] != 16'(sync_seq)) begin
      tb_fail($sformatf("chan %0d: sync seq %0d, expected %0d", Chan, frame[0][15:0], 16'(sync_seq)));
    end
    sync_seq = frame[0][15:0] + 1;
    if (frame[2] != SyncPayloadWords || frame.size() != SyncFrameWords) begin
      tb_fail($sformatf("chan %0d: sync length field %0d, %0d words", Chan, frame[2], frame.size()));
      return;
    end
    cycle = frame[1];
    syncs_received++;
    sync_status_seen[cycle] = frame[HeaderWords];
    sync_agreed0_seen[cycle] = frame[HeaderWords+2];
    app_step(cycle, frame);
    queue_cycle_frame(cycle);
  endfunction

  // hub link receive side
  always @(posedge clk_i) begin
    if (hub_in_reset || seen_epoch != reset_epoch) begin
      rx_frame.delete();
      sync_status_seen.delete();
      sync_agreed0_seen.delete();
      sync_seq = 0;
      seen_epoch = reset_epoch;
    end else if (rx_tvalid_i && rx_tready_o) begin
      rx_frame.push_back(rx_tdata_i);
      if (rx_tlast_i) begin
        take_sync(rx_frame);
        rx_frame.delete();
      end
    end
    rx_tready_o <= !sync_hold[Chan] && ($urandom_range(99, 0) < sync_ready_pct[Chan]);
  end

  // hub link transmit side
  task automatic drive_frame(input word_q_t frame, input inject_e kind);
    int unsigned stall_at;
    int unsigned stall_len;
    bit gaps;
    stall_at = '1;
    stall_len = 0;
    gaps = !(kind inside {INJ_CLOSE_BEAT, INJ_AFTER_CLOSE, INJ_LATE});
    if (kind == INJ_STALL) begin
      stall_at = 100;
      stall_len = 1000;
    end else if (kind == INJ_STALL_LATE) begin
      stall_at = 100;
      stall_len = 4000;
    end
    for (int i = 0; i < frame.size(); i++) begin
      tx_tvalid_o <= 1'b1;
      tx_tdata_o <= frame[i];
      tx_tlast_o <= (i == frame.size() - 1);
      do @(posedge clk_i); while (!tx_tready_i);
      if (i == stall_at) begin
        tx_tvalid_o <= 1'b0;
        repeat (stall_len) @(posedge clk_i);
      end else if (gaps && tx_gap_pct[Chan] != 0 && $urandom_range(99, 0) < tx_gap_pct[Chan]) begin
        tx_tvalid_o <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk_i);
      end
    end
    tx_tvalid_o <= 1'b0;
    tx_tlast_o <= 1'b0;
    frames_sent++;
  endtask

  initial begin
    tx_job_t job;
    word_q_t frame;
    forever begin
      @(posedge clk_i);
      if (tx_jobs.size() == 0) continue;
      job = tx_jobs.pop_front();
      frame = tx_frames.pop_front();

      // drive one clock ahead so that the first beat transfers at the start clock
      while (clk_count + 1 < job.start && !tb_done) @(posedge clk_i);
      drive_frame(frame, job.kind);
    end
  end

endmodule
