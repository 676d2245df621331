module tb_out_ctrl;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h0C7_0001;
  localparam int unsigned FrameLen = 38;
  localparam int unsigned ImageBeat = 5;
  localparam int unsigned TripLatencyLimit = 63;
  localparam longint unsigned WatchdogClocks = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // stimulus
  logic vote_start = 1'b0;
  logic [31:0] eval_cycle = '0;
  logic vote_a_valid = 1'b0;
  vote_out_t vote_a = '0;
  logic vote_b_valid = 1'b1;
  vote_out_t vote_b = '1;
  logic tripped = 1'b1;
  logic trip_new = 1'b0;
  pulse_cmd_t pulse_cmd = '0;
  pair_role_e out_role = ROLE_ALONE;
  logic side = 1'b0;
  logic [PairEpochWidth-1:0] epoch = '0;
  logic primary_valid = 1'b0;
  pulse_cmd_t primary_pulse = '0;
  logic job_pulse_arm = 1'b0;
  pulse_cmd_t job_pulse = '0;
  logic m_tready = 1'b1;
  logic s_tvalid = 1'b0;
  logic [31:0] s_tdata = '0;
  logic s_tlast = 1'b0;

  // results
  logic pulse_cmd_taken;
  pulse_cmd_t cycle_pulse;
  logic m_tvalid;
  logic [31:0] m_tdata;
  logic m_tlast;
  logic s_tready;
  logic vote_done;
  logic frame_start;
  logic frame_end;
  logic frame_end_tripflag;
  logic trip_frame_accepted;
  logic [NumGroups-1:0] readback_alarm;
  logic [15:0] readback_faults;
  pulse_result_t pulse_result;
  logic [31:0] output_frames;
  logic [31:0] payload_crc;
  logic readback_good;
  logic [31:0] readback_cycle;
  logic readback_checked;
  logic readback_fault;
  logic job_pulse_taken;
  logic job_pulse_done;
  job_result_e job_pulse_result;
  logic event_valid;
  event_req_t event_out;

  ery_out_ctrl dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .vote_start_i         (vote_start),
      .eval_cycle_i         (eval_cycle),
      .vote_a_valid_i       (vote_a_valid),
      .vote_a_i             (vote_a),
      .vote_b_valid_i       (vote_b_valid),
      .vote_b_i             (vote_b),
      .tripped_i            (tripped),
      .trip_new_i           (trip_new),
      .out_role_i           (out_role),
      .side_i               (side),
      .epoch_i              (epoch),
      .primary_valid_i      (primary_valid),
      .primary_pulse_i      (primary_pulse),
      .pulse_cmd_i          (pulse_cmd),
      .pulse_cmd_taken_o    (pulse_cmd_taken),
      .job_pulse_arm_i      (job_pulse_arm),
      .job_pulse_i          (job_pulse),
      .job_pulse_taken_o    (job_pulse_taken),
      .job_pulse_done_o     (job_pulse_done),
      .job_pulse_result_o   (job_pulse_result),
      .cycle_pulse_o        (cycle_pulse),
      .m_tvalid_o           (m_tvalid),
      .m_tready_i           (m_tready),
      .m_tdata_o            (m_tdata),
      .m_tlast_o            (m_tlast),
      .s_tvalid_i           (s_tvalid),
      .s_tready_o           (s_tready),
      .s_tdata_i            (s_tdata),
      .s_tlast_i            (s_tlast),
      .vote_done_o          (vote_done),
      .frame_start_o        (frame_start),
      .frame_end_o          (frame_end),
      .frame_end_tripflag_o (frame_end_tripflag),
      .trip_frame_accepted_o(trip_frame_accepted),
      .readback_alarm_o     (readback_alarm),
      .readback_faults_o    (readback_faults),
      .pulse_result_o       (pulse_result),
      .output_frames_o      (output_frames),
      .payload_crc_o        (payload_crc),
      .readback_good_o      (readback_good),
      .readback_cycle_o     (readback_cycle),
      .readback_checked_o   (readback_checked),
      .readback_fault_o     (readback_fault),
      .event_valid_o        (event_valid),
      .event_o              (event_out)
  );

  int errors = 0;
  int unsigned seed_value = Seed;
  longint unsigned cycles = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycles, msg);
  endtask

  // CRC-32C, byte at a time
  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [31:0] word);
    for (int b = 0; b < 4; b++) begin
      crc = crc ^ {24'h0, word[8*b+:8]};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // CRC of the first words of one of the word queues, the queue picked by number
  localparam int QBeats = 0;
  localparam int QReadback = 1;
  localparam int QAnswer = 2;

  logic [31:0] beats[$];
  logic [31:0] rx_words[$];
  logic [31:0] rb_words[$];

  function automatic logic [31:0] crc_frame(int queue, int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      case (queue)
        QBeats: crc = crc_bytes(crc, beats[i]);
        QReadback: crc = crc_bytes(crc, rx_words[i]);
        default: crc = crc_bytes(crc, rb_words[i]);
      endcase
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] crc_payload();
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = HeaderWords; i < FrameLen - 1; i++) begin
      crc = crc_bytes(crc, beats[i]);
    end
    return ~crc;
  endfunction

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  // --------------------------------------------------------------------------------------------
  // reference model, updated on every clock edge from the values seen before it

  // vote pass, with the image as recorded, which a trip zeroes at once
  logic [31:0] image_m[NumGroups];
  logic [31:0] recorded_m[NumGroups];
  logic [NumGroups-1:0] trip_due_m;
  longint unsigned trip_due_from;
  int store_index;
  bit pass_tripped;
  bit vote_done_due;
  bit change_due;
  logic [5:0] change_aux;
  logic [31:0] change_data;

  // frame requests
  bit trip_pending;
  bit cycle_pending;
  logic [31:0] pending_cycle;
  bit load_flag_prev;

  // pulse command of a diagnostics job
  typedef enum int {
    JOB_IDLE,
    JOB_ARMED,
    JOB_FRAME,
    JOB_READBACK
  } job_state_e;
  job_state_e job_state;
  longint unsigned job_armed_from;
  pulse_cmd_t job_cmd_m;
  bit frame_job;
  bit job_done_next;
  job_result_e job_result_next;
  bit job_done_now;
  job_result_e job_result_now;
  bit vote_done_prev;
  bit rb_good_now;
  logic [31:0] rb_flags_now;
  int job_results[4];
  pair_role_e role_prev;
  logic side_prev;
  logic [PairEpochWidth-1:0] epoch_prev;

  // pulse test chosen at the vote pass start and held for the frame of that pass
  pulse_cmd_t choice_m;
  bit choice_job_m;
  bit choice_primary_m;
  bit taken_next;
  pulse_cmd_t start_port_m;
  longint unsigned start_port_time;
  pulse_cmd_t last_frame_pulse;
  logic [31:0] eval_prev;
  longint unsigned last_trip_time;
  longint unsigned last_vote_start;
  longint unsigned trip_latency_max;
  bit check_latency;

  // current frame on the bus
  bit open;
  bit last_shown;
  bit held;
  int rst_age;
  bit is_trip;
  bit frame_flag;
  pulse_cmd_t frame_pulse;
  pair_role_e frame_role;
  bit frame_side;
  logic [PairEpochWidth-1:0] frame_epoch;
  logic [31:0] frame_cycle;
  int presented;
  int cut_len;
  longint unsigned frame_load_time;
  logic [31:0] prev_data;
  bit prev_last;
  logic [15:0] seq_m;

  // last frame sent whole
  longint unsigned last_load_time;
  logic [31:0] frames_m;
  bit accepted_m;

  // Readback bases, indexed by trip flag: the last frame sent whole with that flag. Only the
  // basis without the flag has an image, a pulse test and a pair check, and its image is the one
  // that frame carried.
  bit basis_valid[2];
  logic [31:0] basis_cycle[2];
  bit basis_per_cycle[2];
  longint unsigned basis_done_time[2];
  bit basis_pulse;
  logic [GroupWidth-1:0] basis_group;
  bit basis_standby;
  logic [NumGroups-1:0] basis_unchanged;
  logic [31:0] basis_image[NumGroups];

  // pairing: payload CRC, groups changed since the end beat of the last per-cycle frame was
  // generated, the unchanged groups of the frame whose end beat is on the bus, and the pair
  // readback check
  logic [31:0] payload_crc_m;
  logic [NumGroups-1:0] changed_m;
  bit prev_flag_m;
  logic [NumGroups-1:0] built_unchanged_m;
  bit pair_good_due;
  bit pair_checked_due;
  bit pair_fault_due;
  logic [31:0] pair_cycle_m;
  int pair_checks;
  int pair_faults;
  int standby_frames;
  int primary_pulse_frames;

  // readback
  longint unsigned rx_first_time;
  logic [NumGroups-1:0] alarm_m;
  logic [15:0] faults_m;
  pulse_result_t pulse_m;
  logic [NumGroups-1:0] rb_pending_m;
  logic [NumGroups-1:0] rb_set_prev;
  logic [NumGroups-1:0] rb_set_now;
  logic [31:0] rb_cycle_m;
  int good_readbacks;
  int bad_readbacks;
  int whole_frames;
  int cut_frames;
  int trip_frames;
  int reset_frames;
  bit reset_frame_due;
  int out_change_events;
  int trip_change_events;
  int readback_events;
  int rb_event_group;
  logic [31:0] rb_event_cycle;
  longint unsigned job_seen_time;
  job_result_e job_seen_result;

  // whole frames for the output module model, one entry per frame in each queue
  logic [31:0] answer_cycle[$];
  logic [1:0] answer_flags[$];
  logic [NumGroups*32-1:0] answer_image[$];

  task automatic model_reset();
    for (int g = 0; g < NumGroups; g++) begin
      image_m[g]     = '0;
      recorded_m[g]  = '0;
      basis_image[g] = '0;
    end
    trip_due_m      = '0;
    store_index     = NumGroups;
    job_state       = JOB_IDLE;
    frame_job       = 1'b0;
    job_done_next   = 1'b0;
    vote_done_prev  = 1'b0;
    pass_tripped    = 1'b0;
    vote_done_due   = 1'b0;
    change_due      = 1'b0;
    trip_pending    = 1'b1;
    reset_frame_due = 1'b1;
    cycle_pending   = 1'b0;
    pending_cycle   = '0;
    load_flag_prev  = 1'b0;
    eval_prev       = '0;
    last_trip_time  = cycles;
    last_vote_start = 0;
    open            = 1'b0;
    last_shown      = 1'b0;
    held            = 1'b0;
    rst_age         = 0;
    beats.delete();
    cut_len            = 0;
    seq_m              = '0;
    basis_valid[0]     = 1'b0;
    basis_valid[1]     = 1'b0;
    frames_m           = '0;
    accepted_m         = 1'b0;
    payload_crc_m      = '0;
    changed_m          = '0;
    prev_flag_m        = 1'b1;
    built_unchanged_m  = '0;
    basis_standby      = 1'b0;
    basis_unchanged    = '0;
    pair_good_due      = 1'b0;
    pair_checked_due   = 1'b0;
    pair_fault_due     = 1'b0;
    pair_cycle_m       = '0;
    role_prev          = ROLE_ALONE;
    side_prev          = 1'b0;
    epoch_prev         = '0;
    choice_m           = '0;
    choice_job_m       = 1'b0;
    choice_primary_m   = 1'b0;
    taken_next         = 1'b0;
    start_port_m       = '0;
    start_port_time    = 0;
    last_frame_pulse   = '0;
    rx_words.delete();
    alarm_m      = '0;
    faults_m     = '0;
    pulse_m      = '0;
    rb_pending_m = '0;
    rb_set_prev  = '0;
    rb_set_now   = '0;
    rb_cycle_m   = '0;
    answer_cycle.delete();
    answer_flags.delete();
    answer_image.delete();
  endtask

  function automatic bit agree(logic a_valid, vote_out_t a, logic b_valid, vote_out_t b, int index);
    return a_valid && !b_valid && (a.group == ~b.group) && (a.last == !b.last) &&
        (int'(a.group) == index) && (a.last == (index == NumGroups - 1));
  endfunction

  task automatic check_whole_frame();
    logic [31:0] flags_word;
    if (beats.size() != FrameLen) begin
      fail($sformatf("frame of %0d words without a cut", beats.size()));
      return;
    end
    if (beats[FrameLen-1] != crc_frame(QBeats, FrameLen - 1)) begin
      fail($sformatf(
           "frame CRC %08x, expected %08x", beats[FrameLen-1], crc_frame(QBeats, FrameLen - 1)));
    end
    if (beats[1] != frame_cycle) begin
      fail($sformatf("frame cycle %0d, expected %0d", beats[1], frame_cycle));
    end
    if (beats[2] != {5'h0, frame_side, frame_role, 24'd34}) begin
      fail($sformatf("length word %08x", beats[2]));
    end
    flags_word = '0;
    flags_word[31:16] = frame_epoch;
    flags_word[0] = frame_flag;
    flags_word[1] = frame_pulse.valid;
    flags_word[12:8] = frame_pulse.valid ? frame_pulse.group : '0;
    if (beats[3] != flags_word) begin
      fail($sformatf("flags word %08x, expected %08x", beats[3], flags_word));
    end
    if (beats[4] != (frame_pulse.valid ? frame_pulse.mask : '0)) begin
      fail($sformatf("pulse mask %08x, expected %08x", beats[4], frame_pulse.mask));
    end
  endtask

  task automatic answer_push();
    logic [NumGroups*32-1:0] image;
    for (int g = 0; g < NumGroups; g++) begin
      image[32*g+:32] = beats[ImageBeat+g];
    end
    answer_cycle.push_back(frame_cycle);
    answer_flags.push_back({frame_pulse.valid, frame_flag});
    answer_image.push_back(image);
  endtask

  task automatic close_frame();
    logic [31:0] flags;
    if (reset_frame_due) begin
      reset_frame_due = 1'b0;
      reset_frames++;
      if (cut_len != 0 || !is_trip) begin
        fail("first frame after reset is not a whole trip frame");
      end
    end
    if (cut_len != 0) begin
      cut_frames++;
      if (beats.size() != cut_len) begin
        fail($sformatf("cut frame of %0d words, expected %0d", beats.size(), cut_len));
      end
      if (beats[beats.size()-1] != '0) begin
        fail("cut beat carries data");
      end
    end else begin
      check_whole_frame();
      whole_frames++;
      if (is_trip) begin
        trip_frames++;
      end
      flags = beats[3];
      last_frame_pulse.valid = flags[1];
      last_frame_pulse.group = flags[12:8];
      last_frame_pulse.mask  = beats[4];
      last_load_time = frame_load_time;
      basis_valid[frame_flag]     = 1'b1;
      basis_cycle[frame_flag]     = frame_cycle;
      basis_per_cycle[frame_flag] = !is_trip;
      basis_done_time[frame_flag] = cycles;
      if (!frame_flag) begin
        basis_pulse     = frame_pulse.valid;
        basis_group     = frame_pulse.group;
        basis_standby   = frame_role == ROLE_STANDBY;
        basis_unchanged = built_unchanged_m;
        for (int g = 0; g < NumGroups; g++) begin
          basis_image[g] = beats[ImageBeat+g];
        end
      end
      if (!is_trip) begin
        payload_crc_m = crc_payload();
      end
      if (frame_role == ROLE_STANDBY) begin
        standby_frames++;
      end
      if (frames_m != '1) begin
        frames_m++;
      end
      answer_push();
    end
    if (payload_crc != payload_crc_m) begin
      fail($sformatf("payload CRC %08x, expected %08x", payload_crc, payload_crc_m));
    end
    open = 1'b0;
    last_shown = 1'b0;
    beats.delete();
    cut_len = 0;
  endtask

  // readback frame ended on this clock, judged against the last frame sent whole that has its
  // trip flag
  task automatic judge_readback();
    bit good;
    bit flag;
    bit moved;
    logic [NumGroups-1:0] mismatch;
    logic [31:0] header;
    logic [31:0] length;
    logic [31:0] flags;
    int n;
    n = rx_words.size();
    header = rx_words[0];
    length = (n > 2) ? rx_words[2] : '0;
    flags = (n > 3) ? rx_words[3] : '0;
    flag = flags[0];

    // The zero image is the same for every cycle, so only a frame without the trip flag sent
    // whole during the reception moves its basis.
    moved = !flag && basis_valid[0] && (basis_done_time[0] >= rx_first_time);
    good = (n == FrameLen) && (rx_words[n-1] == crc_frame(QReadback, n - 1)) &&
        (header[31:24] == 8'h22) && (length[15:0] == 16'd34) && basis_valid[flag] &&
        (rx_words[1] == basis_cycle[flag]) && !moved;
    if (!good) begin
      bad_readbacks++;
      if (faults_m != '1) begin
        faults_m++;
      end
      return;
    end
    good_readbacks++;
    rb_good_now = 1'b1;
    rb_flags_now = flags;
    mismatch = '0;
    for (int g = 0; g < NumGroups; g++) begin
      mismatch[g] = rx_words[ImageBeat+g] != (flag ? 32'h0 : basis_image[g]);
    end
    alarm_m       = mismatch;
    rb_pending_m  = rb_pending_m | mismatch;
    rb_set_now    = mismatch;
    rb_cycle_m    = rx_words[1];
    pair_cycle_m  = rx_words[1];
    pair_good_due = basis_per_cycle[flag];
    if (!flag && basis_standby) begin
      pair_checked_due = 1'b1;
      pair_checks++;
      for (int g = 0; g < NumGroups; g++) begin
        if (basis_unchanged[g] && !(basis_pulse && int'(basis_group) == g) &&
            (basis_image[g] & ~rx_words[ImageBeat+g]) != '0) begin
          pair_fault_due = 1'b1;
        end
      end
      if (pair_fault_due) begin
        pair_faults++;
      end
    end
    if (!flag && basis_pulse && !basis_standby) begin
      pulse_m.valid     = flags[1];
      pulse_m.pass      = flags[2];
      pulse_m.group     = basis_group;
      pulse_m.fail_mask = rx_words[4];
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit new_beat;
      bit transfer;
      bit whole_end;
      job_result_e result_seen;
      bit exp_taken;
      bit exp_job_taken;
      bit store_now;
      logic [31:0] store_value;

      // outputs driven by registers match the model of the previous clock
      if (output_frames != frames_m) begin
        fail($sformatf("output_frames %0d, expected %0d", output_frames, frames_m));
      end
      if (trip_frame_accepted != accepted_m) begin
        fail($sformatf("trip_frame_accepted %0b, expected %0b", trip_frame_accepted, accepted_m));
      end
      if (readback_alarm != alarm_m) begin
        fail($sformatf("readback_alarm %08x, expected %08x", readback_alarm, alarm_m));
      end
      if (readback_faults != faults_m) begin
        fail($sformatf("readback_faults %0d, expected %0d", readback_faults, faults_m));
      end
      if (pulse_result != pulse_m) begin
        fail($sformatf("pulse_result %p, expected %p", pulse_result, pulse_m));
      end
      if (readback_good != pair_good_due || readback_checked != pair_checked_due ||
          readback_fault != pair_fault_due || readback_cycle != pair_cycle_m) begin
        fail($sformatf(
             "pair readback good %0b checked %0b fault %0b cycle %0d, expected %0b %0b %0b %0d",
             readback_good,
             readback_checked,
             readback_fault,
             readback_cycle,
             pair_good_due,
             pair_checked_due,
             pair_fault_due,
             pair_cycle_m
             ));
      end
      pair_good_due    = 1'b0;
      pair_checked_due = 1'b0;
      pair_fault_due   = 1'b0;
      if (vote_done != vote_done_due) begin
        fail($sformatf("vote_done %0b, expected %0b", vote_done, vote_done_due));
      end
      if (!s_tready && rst_age > 0) begin
        fail("readback tready low outside reset");
      end
      rst_age++;
      rb_set_now = '0;

      // events
      if (change_due) begin
        if (!event_valid || event_out.etype != EV_OUT_CHANGE || event_out.aux != change_aux ||
            event_out.data != change_data) begin
          fail($sformatf("missing output change event for group %0d", change_aux));
        end else begin
          out_change_events++;
        end
      end else if (event_valid) begin
        if (event_out.etype == EV_OUT_CHANGE) begin
          if (event_out.aux[5] || !trip_due_m[event_out.aux[GroupWidth-1:0]] ||
              event_out.data != '0) begin
            fail($sformatf(
                 "unexpected output change event group %0d data %08x", event_out.aux, event_out.data
                 ));
          end else begin
            trip_due_m[event_out.aux[GroupWidth-1:0]] = 1'b0;
            trip_change_events++;
          end
        end else if (event_out.etype == EV_READBACK) begin
          if (!rb_pending_m[event_out.aux[GroupWidth-1:0]] || event_out.aux[5] ||
              event_out.data != rb_cycle_m) begin
            fail($sformatf("unexpected readback event group %0d", event_out.aux));
          end
          // a group set again in the clock it was emitted stays pending, as the set wins
          if (!rb_set_prev[event_out.aux[GroupWidth-1:0]]) begin
            rb_pending_m[event_out.aux[GroupWidth-1:0]] = 1'b0;
          end
          readback_events++;
          rb_event_group = int'(event_out.aux);
          rb_event_cycle = event_out.data;
        end else begin
          fail($sformatf("unexpected event type %0d", event_out.etype));
        end
      end

      // output stream hold rule
      if (held && (!m_tvalid || m_tdata != prev_data || m_tlast != prev_last)) begin
        fail("output beat changed before it was taken");
      end
      new_beat = m_tvalid && !held;
      transfer = m_tvalid && m_tready;
      whole_end = 1'b0;
      exp_taken = taken_next;
      taken_next = 1'b0;
      exp_job_taken = 1'b0;
      job_done_now = job_done_next;
      job_result_now = job_result_next;
      job_done_next = 1'b0;
      rb_good_now = 1'b0;

      if (new_beat && !open) begin
        open = 1'b1;
        presented = 0;
        cut_len = 0;
        frame_load_time = cycles - 1;
        frame_role = role_prev;
        frame_side = side_prev && role_prev != ROLE_ALONE;
        frame_epoch = epoch_prev;
        if (trip_pending) begin
          is_trip = 1'b1;
          trip_pending = 1'b0;
          frame_cycle = eval_prev;
          frame_flag = 1'b1;
          frame_pulse = '0;
          if (check_latency && (cycles - last_trip_time > longint'(TripLatencyLimit))) begin
            fail($sformatf("trip frame offered %0d clocks after the trip", cycles - last_trip_time
                 ));
          end
          if (check_latency && cycles - last_trip_time > trip_latency_max) begin
            trip_latency_max = cycles - last_trip_time;
          end
        end else if (cycle_pending) begin
          is_trip = 1'b0;
          cycle_pending = 1'b0;
          frame_cycle = pending_cycle;
          frame_flag = load_flag_prev;
          frame_pulse = frame_flag ? '0 : choice_m;
          frame_job = 1'b0;
          if (frame_pulse.valid && choice_primary_m) begin
            primary_pulse_frames++;
          end

          // a job chosen at the pass start goes unless the frame carries the trip flag
          if (job_state == JOB_ARMED && choice_job_m) begin
            if (frame_flag) begin
              job_state      = JOB_IDLE;
              job_done_now   = 1'b1;
              job_result_now = JR_NOT_RUN;
            end else begin
              frame_pulse   = job_cmd_m;
              frame_job     = 1'b1;
              exp_job_taken = 1'b1;
              job_state     = JOB_FRAME;
            end
          end
          choice_job_m = 1'b0;
        end else begin
          fail("frame with no request");
          is_trip = 1'b0;
          frame_flag = 1'b0;
          frame_pulse = '0;
        end
        if (m_tdata != {8'h21, 8'h00, seq_m}) begin
          fail($sformatf("header %08x, expected %08x", m_tdata, {8'h21, 8'h00, seq_m}));
        end
        seq_m++;
      end
      if (frame_start != (new_beat && presented == 0 && open && !is_trip)) begin
        fail($sformatf("frame_start %0b", frame_start));
      end
      if (job_state == JOB_ARMED && cycles - 1 >= job_armed_from && vote_done_prev &&
          !choice_job_m && !job_done_now) begin
        job_state      = JOB_IDLE;
        job_done_now   = 1'b1;
        job_result_now = JR_NOT_RUN;
      end
      if (job_pulse_taken != exp_job_taken) begin
        fail($sformatf("job_pulse_taken %0b, expected %0b", job_pulse_taken, exp_job_taken));
      end
      // a port-driven enum has no name() in Icarus
      result_seen = job_pulse_result;
      if (job_pulse_done != job_done_now ||
          (job_done_now && job_pulse_result != job_result_now)) begin
        fail($sformatf(
             "job pulse answer %0b %s, expected %0b %s",
             job_pulse_done,
             result_seen.name(),
             job_done_now,
             job_result_now.name()
             ));
      end
      if (job_done_now) begin
        job_results[int'(job_result_now)]++;
      end
      if (job_pulse_done) begin
        job_seen_time   = cycles;
        job_seen_result = result_seen;
      end
      if (pulse_cmd_taken != exp_taken) begin
        fail($sformatf("pulse_cmd_taken %0b, expected %0b", pulse_cmd_taken, exp_taken));
      end

      if (new_beat && open) begin
        // image words are checked when offered, before a later pass can touch the model
        if (presented >= ImageBeat && presented < FrameLen - 1 &&
            !(cut_len != 0 && presented == cut_len - 1)) begin
          logic [31:0] expected;
          expected = frame_flag ? 32'h0 : image_m[presented-ImageBeat];
          if (m_tdata != expected) begin
            fail($sformatf(
                 "image word %0d is %08x, expected %08x", presented - ImageBeat, m_tdata, expected
                 ));
          end
        end
        if (m_tlast && cut_len == 0 && presented != FrameLen - 1) begin
          fail($sformatf("tlast on word %0d without a cut", presented));
        end
        if (m_tlast) begin
          last_shown = 1'b1;
        end

        // The end beat of a per-cycle frame shows on the bus the clock after it is generated,
        // and the clear comes ahead of the store of this clock. A store on the clock of the
        // generation can only follow a frame with the trip flag, which leaves the next frame no
        // unchanged group anyway.
        if (m_tlast && cut_len == 0 && !is_trip) begin
          built_unchanged_m = prev_flag_m ? '0 : ~changed_m;
          changed_m         = '0;
          prev_flag_m       = frame_flag;
        end
        presented++;
      end

      // readback frames end before output frames so that a frame completing in the same
      // clock is not yet the basis
      if (s_tvalid && s_tready) begin
        if (rx_words.size() == 0) begin
          rx_first_time = cycles;
        end
        rx_words.push_back(s_tdata);
        if (s_tlast) begin
          judge_readback();
          // only a readback without the trip flag can answer the pulse frame
          if (rb_good_now && !rb_flags_now[0] && job_state == JOB_READBACK) begin
            job_state     = JOB_IDLE;
            job_done_next = 1'b1;
            if (rb_flags_now[1] && rb_flags_now[2]) job_result_next = JR_PASS;
            else job_result_next = JR_FAIL;
          end
          rx_words.delete();
        end
      end

      if (transfer && open) begin
        beats.push_back(m_tdata);
        if (m_tlast) begin
          whole_end = cut_len == 0;
          if (whole_end && job_state == JOB_FRAME) begin
            job_state = JOB_READBACK;
          end else if (whole_end && job_state == JOB_READBACK && !job_done_next) begin
            job_state       = JOB_IDLE;
            job_done_next   = 1'b1;
            job_result_next = JR_FAIL;
          end
          if (whole_end && is_trip) begin
            accepted_m = 1'b1;
          end
          if (frame_end != (whole_end && !is_trip) ||
              (frame_end && frame_end_tripflag != frame_flag)) begin
            fail("frame_end does not match the frame");
          end
          close_frame();
        end else if (frame_end) begin
          fail("frame_end mid frame");
        end
      end else if (frame_end) begin
        fail("frame_end without a transfer");
      end

      // a new cause or a new pass cuts the open frame after the beat on the bus
      if (open && !last_shown && cut_len == 0 && (trip_new || (vote_start && !is_trip))) begin
        if (job_state == JOB_FRAME) begin
          job_state       = JOB_IDLE;
          job_done_next   = 1'b1;
          job_result_next = JR_NOT_RUN;
        end
        cut_len = beats.size() + ((m_tvalid && !transfer) ? 1 : 0) + 1;
        if (transfer && !m_tlast) begin
          cut_len = beats.size() + 1;
        end
      end

      // requests
      if (trip_new) begin
        trip_pending = 1'b1;
        accepted_m = 1'b0;
        last_trip_time = cycles;
      end
      load_flag_prev = tripped || (pass_tripped && !vote_start);

      // The choice comes first: the primary's test, the software command, the armed job. The
      // port gives it on the pass start clock, and a job that is not chosen is not run.
      if (vote_start) begin
        bit job_armed_now;
        job_armed_now    = job_state == JOB_ARMED && cycles >= job_armed_from;
        choice_m         = '0;
        choice_job_m     = 1'b0;
        choice_primary_m = 1'b0;
        if (!tripped) begin
          if (primary_valid) begin
            choice_m         = primary_pulse.valid ? primary_pulse : '0;
            choice_primary_m = 1'b1;
          end else if (pulse_cmd.valid) begin
            choice_m   = pulse_cmd;
            taken_next = 1'b1;
          end else if (job_armed_now) begin
            choice_m     = job_cmd_m;
            choice_job_m = 1'b1;
          end
        end
        if (job_armed_now && !choice_job_m) begin
          job_state       = JOB_IDLE;
          job_done_next   = 1'b1;
          job_result_next = JR_NOT_RUN;
        end
      end
      if (vote_start) begin
        start_port_m    = cycle_pulse;
        start_port_time = cycles;
      end
      if (cycle_pulse != choice_m) begin
        fail($sformatf("pulse test port %p, expected %p", cycle_pulse, choice_m));
      end
      if (vote_start) begin
        cycle_pending   = 1'b1;
        pending_cycle   = eval_cycle;
        store_index     = 0;
        pass_tripped    = tripped;
        last_vote_start = cycles;
      end
      // a pass that starts before the job's frame is sent whole and does not cut it also fails
      if (vote_start && (job_state == JOB_FRAME || job_state == JOB_READBACK) && !job_done_next)
          begin
        job_state       = JOB_IDLE;
        job_done_next   = 1'b1;
        job_result_next = JR_FAIL;
      end
      if (job_pulse_arm) begin
        if (job_state != JOB_IDLE || job_done_next) begin
          fail("job pulse armed while busy");
        end
        job_state       = JOB_ARMED;
        job_armed_from  = cycles + 1;
        job_cmd_m       = job_pulse;
        job_cmd_m.valid = 1'b1;
      end
      vote_done_prev = vote_done;
      eval_prev = eval_cycle;
      role_prev = out_role;
      side_prev = side;
      epoch_prev = epoch;

      // vote words
      store_now = !vote_start && store_index < NumGroups && (vote_a_valid || !vote_b_valid);
      vote_done_due = 1'b0;
      change_due = 1'b0;
      if (store_now) begin
        bit blocked;
        blocked = tripped || pass_tripped;
        store_value = (agree(vote_a_valid, vote_a, vote_b_valid, vote_b, store_index) && !blocked) ?
            (vote_a.energize & ~vote_b.energize) : '0;
        if (store_value != image_m[store_index]) begin
          changed_m[store_index] = 1'b1;
        end
        if (store_value != recorded_m[store_index]) begin
          change_due  = 1'b1;
          change_aux  = 6'(store_index);
          change_data = store_value;
        end
        image_m[store_index] = store_value;
        recorded_m[store_index] = store_value;
        store_index++;
        vote_done_due = store_index == NumGroups;
      end
      if (!vote_start) begin
        pass_tripped = pass_tripped || tripped;
      end

      // every group the trip zeroes offers its change within the trip limit
      if (tripped) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (recorded_m[g] != '0) begin
            if (trip_due_m == '0) begin
              trip_due_from = cycles;
            end
            trip_due_m[g] = 1'b1;
            recorded_m[g] = '0;
          end
        end
      end
      if (trip_due_m != '0 && cycles - trip_due_from > longint'(TripLatencyLimit)) begin
        fail($sformatf("trip changes of groups %08x not offered in time", trip_due_m));
        trip_due_m = '0;
      end

      held = m_tvalid && !m_tready;
      prev_data = m_tdata;
      prev_last = m_tlast;
      rb_set_prev = rb_set_now;
    end
    cycles++;
  end

  // --------------------------------------------------------------------------------------------
  // drivers

  int ready_mode = 0;
  bit ready_hold = 1'b0;
  int answer_rate = 85;
  int fault_rate = 15;
  int flip_rate = 20;
  bit answering = 1'b1;
  bit answer_busy = 1'b0;

  // output module backpressure, applied after the stimulus of the same clock
  always @(posedge clk) begin
    #2;
    if (ready_hold) begin
      m_tready <= 1'b0;
    end else begin
      case (ready_mode)
        0: m_tready <= 1'b1;
        1: m_tready <= ($urandom_range(99) < 50);
        2: m_tready <= ($urandom_range(99) < 85);
        default: m_tready <= ($urandom_range(99) < 10);
      endcase
    end
  end

  // pairing fields that wander, applied after the stimulus of the same clock
  bit pair_wander = 1'b0;
  int dut_checks = 0;
  int dut_faults = 0;

  always @(posedge clk) begin
    if (rst_n && readback_checked) dut_checks++;
    if (rst_n && readback_fault) dut_faults++;
    #3;
    if (pair_wander && $urandom_range(99) < 2) begin
      out_role <= pair_role_e'($urandom_range(2));
      side     <= 1'($urandom);
      epoch    <= PairEpochWidth'($urandom);
    end
  end

  // pulse command register model, the armed bit clears when taken
  always @(posedge clk) begin
    if (pulse_cmd_taken) begin
      #1;
      pulse_cmd.valid <= 1'b0;
    end
  end

  task automatic send_readback(int gap_rate);
    int draw;
    for (int i = 0; i < rb_words.size(); i++) begin
      draw = int'($urandom_range(99));
      while (draw < gap_rate) begin
        s_tvalid <= 1'b0;
        @(posedge clk);
        #1;
        draw = int'($urandom_range(99));
      end
      s_tvalid <= 1'b1;
      s_tdata  <= rb_words[i];
      s_tlast  <= (i == rb_words.size() - 1);
      @(posedge clk);
      #1;
    end
    s_tvalid <= 1'b0;
    s_tlast  <= 1'b0;
  endtask

  task automatic build_readback(logic [31:0] cycle, logic [1:0] flags,
                                logic [NumGroups*32-1:0] image, int fault);
    rb_words.delete();
    rb_words.push_back({(fault == 1) ? 8'h21 : 8'h22, 8'h00, cycle[15:0]});
    rb_words.push_back(cycle);
    rb_words.push_back(32'd34);
    rb_words.push_back({29'h0, ($urandom_range(1) == 1), flags});
    rb_words.push_back(flags[1] ? $urandom : 32'h0);
    for (int g = 0; g < NumGroups; g++) begin
      logic [31:0] word;
      word = image[32*g+:32];
      if ($urandom_range(99) < flip_rate && $urandom_range(7) == 0) begin
        word ^= 32'(1) << $urandom_range(31);
      end
      rb_words.push_back(word);
    end
    case (fault)
      2: rb_words[2] = 32'd33;
      3: rb_words[1] = cycle + 1;
      default: ;
    endcase
    rb_words.push_back(crc_frame(QAnswer, rb_words.size()));
    case (fault)
      4: rb_words[rb_words.size()-1] ^= 32'h0000_0100;
      5: rb_words.delete(10);
      6: rb_words.insert(10, 32'h1234_5678);
      default: ;
    endcase
    if (fault == 5 || fault == 6) begin
      rb_words[rb_words.size()-1] = crc_frame(QAnswer, rb_words.size() - 1);
    end
  endtask

  // output module model, answers whole frames in order
  initial begin
    logic [31:0] cycle;
    logic [1:0] flags;
    logic [NumGroups*32-1:0] image;
    int fault;
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && answering && answer_cycle.size() != 0) begin
        cycle = answer_cycle.pop_front();
        flags = answer_flags.pop_front();
        image = answer_image.pop_front();
        if ($urandom_range(99) < answer_rate) begin
          answer_busy = 1'b1;
          fault = ($urandom_range(99) < fault_rate) ? int'($urandom_range(1, 6)) : 0;
          repeat ($urandom_range(8)) @(posedge clk);
          #1;
          build_readback(cycle, flags, image, fault);
          send_readback(20);
          answer_busy = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------------------------
  // stimulus

  logic [31:0] energize_last[NumGroups];
  logic [31:0] next_cycle = 32'd100;
  int disagree_rate = 0;

  task automatic clock(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic trip();
    trip_new <= 1'b1;
    tripped  <= 1'b1;
    clock();
    trip_new <= 1'b0;
  endtask

  // the safe-state unit releases only after the trip frame has been taken
  task automatic release_trip();
    while (!trip_frame_accepted) clock();
    tripped <= 1'b0;
    clock();
  endtask

  // Words follow the start by two clocks and come one per clock. A late start or gaps make
  // the frame catch up with the words.
  task automatic vote_pass(int late = 0, int gap_rate = 0, bit fresh = 1'b0,
                           logic [NumGroups-1:0] keep = '0);
    vote_out_t a;
    vote_out_t b;
    int draw;
    vote_start <= 1'b1;
    eval_cycle <= next_cycle;
    next_cycle++;
    clock();
    vote_start <= 1'b0;
    clock(1 + late);
    for (int g = 0; g < NumGroups; g++) begin
      draw = int'($urandom_range(99));
      while (draw < gap_rate) begin
        vote_a_valid <= 1'b0;
        vote_b_valid <= 1'b1;
        clock();
        draw = int'($urandom_range(99));
      end
      a.group = GroupWidth'(g);
      a.last = (g == NumGroups - 1);
      if (keep[g]) a.energize = energize_last[g];
      else a.energize = ($urandom_range(1) == 1 && !fresh) ? energize_last[g] : ($urandom | 32'h1);
      energize_last[g] = a.energize;
      b = ~a;
      if ($urandom_range(99) < disagree_rate) begin
        draw = int'($urandom_range(3));
        case (draw)
          0: b.energize ^= 32'(1) << $urandom_range(31);
          1: b.group ^= 5'h1;
          2: b.last = !b.last;
          default: a.energize = '1;
        endcase
      end
      vote_a_valid <= 1'b1;
      vote_a <= a;
      vote_b_valid <= 1'b0;
      vote_b <= b;
      clock();
    end
    vote_a_valid <= 1'b0;
    vote_a <= '0;
    vote_b_valid <= 1'b1;
    vote_b <= '1;
  endtask

  // output change events with their clock, for the directed checks
  typedef struct packed {
    longint unsigned when;
    logic [5:0]      group;
    logic [31:0]     value;
  } change_t;
  localparam int unsigned ChangeLogDepth = 4 * NumGroups;
  change_t change_log[ChangeLogDepth];
  int change_count;
  bit change_overflow;
  longint unsigned trip_clock;

  // changes past the depth are counted and fail the next check that reads the log
  always @(posedge clk) begin
    change_t item;
    if (rst_n && event_valid && event_out.etype == EV_OUT_CHANGE) begin
      item.when  = cycles;
      item.group = event_out.aux;
      item.value = event_out.data;
      if (change_count < ChangeLogDepth) change_log[change_count] = item;
      else change_overflow = 1'b1;
      change_count++;
    end
  end

  task automatic clear_changes();
    change_count = 0;
    change_overflow = 1'b0;
  endtask

  // one change for each group, zero after a trip or the driven word after a release
  task automatic check_changes(string what, bit zero, longint unsigned from,
                               longint unsigned taken);
    bit seen[NumGroups];
    logic [31:0] expected;
    int group;
    change_t item;
    foreach (seen[g]) seen[g] = 1'b0;
    if (change_overflow) begin
      fail($sformatf("%s: %0d output changes, more than the log holds", what, change_count));
    end
    for (int i = 0; i < change_count && i < ChangeLogDepth; i++) begin
      item  = change_log[i];
      group = int'(item.group);
      if (group >= NumGroups || seen[group]) begin
        fail($sformatf("%s: output change of group %0d repeated or out of range", what, group));
        continue;
      end
      seen[group] = 1'b1;
      expected = zero ? '0 : energize_last[group];
      if (item.value != expected) begin
        fail($sformatf(
             "%s: group %0d changed to %08x, expected %08x", what, group, item.value, expected));
      end
      if (zero && (item.when < from ||
                   item.when - from > longint'(TripLatencyLimit) ||
                   item.when > taken)) begin
        fail($sformatf(
             "%s: change of group %0d at clock %0d, trip at %0d, trip frame taken at %0d",
             what,
             group,
             item.when,
             from,
             taken
             ));
      end
    end
    foreach (seen[g]) begin
      if (!seen[g]) begin
        fail($sformatf("%s: no output change of group %0d", what, g));
      end
    end
  endtask

  task automatic wait_idle(int limit = 5000);
    int n;
    n = 0;
    while ((open || trip_pending || cycle_pending || m_tvalid) && n < limit) begin
      clock();
      n++;
    end
    if (n >= limit) begin
      fail("output stream did not drain");
    end
  endtask

  task automatic arm_pulse(int group, logic [31:0] mask);
    pulse_cmd.valid <= 1'b1;
    pulse_cmd.group <= GroupWidth'(group);
    pulse_cmd.mask  <= mask;
  endtask

  task automatic arm_job(int group, bit upper, logic [15:0] mask);
    while (job_state != JOB_IDLE || job_done_next) clock();
    job_pulse_arm   <= 1'b1;
    job_pulse       <= '0;
    job_pulse.group <= GroupWidth'(group);
    job_pulse.mask  <= upper ? {mask, 16'h0} : {16'h0, mask};
    clock();
    job_pulse_arm <= 1'b0;
  endtask

  task automatic wait_job(int limit = 5000);
    int n;
    n = 0;
    while (job_state != JOB_IDLE && n < limit) begin
      clock();
      n++;
    end
    if (n >= limit) begin
      fail("job pulse never answered");
    end
  endtask

  // The safe-state unit latches the causes present at reset on the first clock after it and
  // reports them as new, so trip_new follows every reset.
  task automatic reset_dut();
    rst_n <= 1'b0;
    clock(3);
    if (m_tvalid || s_tready) begin
      fail("ports active during reset");
    end
    tripped <= 1'b1;
    rst_n   <= 1'b1;
    clock();
    trip_new <= 1'b1;
    clock();
    trip_new <= 1'b0;
  endtask

  // trip while a frame is held by the output module
  task automatic trip_under_hold(int hold, int after_beats);
    check_latency = 1'b1;
    ready_mode = 0;
    fork
      vote_pass();
    join_none
    while (beats.size() < after_beats) clock();
    ready_hold = 1'b1;
    clock();
    trip();
    clock(hold > 0 ? hold - 1 : 0);
    ready_hold = 1'b0;
    wait fork;
    wait_idle();
    check_latency = 1'b0;
    release_trip();
  endtask

  // a group of the last frame without the trip flag that meets the given check, with a nonzero
  // word and not pulsed, or -1
  function automatic int pick_group(bit unchanged);
    for (int g = 0; g < NumGroups; g++) begin
      if (basis_unchanged[g] == unchanged && basis_image[g] != '0 &&
          !(basis_pulse && int'(basis_group) == g)) begin
        return g;
      end
    end
    return -1;
  endfunction

  // readback of the last frame without the trip flag, with the lowest set bit of a group
  // cleared, or its lowest clear bit set
  task automatic answer_changed(int group, bit clear);
    logic [NumGroups*32-1:0] image;
    logic [31:0] word;
    for (int g = 0; g < NumGroups; g++) begin
      image[32*g+:32] = basis_image[g];
    end
    word = clear ? basis_image[group] : ~basis_image[group];
    image[32*group+:32] ^= word & -word;
    build_readback(basis_cycle[0], {basis_pulse, 1'b0}, image, 0);
    send_readback(0);
    clock(2);
  endtask

  task automatic expect_pair(string what, int checks, int faults);
    if (dut_checks != checks || dut_faults != faults) begin
      fail($sformatf(
           "%s: %0d pair checks and %0d faults, expected %0d and %0d",
           what,
           dut_checks,
           dut_faults,
           checks,
           faults
           ));
    end
  endtask

  // Alarm interrupt source as the register file forms it, a rise of any alarm bit. The rises
  // are counted from the readback port alone.
  logic [NumGroups-1:0] alarm_prev = '0;
  int alarm_rises = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_prev <= '0;
    end else begin
      if ((readback_alarm & ~alarm_prev) != '0) alarm_rises++;
      alarm_prev <= readback_alarm;
    end
  end

  task automatic expect_alarm(string what, logic [NumGroups-1:0] alarm, int rises,
                              logic [15:0] faults);
    if (readback_alarm != alarm || alarm_rises != rises || readback_faults != faults) begin
      fail($sformatf(
           "%s: alarm %08x, %0d rises, %0d faults, expected %08x, %0d, %0d",
           what,
           readback_alarm,
           alarm_rises,
           readback_faults,
           alarm,
           rises,
           faults
           ));
    end
  endtask

  // Per-cycle frame k with a one in every group is sent whole, a trip 3 clocks after its last
  // beat sends the trip frame of cycle k whole, and then the module answers frame k and the trip
  // frame in that order. Each readback is compared with the last frame sent whole that has its
  // trip flag.
  task automatic readback_after_trip();
    logic [NumGroups*32-1:0] image;
    logic [NumGroups*32-1:0] changed;
    logic [31:0] cycle;
    logic [15:0] faults;
    int frames;
    int rises;
    longint unsigned frame_done;
    answer_rate = 100;
    fault_rate  = 0;
    flip_rate   = 0;
    ready_mode  = 0;
    vote_pass();
    wait_idle();
    while (answer_busy || answer_cycle.size() != 0) clock();
    clock(20);
    if (readback_alarm != '0) begin
      fail($sformatf("alarm %08x before the trip readback test", readback_alarm));
    end
    answering = 1'b0;

    // frame k, then the trip
    frames = whole_frames;
    cycle = next_cycle;
    vote_pass(0, 0, 1'b1);
    while (whole_frames == frames) clock();
    frame_done = cycles - 1;
    if (frame_flag || is_trip || frame_cycle != cycle) begin
      fail("frame k is not a per-cycle frame of its cycle");
    end
    for (int g = 0; g < NumGroups; g++) begin
      image[32*g+:32] = energize_last[g];
      if (!energize_last[g][0] || basis_image[g] != energize_last[g]) begin
        fail($sformatf("frame k group %0d sent as %08x", g, basis_image[g]));
      end
    end
    clock(2);
    trip();
    while (!trip_frame_accepted) clock();
    if (!basis_valid[1] || basis_cycle[1] != cycle || basis_done_time[1] <= frame_done) begin
      fail("trip frame of cycle k not sent whole after frame k");
    end
    clock(300 - int'(cycles - frame_done));
    faults = readback_faults;
    rises = alarm_rises;

    // readback of frame k, then of the trip frame
    build_readback(cycle, 2'b00, image, 0);
    send_readback(0);
    clock(2);
    expect_alarm("readback of frame k after the trip frame", '0, rises, faults);
    build_readback(cycle, 2'b01, '0, 0);
    send_readback(0);
    clock(2);
    expect_alarm("readback of the trip frame", '0, rises, faults);

    // a readback of frame k that differs in group 13 alone
    changed = image;
    changed[32*13+5] = !changed[32*13+5];
    build_readback(cycle, 2'b00, changed, 0);
    send_readback(0);
    clock(2);
    expect_alarm("readback of frame k with group 13 changed", 32'h0000_2000, rises + 1, faults);

    answer_cycle.delete();
    answer_flags.delete();
    answer_image.delete();
    release_trip();
    answering   = 1'b1;
    answer_rate = 85;
    fault_rate  = 15;
    flip_rate   = 20;
    clock(100);
  endtask

  // After a reset, with the reset's trip frame held on the link, there is no basis for either
  // trip flag. Once the trip frame is sent whole, a readback with the trip flag is compared with
  // it, and one without the flag still has no basis.
  task automatic reset_readbacks();
    logic [NumGroups*32-1:0] ones;
    int rises;
    ones      = '1;
    rises     = alarm_rises;
    flip_rate = 0;
    clock(5);
    build_readback(eval_cycle, 2'b01, '0, 0);
    send_readback(0);
    clock(2);
    expect_alarm("trip flag before the trip frame", '0, rises, 16'd1);
    ready_hold = 1'b0;
    while (!trip_frame_accepted) clock();
    build_readback(eval_cycle, 2'b00, '0, 0);
    send_readback(0);
    clock(2);
    expect_alarm("no trip flag before a per-cycle frame", '0, rises, 16'd2);
    build_readback(eval_cycle, 2'b01, ones, 0);
    send_readback(0);
    clock(2);
    expect_alarm("trip frame after reset", '1, rises + 1, 16'd2);
    flip_rate = 20;
  endtask

  // image of the last pass, while the copies agree and nothing trips
  function automatic logic [NumGroups*32-1:0] driven_image();
    logic [NumGroups*32-1:0] image;
    for (int g = 0; g < NumGroups; g++) begin
      image[32*g+:32] = energize_last[g];
    end
    return image;
  endfunction

  // readback with the given flags, fail mask and image, and no fault
  task automatic build_answer(logic [31:0] cycle, logic [2:0] flags, logic [31:0] fail_mask,
                              logic [NumGroups*32-1:0] image);
    rb_words.delete();
    rb_words.push_back({8'h22, 8'h00, cycle[15:0]});
    rb_words.push_back(cycle);
    rb_words.push_back(32'd34);
    rb_words.push_back({29'h0, flags});
    rb_words.push_back(fail_mask);
    for (int g = 0; g < NumGroups; g++) begin
      rb_words.push_back(image[32*g+:32]);
    end
    rb_words.push_back(crc_frame(QAnswer, rb_words.size()));
  endtask

  // the image with the lowest clear bit of a group set, or its lowest set bit cleared
  function automatic logic [NumGroups*32-1:0] flip_lowest(logic [NumGroups*32-1:0] image,
                                                          int group, bit clear);
    logic [31:0] word;
    word = clear ? image[32*group+:32] : ~image[32*group+:32];
    image[32*group+:32] ^= word & -word;
    return image;
  endfunction

  // exactly one readback event since the count was taken, for the given group and cycle
  task automatic expect_readback_event(string what, int count, int group, logic [31:0] cycle);
    int n;
    n = 0;
    while (readback_events == count && n < 500) begin
      clock();
      n++;
    end
    clock(5);
    if (readback_events != count + 1 || rb_event_group != group || rb_event_cycle != cycle) begin
      fail($sformatf(
           "%s: %0d readback events, the last for group %0d cycle %0d, expected 1 for %0d and %0d",
           what,
           readback_events - count,
           rb_event_group,
           rb_event_cycle,
           group,
           cycle
           ));
    end
  endtask

  task automatic answer_off();
    answering = 1'b0;
    while (answer_busy) clock();
    flip_rate  = 0;
    ready_mode = 0;
    wait_idle();
    answer_cycle.delete();
    answer_flags.delete();
    answer_image.delete();
  endtask

  task automatic answer_on();
    answer_cycle.delete();
    answer_flags.delete();
    answer_image.delete();
    answering   = 1'b1;
    answer_rate = 85;
    fault_rate  = 15;
    flip_rate   = 20;
  endtask

  // a frame of a fresh pass, answered as sent, so that the alarm is clear after it
  task automatic answered_frame(string what);
    logic [15:0] faults;
    int rises;
    faults = readback_faults;
    rises  = alarm_rises;
    vote_pass(0, 0, 1'b1);
    wait_idle();
    build_answer(next_cycle - 1, 3'b000, '0, driven_image());
    send_readback(0);
    clock(2);
    expect_alarm(what, '0, rises, faults);
  endtask

  // Frame k carries a software pulse test and is answered only after pass k+1 has started,
  // either while the link holds the first beat of frame k+1 or, with the link free, while the
  // late words of pass k+1 keep frame k+1 open. The readback is compared with the image of
  // frame k, so one inverted bit of group 5 sets alarm bit 5 alone.
  task automatic late_readback(bit held);
    logic [NumGroups*32-1:0] image;
    logic [31:0] cycle;
    logic [31:0] fail_mask;
    logic [15:0] faults;
    pulse_result_t expected;
    int group;
    int rises;
    int events;
    string what;
    what = held ? "late readback, link held" : "late readback, link free";
    answer_off();
    group     = held ? 9 : 14;
    fail_mask = held ? 32'h0000_0300 : 32'h0004_0000;

    answered_frame({what, ", frame k-1"});

    // frame k with the pulse test
    arm_pulse(group, 32'h0000_0F00 << (held ? 0 : 8));
    cycle = next_cycle;
    vote_pass(0, 0, 1'b1);
    wait_idle();
    image = driven_image();
    if (basis_cycle[0] != cycle || !basis_pulse || int'(basis_group) != group) begin
      fail($sformatf("%s: frame k not sent whole with its pulse test", what));
    end
    clock(20);
    faults = readback_faults;
    rises  = alarm_rises;
    events = readback_events;

    // pass k+1, then the readback of frame k
    if (held) begin
      ready_hold = 1'b1;
      clock(2);
      vote_pass();
      clock(20);
    end else begin
      fork
        vote_pass(20);
      join_none
      clock(3);
    end
    image[32*5+17] = !image[32*5+17];
    build_answer(cycle, 3'b010, fail_mask, image);
    send_readback(0);
    if (rx_first_time <= last_vote_start || last_vote_start <= basis_done_time[0] ||
        basis_cycle[0] != cycle || !open) begin
      fail($sformatf("%s: readback not between the start of pass k+1 and frame k+1", what));
    end
    clock(2);
    expect_alarm(what, 32'h0000_0020, rises + 1, faults);
    expected.valid     = 1'b1;
    expected.pass      = 1'b0;
    expected.group     = GroupWidth'(group);
    expected.fail_mask = fail_mask;
    if (pulse_result != expected) begin
      fail($sformatf("%s: pulse result %p, expected %p", what, pulse_result, expected));
    end
    expect_readback_event(what, events, 5, cycle);
    ready_hold = 1'b0;
    wait fork;
    wait_idle();
    answer_on();
    clock(100);
  endtask

  // The end beat of frame k is held until pass k+1 has stored its words. A readback of frame k-1
  // meanwhile, and one of frame k once it is sent whole, are compared with the image that their
  // frame carried, and the job pulse of frame k fails on the clock after pass k+1 starts. As
  // STANDBY, the groups that pass k+1 changed are left out of the pair check of frame k+1.
  task automatic held_end_beat();
    localparam int JobGroup = 20;
    localparam int ChangedGroup = 17;
    localparam int KeptGroup = 2;
    logic [NumGroups*32-1:0] image_before;
    logic [NumGroups*32-1:0] image_held;
    logic [NumGroups*32-1:0] image_after;
    logic [31:0] cycle;
    logic [15:0] faults;
    pulse_result_t result_before;
    int rises;
    int checks;
    int dropped;
    answer_off();
    out_role <= ROLE_STANDBY;
    clock();

    answered_frame("held end beat, frame k-1");
    image_before = driven_image();

    // frame k with a job pulse, held on its end beat
    arm_job(JobGroup, 1'b0, 16'h00FF);
    cycle = next_cycle;
    fork
      vote_pass(0, 0, 1'b1);
    join_none
    while (!(open && presented == FrameLen - 1)) clock();
    ready_hold = 1'b1;
    wait fork;
    image_held = driven_image();
    clock(5);
    if (!open || !last_shown || frame_cycle != cycle || !frame_job || job_state != JOB_FRAME) begin
      fail("held end beat: frame k with the job pulse not held on its end beat");
    end

    // pass k+1 keeps the lower half of the groups
    vote_pass(0, 0, 1'b1, 32'h0000_FFFF);
    image_after = driven_image();
    if (job_seen_time != last_vote_start + 1 || job_seen_result != JR_FAIL) begin
      fail($sformatf(
           "held end beat: job pulse answered %s at clock %0d, expected JR_FAIL at %0d",
           job_seen_result.name(),
           job_seen_time,
           last_vote_start + 1
           ));
    end
    if (image_after[32*ChangedGroup+:32] == image_held[32*ChangedGroup+:32] ||
        image_after[32*KeptGroup+:32] != image_held[32*KeptGroup+:32]) begin
      fail("held end beat: pass k+1 did not change and keep the chosen groups");
    end
    clock(10);
    faults        = readback_faults;
    rises         = alarm_rises;
    checks        = dut_checks;
    dropped       = dut_faults;
    result_before = pulse_result;

    // frame k-1 answered while frame k is held, with an output of group 3 set
    build_answer(cycle - 1, 3'b000, '0, flip_lowest(image_before, 3, 1'b0));
    send_readback(0);
    clock(2);
    expect_alarm("held end beat, readback of frame k-1", 32'h0000_0008, rises + 1, faults);
    expect_pair("held end beat, readback of frame k-1", checks + 1, dropped);

    // frame k sent whole, frame k+1 held on its header
    ready_hold = 1'b0;
    clock();
    ready_hold = 1'b1;
    clock(3);
    if (basis_cycle[0] != cycle || !open || frame_cycle != cycle + 1 || presented != 1) begin
      fail("held end beat: frame k not sent whole ahead of the header of frame k+1");
    end
    build_answer(cycle, 3'b110, '0, flip_lowest(image_held, 4, 1'b0));
    send_readback(0);
    clock(2);
    expect_alarm("held end beat, readback of frame k", 32'h0000_0010, rises + 2, faults);
    expect_pair("held end beat, readback of frame k", checks + 2, dropped);
    if (pulse_result != result_before) begin
      fail("held end beat: pulse result of a standby frame taken");
    end

    // frame k+1, an output cleared in a changed group, then in a kept group
    ready_hold = 1'b0;
    wait_idle();
    if (basis_cycle[0] != cycle + 1) begin
      fail("held end beat: frame k+1 not sent whole");
    end
    build_answer(cycle + 1, 3'b000, '0, flip_lowest(image_after, ChangedGroup, 1'b1));
    send_readback(0);
    clock(2);
    expect_alarm("held end beat, frame k+1, changed group cleared", 32'(1) << ChangedGroup,
                 rises + 3, faults);
    expect_pair("held end beat, frame k+1, changed group cleared", checks + 3, dropped);
    build_answer(cycle + 1, 3'b000, '0, flip_lowest(image_after, KeptGroup, 1'b1));
    send_readback(0);
    clock(2);
    expect_alarm("held end beat, frame k+1, kept group cleared", 32'(1) << KeptGroup, rises + 4,
                 faults);
    expect_pair("held end beat, frame k+1, kept group cleared", checks + 4, dropped + 1);

    out_role <= ROLE_ALONE;
    answer_on();
    clock(100);
  endtask

  // The trip frame of cycle k is sent whole, and the tripped per-cycle frame of cycle k is sent
  // whole while the readback of the trip frame is received. Both readbacks are compared with
  // the zero image. The trip comes a few clocks after pass k starts while the link still holds
  // the frame before, or, with held low, 100 clocks after evaluation k begins and before its
  // vote pass. A group given below -1 has one output set in the readback of the trip frame.
  task automatic trip_readback_overlap(bit held, int group);
    logic [NumGroups*32-1:0] image;
    logic [NumGroups-1:0] alarm;
    logic [31:0] cycle;
    logic [15:0] faults;
    int rises;
    int events;
    string what;
    what = held ? "trip readback overlap, pass first" : "trip readback overlap, trip first";
    answer_off();

    answered_frame({what, ", frame before"});
    faults = readback_faults;
    rises  = alarm_rises;
    events = readback_events;

    if (held) begin
      fork
        vote_pass(0, 0, 1'b1);
      join_none
      while (!(open && presented == FrameLen - 1)) clock();
      ready_hold = 1'b1;
      wait fork;
      clock(5);
      cycle = next_cycle;
      fork
        vote_pass();
      join_none
      clock(5);
      trip();
      clock(10);
      ready_hold = 1'b0;
      while (!trip_frame_accepted) clock();
      clock(10);
    end else begin
      cycle = next_cycle;
      eval_cycle <= cycle;
      clock(100);
      trip();
      while (!trip_frame_accepted) clock();
      fork
        vote_pass();
      join_none
      clock(10);
    end

    // readback of the trip frame, while the per-cycle frame ends
    image = '0;
    alarm = '0;
    if (group >= 0) begin
      image[32*group+6] = 1'b1;
      alarm[group] = 1'b1;
    end
    build_answer(cycle, 3'b001, '0, image);
    send_readback(0);
    if (!basis_valid[1] || basis_cycle[1] != cycle || !basis_per_cycle[1] ||
        basis_done_time[1] < rx_first_time) begin
      fail($sformatf("%s: per-cycle frame of cycle %0d not sent whole during the readback", what,
                     cycle));
    end
    clock(2);
    expect_alarm({what, ", trip frame"}, alarm, rises + ((group >= 0) ? 1 : 0), faults);
    if (group >= 0) begin
      expect_readback_event(what, events, group, cycle);
    end

    // readback of the per-cycle frame
    clock(10);
    build_answer(cycle, 3'b001, '0, '0);
    send_readback(0);
    clock(2);
    expect_alarm({what, ", per-cycle frame"}, '0, rises + ((group >= 0) ? 1 : 0), faults);
    wait fork;
    wait_idle();
    release_trip();
    answer_on();
    clock(100);
  endtask

  // bus holds in clocks for the trip frame timing, up to the longest that still meets it
  localparam logic [5*32-1:0] Holds = {32'd61, 32'd30, 32'd10, 32'd1, 32'd0};
  localparam logic [71:0] CheckText = "123456789";

  initial begin
    logic [31:0] check_crc;
    if ($value$plusargs("seed=%d", seed_value)) begin
      seed_value = seed_value ^ Seed;
    end
    void'($urandom(seed_value));
    for (int g = 0; g < NumGroups; g++) begin
      energize_last[g] = '0;
    end
    trip_latency_max = 0;
    check_latency = 1'b0;

    begin
      check_crc = 32'hFFFF_FFFF;
      for (int i = 0; i < 9; i++) begin
        check_crc = check_crc ^ {24'h0, CheckText[8*(8-i)+:8]};
        for (int k = 0; k < 8; k++) begin
          check_crc = check_crc[0] ? ((check_crc >> 1) ^ 32'h82F6_3B78) : (check_crc >> 1);
        end
      end
      if (~check_crc != 32'hE306_9283) begin
        fail("testbench CRC-32C check value");
      end
    end

    clock(4);
    rst_n <= 1'b1;
    clock();

    // start-up trip frame, then release
    release_trip();
    wait_idle();
    if (trip_frames != 1) begin
      fail("no trip frame after reset");
    end

    // plain passes with no backpressure, then random backpressure
    for (int i = 0; i < 10; i++) begin
      vote_pass();
      clock($urandom_range(60, 120));
    end
    for (int mode = 1; mode <= 2; mode++) begin
      ready_mode = mode;
      for (int i = 0; i < 40; i++) begin
        vote_pass();
        clock($urandom_range(40, 200));
      end
    end
    ready_mode = 0;
    wait_idle();

    readback_after_trip();
    late_readback(1'b1);
    late_readback(1'b0);
    trip_readback_overlap(1'b1, -1);
    trip_readback_overlap(1'b0, 7);

    // trip frame offered in time with the bus held at several lengths
    begin
      for (int i = 0; i < 5; i++) begin
        trip_under_hold(int'(Holds[32*i+:32]), 8 + i);
        clock(100);
      end
    end

    // trip while the frame waits for its first image word
    fork
      vote_pass();
    join_none
    clock(2);
    trip();
    wait fork;
    wait_idle();
    release_trip();
    clock(50);

    // trip during a trip frame restarts it
    ready_mode = 2;
    fork
      vote_pass();
    join_none
    clock(12);
    trip();
    while (!(open && is_trip && beats.size() > 6)) clock();
    trip();
    wait fork;
    wait_idle();
    if (trip_frame_accepted != 1'b1) begin
      fail("restarted trip frame not accepted");
    end
    release_trip();
    ready_mode = 0;
    clock(100);

    // bus held for a long time, the held beat must stay
    fork
      vote_pass();
    join_none
    while (beats.size() < 12) clock();
    ready_hold = 1'b1;
    clock(5);
    trip();
    clock(500);
    ready_hold = 1'b0;
    wait fork;
    wait_idle();
    release_trip();
    clock(100);

    // next pass arrives while the previous frame is still held
    fork
      vote_pass();
    join_none
    while (beats.size() < 6) clock();
    ready_hold = 1'b1;
    wait fork;
    clock(50);
    vote_pass();
    clock(20);
    ready_hold = 1'b0;
    wait_idle();
    clock(100);

    // a frame that has to wait catches up with the vote words
    for (int i = 0; i < 10; i++) begin
      vote_pass(int'($urandom_range(4, 12)), 25);
      clock(150);
    end
    wait_idle();

    // a release between the start of a pass and the start of its frame keeps the trip flag
    trip();
    while (!trip_frame_accepted) clock();
    fork
      vote_pass();
    join_none
    while (!(open && presented == FrameLen - 1)) clock();
    ready_hold = 1'b1;
    wait fork;
    clock(10);
    fork
      vote_pass();
    join_none
    clock(4);
    tripped <= 1'b0;
    wait fork;
    ready_hold = 1'b0;
    wait_idle();
    clock(100);

    // pulse tests, one taken while not tripped and one held over a trip
    arm_pulse(7, 32'h0000_F00F);
    vote_pass();
    wait_idle();
    clock(200);
    trip();
    arm_pulse(19, 32'h8000_0001);
    vote_pass();
    wait_idle();
    if (pulse_cmd.valid != 1'b1) begin
      fail("pulse command taken into a tripped frame");
    end
    release_trip();
    vote_pass();
    wait_idle();
    clock(200);
    if (pulse_cmd.valid) begin
      fail("pulse command never taken");
    end

    // A pass that starts while the output link holds the frame before it starts its own frame
    // late. That frame carries the test that the port gave at the pass start, not a command
    // armed while it waited.
    arm_pulse(12, 32'h0000_0FF0);
    fork
      vote_pass();
    join_none
    while (beats.size() < 10) clock();
    ready_hold = 1'b1;
    wait fork;
    arm_pulse(21, 32'h00F0_0000);
    fork
      vote_pass();
    join_none
    while (!vote_start) clock();
    clock(4);
    if (start_port_m.valid !== 1'b1 || start_port_m.group != 5'd21 ||
        start_port_m.mask != 32'h00F0_0000) begin
      fail($sformatf("pulse test port at the held pass start %p", start_port_m));
    end
    arm_pulse(3, 32'h0000_0003);
    clock(20);
    ready_hold = 1'b0;
    wait fork;
    wait_idle();
    if (last_load_time < start_port_time + 20) begin
      fail("frame of the held pass was not delayed");
    end
    if (last_frame_pulse != start_port_m) begin
      fail($sformatf(
           "held frame carries pulse test %p, the port gave %p", last_frame_pulse, start_port_m));
    end
    if (!pulse_cmd.valid || pulse_cmd.group != 5'd3) begin
      fail("pulse command armed after the held pass start was taken by its frame");
    end
    vote_pass();
    wait_idle();
    clock(200);
    if (pulse_cmd.valid) begin
      fail("pulse command armed during the held frame never taken");
    end

    // job pulse commands: taken and answered, behind a software command, in a tripped frame,
    // in a cut frame and without a readback
    answer_rate = 100;
    fault_rate  = 0;
    for (int i = 0; i < 6; i++) begin
      arm_job(int'($urandom_range(31)), $urandom_range(1) == 1, 16'($urandom));
      vote_pass();
      wait_idle();
      wait_job();
    end
    arm_job(3, 1'b0, 16'h0F0F);
    arm_pulse(4, 32'h0000_0001);
    vote_pass();
    wait_idle();
    wait_job();
    trip();
    arm_job(9, 1'b1, 16'h8001);
    vote_pass();
    wait_idle();
    wait_job();
    release_trip();
    arm_job(10, 1'b0, 16'h0001);
    fork
      vote_pass();
    join_none
    while (beats.size() < 12) clock();
    trip();
    wait fork;
    wait_idle();
    wait_job();
    release_trip();
    answering = 1'b0;
    while (answer_busy) clock();
    arm_job(11, 1'b0, 16'h00F0);
    vote_pass();
    wait_idle();
    clock(100);
    vote_pass();
    wait_idle();
    wait_job();
    answering   = 1'b1;
    answer_rate = 85;
    fault_rate  = 15;
    clock(200);

    // readback faults of every kind
    answer_rate = 100;
    fault_rate  = 100;
    for (int i = 0; i < 24; i++) begin
      vote_pass();
      wait_idle();
      clock(150);
    end
    fault_rate = 0;
    flip_rate  = 100;
    for (int i = 0; i < 10; i++) begin
      vote_pass();
      wait_idle();
      clock(150);
    end
    flip_rate = 20;
    fault_rate = 15;
    answer_rate = 85;

    // copies that disagree
    disagree_rate = 30;
    for (int i = 0; i < 10; i++) begin
      vote_pass();
      clock(120);
    end
    disagree_rate = 0;

    // a trip and a new pass in the same clock, the trip frame goes first
    wait_idle();
    clock(20);
    fork
      vote_pass();
      trip();
    join
    wait_idle();
    release_trip();
    clock(100);

    // a pass begun while the end beat of a frame is held, whose readback is still compared with
    // the image that frame carried
    answer_rate = 100;
    fault_rate  = 0;
    flip_rate   = 0;
    fork
      vote_pass();
    join_none
    while (!(open && presented == FrameLen - 1)) clock();
    ready_hold = 1'b1;
    wait fork;
    clock(5);
    vote_pass();
    ready_hold = 1'b0;
    clock();
    ready_hold = 1'b1;
    clock(150);
    ready_hold = 1'b0;
    wait_idle();
    clock(200);

    // readback events wait behind a pass of output changes and are all sent later
    answering = 1'b0;
    while (answer_busy) clock();
    vote_pass(0, 0, 1'b1);
    wait_idle();
    clock(50);
    trip();
    while (!trip_frame_accepted) clock();
    ready_hold = 1'b1;
    fork
      begin
        build_readback(basis_cycle[1], 2'b01, '1, 0);
        send_readback(0);
        build_readback(basis_cycle[1], 2'b01, {{(NumGroups - 1) * 32{1'b0}}, 32'h1}, 0);
        send_readback(0);
      end
      begin
        clock(34);
        vote_pass();
      end
    join
    clock(100);
    ready_hold = 1'b0;
    wait_idle();
    release_trip();
    clock(50);
    if (rb_pending_m != '0) begin
      fail("readback events lost behind output changes");
    end
    answering   = 1'b1;
    answer_rate = 85;
    fault_rate  = 15;
    flip_rate   = 20;
    clock(100);

    // the fault count saturates
    answering = 1'b0;
    while (answer_busy) clock();
    s_tvalid <= 1'b1;
    s_tdata  <= 32'h0;
    s_tlast  <= 1'b1;
    clock(65_540);
    s_tvalid <= 1'b0;
    s_tlast  <= 1'b0;
    clock(5);
    if (readback_faults != 16'hFFFF) begin
      fail("readback fault count did not saturate");
    end
    answering  = 1'b1;

    // the changes of a trip come at the trip, before the trip frame ends, and the passes of
    // the trip repeat none of them
    ready_mode = 0;
    wait_idle();
    clock(50);
    vote_pass(0, 0, 1'b1);
    wait_idle();
    clock(50);
    clear_changes();
    trip_clock = cycles;
    trip();
    while (!trip_frame_accepted) clock();
    check_changes("trip", 1'b1, trip_clock, cycles);
    clear_changes();
    vote_pass();
    wait_idle();
    clock(50);
    if (change_count != 0) begin
      fail($sformatf("pass of the trip offered %0d output changes", change_count));
    end
    release_trip();
    clear_changes();
    vote_pass(0, 0, 1'b1);
    wait_idle();
    check_changes("release", 1'b0, 0, cycles);
    clock(100);

    // random traffic with trips and pulses
    for (int i = 0; i < 300; i++) begin
      ready_mode = int'($urandom_range(2));
      if ($urandom_range(9) == 0) begin
        arm_pulse(int'($urandom_range(31)), $urandom);
      end
      if ($urandom_range(2) == 0 && job_state == JOB_IDLE && !job_done_next) begin
        arm_job(int'($urandom_range(31)), $urandom_range(1) == 1, 16'($urandom));
      end
      fork
        vote_pass(($urandom_range(3) == 0) ? int'($urandom_range(8)) : 0, 5);
      join_none
      if ($urandom_range(9) == 0) begin
        clock($urandom_range(1, 60));
        trip();
      end
      wait fork;
      clock($urandom_range(30, 200));
      if (tripped && $urandom_range(1) == 0) begin
        wait_idle();
        release_trip();
      end
    end
    ready_mode = 0;
    wait_idle();
    if (tripped) begin
      release_trip();
    end

    // pairing fields change between and during frames, and each frame keeps those of its header
    if (standby_frames != 0 || dut_checks != 0) begin
      fail($sformatf(
           "%0d standby frames and %0d pair checks while pairing is off", standby_frames, dut_checks
           ));
    end
    pair_wander = 1'b1;
    for (int i = 0; i < 30; i++) begin
      ready_mode = int'($urandom_range(2));
      vote_pass(($urandom_range(3) == 0) ? int'($urandom_range(8)) : 0, 5);
      clock($urandom_range(30, 200));
    end
    pair_wander = 1'b0;
    ready_mode  = 0;
    wait_idle();
    clock(100);

    // the primary's pulse test replaces an armed software command and an armed job
    answer_rate = 100;
    fault_rate  = 0;
    flip_rate   = 0;
    out_role <= ROLE_STANDBY;
    side <= 1'b1;
    epoch <= 16'hA55A;
    arm_job(6, 1'b0, 16'h000F);
    arm_pulse(5, 32'h0000_00F0);
    primary_valid <= 1'b1;
    primary_pulse.valid <= 1'b1;
    primary_pulse.group <= 5'd9;
    primary_pulse.mask <= 32'h0100_0001;
    vote_pass();
    wait_idle();
    wait_job();
    if (!pulse_cmd.valid) begin
      fail("software pulse command taken beside the primary's");
    end
    primary_pulse.valid <= 1'b0;
    vote_pass();
    wait_idle();
    primary_valid   <= 1'b0;
    pulse_cmd.valid <= 1'b0;
    clock(200);
    if (primary_pulse_frames != 1) begin
      fail($sformatf("%0d frames with the primary's pulse test", primary_pulse_frames));
    end

    // readback check of standby frames under random flips, with a trip among them
    flip_rate = 100;
    for (int i = 0; i < 30; i++) begin
      if (i == 12) trip();
      if (i == 15) begin
        wait_idle();
        release_trip();
      end
      vote_pass();
      wait_idle();
      clock(150);
    end
    flip_rate = 0;

    // directed answers: a cleared output of an unchanged group fails the check, a set bit or a
    // cleared output of a changed group does not, and a primary frame is not checked
    answering = 1'b0;
    while (answer_busy) clock();
    vote_pass(0, 0, 1'b1);
    wait_idle();
    vote_pass();
    wait_idle();
    clock(20);
    begin
      int group;
      int checks_before;
      int faults_before;
      checks_before = dut_checks;
      faults_before = dut_faults;
      group = pick_group(1'b1);
      if (group < 0) begin
        fail("no unchanged group to clear");
      end else begin
        answer_changed(group, 1'b1);
        expect_pair("unchanged group cleared", checks_before + 1, faults_before + 1);
        answer_changed(group, 1'b0);
        expect_pair("unchanged group set", checks_before + 2, faults_before + 1);
      end
      group = pick_group(1'b0);
      if (group < 0) begin
        fail("no changed group to clear");
      end else begin
        answer_changed(group, 1'b1);
        expect_pair("changed group cleared", checks_before + 3, faults_before + 1);
      end
      out_role <= ROLE_PRIMARY;
      vote_pass();
      wait_idle();
      clock(20);
      group = pick_group(1'b1);
      if (group >= 0) begin
        answer_changed(group, 1'b1);
      end
      expect_pair("primary frame", checks_before + 3, faults_before + 1);
    end
    out_role <= ROLE_ALONE;
    side <= 1'b0;
    epoch <= '0;
    answer_on();
    $display("pairing: %0d standby frames, %0d pair checks, %0d failed", standby_frames,
             pair_checks, pair_faults);
    if (standby_frames < 30 || pair_checks < 20 || pair_faults < 3 || pair_checks == pair_faults ||
        dut_checks != pair_checks || dut_faults != pair_faults) begin
      fail($sformatf(
           "pairing coverage short, %0d pair checks and %0d faults seen", dut_checks, dut_faults));
    end

    // reset at idle and during a trip frame
    clock(100);
    answering = 1'b0;
    while (answer_busy) clock();
    ready_hold = 1'b1;
    reset_dut();
    reset_readbacks();
    wait_idle();
    trip();
    while (!(open && is_trip && beats.size() > 6)) clock();
    reset_dut();
    wait_idle();
    answering = 1'b1;
    release_trip();

    // reset in the middle of a frame
    clock(100);
    if (rb_pending_m != '0) begin
      fail("readback events missing before reset");
    end
    fork
      vote_pass();
    join_none
    while (beats.size() < 9) clock();
    disable fork;
    vote_a_valid <= 1'b0;
    vote_b_valid <= 1'b1;
    vote_b <= '1;
    answering = 1'b0;
    s_tvalid <= 1'b0;
    reset_dut();
    answering = 1'b1;
    release_trip();
    for (int i = 0; i < 5; i++) begin
      vote_pass();
      clock(150);
    end
    wait_idle();
    clock(300);

    // held end beat, after the reset has cleared the saturated fault count
    held_end_beat();

    if (rb_pending_m != '0) begin
      fail("readback events missing");
    end
    if (reset_frames != 4) begin
      fail($sformatf("%0d first frames after reset, expected 4", reset_frames));
    end
    if (whole_frames < 400 || cut_frames < 8 || good_readbacks < 100 || bad_readbacks < 20 ||
        out_change_events < 1000 || trip_change_events < 2 * NumGroups || readback_events < 10) begin
      fail($sformatf(
           "coverage short: %0d whole, %0d cut, %0d good, %0d bad readbacks",
           whole_frames,
           cut_frames,
           good_readbacks,
           bad_readbacks
           ));
    end
    $display("job pulses: %0d pass, %0d fail, %0d not run", job_results[JR_PASS],
             job_results[JR_FAIL], job_results[JR_NOT_RUN]);
    if (job_results[JR_PASS] < 5 || job_results[JR_FAIL] < 5 || job_results[JR_NOT_RUN] < 5 ||
        job_results[JR_OVERRUN] != 0) begin
      fail("job pulse coverage short");
    end
    $display("frames: %0d whole (%0d trip), %0d cut; readbacks: %0d good, %0d rejected",
             whole_frames, trip_frames, cut_frames, good_readbacks, bad_readbacks);
    $display(
        "events: %0d output change, %0d at trips, %0d readback; trip frame offered within %0d clocks",
        out_change_events, trip_change_events, readback_events, trip_latency_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
