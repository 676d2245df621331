`include "ery_assert.svh"

module ery_out_ctrl
  import ery_pkg::*;
  import ery_crc_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               vote_start_i,
    input  logic          [              31:0] eval_cycle_i,
    input  logic                               vote_a_valid_i,
    input  vote_out_t                          vote_a_i,
    input  logic                               vote_b_valid_i,
    input  vote_out_t                          vote_b_i,
    input  logic                               tripped_i,
    input  logic                               trip_new_i,
    input  pair_role_e                         out_role_i,
    input  logic                               side_i,
    input  logic          [PairEpochWidth-1:0] epoch_i,
    input  logic                               primary_valid_i,
    input  pulse_cmd_t                         primary_pulse_i,
    input  pulse_cmd_t                         pulse_cmd_i,
    output logic                               pulse_cmd_taken_o,
    input  logic                               job_pulse_arm_i,
    input  pulse_cmd_t                         job_pulse_i,
    output logic                               job_pulse_taken_o,
    output logic                               job_pulse_done_o,
    output job_result_e                        job_pulse_result_o,
    output pulse_cmd_t                         cycle_pulse_o,
    output logic                               m_tvalid_o,
    input  logic                               m_tready_i,
    output logic          [     WordWidth-1:0] m_tdata_o,
    output logic                               m_tlast_o,
    input  logic                               s_tvalid_i,
    output logic                               s_tready_o,
    input  logic          [     WordWidth-1:0] s_tdata_i,
    input  logic                               s_tlast_i,
    output logic                               vote_done_o,
    output logic                               frame_start_o,
    output logic                               frame_end_o,
    output logic                               frame_end_tripflag_o,
    output logic                               trip_frame_accepted_o,
    output logic          [     NumGroups-1:0] readback_alarm_o,
    output logic          [              15:0] readback_faults_o,
    output pulse_result_t                      pulse_result_o,
    output logic          [              31:0] output_frames_o,
    output logic          [              31:0] payload_crc_o,
    output logic                               readback_good_o,
    output logic          [              31:0] readback_cycle_o,
    output logic                               readback_checked_o,
    output logic                               readback_fault_o,
    output logic                               event_valid_o,
    output event_req_t                         event_o
);

  // beats of a frame
  localparam int unsigned FrameWords = HeaderWords + OutPayloadWords + 1;
  localparam int unsigned BeatWidth = $clog2(FrameWords + 1);
  localparam int unsigned BeatCycle = 1;
  localparam int unsigned BeatLength = 2;
  localparam int unsigned BeatFlags = HeaderWords;
  localparam int unsigned BeatMask = HeaderWords + 1;
  localparam int unsigned BeatImage = HeaderWords + 2;
  localparam int unsigned BeatCrc = FrameWords - 1;
  localparam int unsigned CountWidth = $clog2(DemandWords + 1);

  // header word 2
  localparam int unsigned HeaderRoleLsb = 24;
  localparam int unsigned HeaderSide = 26;

  // payload word 0
  localparam int unsigned FlagTrip = 0;
  localparam int unsigned FlagPulse = 1;
  localparam int unsigned FlagGroupLsb = 8;
  localparam int unsigned FlagEpochLsb = 16;

  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_CYCLE,
    GEN_TRIP,
    GEN_CUT
  } gen_state_e;

  typedef logic [WordWidth-1:0] word_t;

  // vote pass
  logic [DemandWords-1:0][WordWidth-1:0] image_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] stored_d;
  logic pass_active_q;
  logic pass_active_d;
  logic pass_tripped_q;
  logic pass_tripped_d;
  logic pass_tripped;
  logic vote_done_q;
  logic vote_strobe;
  logic vote_agree;
  word_t vote_word;
  logic [GroupWidth-1:0] store_group;
  logic store_change;
  word_t recorded_word;

  assign store_group = stored_q[GroupWidth-1:0];
  assign vote_strobe = pass_active_q && (vote_a_valid_i || !vote_b_valid_i);

  // An output is energized only when both copies say so. A word that one copy alone offers,
  // or whose group or position the copies disagree on, is stored as all de-energized.
  assign vote_agree = vote_a_valid_i && !vote_b_valid_i && (vote_a_i.group == ~vote_b_i.group) &&
      (vote_a_i.last == !vote_b_i.last) && (vote_a_i.group == store_group) &&
      (vote_a_i.last == (32'(stored_q) == DemandWords - 1));
  assign pass_tripped = tripped_i || pass_tripped_q;
  assign vote_word = (vote_agree && !pass_tripped) ? (vote_a_i.energize & ~vote_b_i.energize) : '0;
  assign store_change = vote_strobe && (vote_word != recorded_word);

  always_comb begin
    stored_d       = stored_q;
    pass_active_d  = pass_active_q;
    pass_tripped_d = pass_tripped;
    if (vote_start_i) begin
      stored_d       = '0;
      pass_active_d  = 1'b1;
      pass_tripped_d = tripped_i;
    end else if (vote_strobe) begin
      stored_d = stored_q + 1'b1;
      if (32'(stored_q) == DemandWords - 1) begin
        pass_active_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q       <= '0;
      pass_active_q  <= 1'b0;
      pass_tripped_q <= 1'b0;
      vote_done_q    <= 1'b0;
    end else begin
      stored_q       <= stored_d;
      pass_active_q  <= pass_active_d;
      pass_tripped_q <= pass_tripped_d;
      vote_done_q    <= vote_strobe && (32'(stored_q) == DemandWords - 1);
    end
  end

  // output image
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_q <= '0;
    end else if (vote_strobe) begin
      image_q[store_group] <= vote_word;
    end
  end

  assign vote_done_o = vote_done_q;

  // The records follow the image that the outputs see, which a trip zeroes at once. A trip
  // leaves the words of the image register as they are, so the groups zeroed by the trip are
  // held as a mask until a pass stores them again.
  logic [DemandWords-1:0] zeroed_q;
  logic [DemandWords-1:0] zeroed_d;
  logic [DemandWords-1:0] recorded_set;
  logic [DemandWords-1:0] trip_clear;

  assign recorded_word = zeroed_q[store_group] ? '0 : image_q[store_group];

  always_comb begin
    for (int g = 0; g < DemandWords; g++) begin
      recorded_set[g] = !zeroed_q[g] && (image_q[g] != '0);
    end
  end

  // a group stored on the clock of the trip offers its own change
  always_comb begin
    trip_clear = '0;
    if (tripped_i) begin
      trip_clear = recorded_set;
      if (vote_strobe) begin
        trip_clear[store_group] = 1'b0;
      end
    end
    zeroed_d = zeroed_q | trip_clear;
    if (vote_strobe) begin
      zeroed_d[store_group] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroed_q <= '0;
    end else begin
      zeroed_q <= zeroed_d;
    end
  end

  // frame generator
  gen_state_e gen_state_q;
  gen_state_e gen_state_d;
  gen_state_e gen_state;
  logic [BeatWidth-1:0] beat_q;
  logic [BeatWidth-1:0] beat_d;
  logic [15:0] seq_q;
  logic [15:0] seq_d;
  logic trip_pending_q;
  logic trip_pending_d;
  logic cycle_pending_q;
  logic cycle_pending_d;
  logic [31:0] pending_cycle_q;
  logic [31:0] frame_cycle_q;
  logic [31:0] frame_cycle_d;
  logic frame_tripflag_q;
  logic frame_tripflag_d;
  pulse_cmd_t frame_pulse_q;
  pulse_cmd_t frame_pulse_d;
  pulse_cmd_t cycle_pulse;
  pair_role_e frame_role_q;
  logic frame_side_q;
  logic [PairEpochWidth-1:0] frame_epoch_q;
  logic can_load;
  logic can_start;
  logic reset_hold_q;
  logic load;
  logic load_last;
  logic load_end;
  logic load_crc_data;
  logic cycle_frame_built;
  logic start_cycle;
  logic start_trip;
  word_t load_data;
  word_t beat_data;
  logic beat_ready;
  logic frame_open;
  logic image_beat;
  logic [GroupWidth-1:0] beat_group;
  logic [31:0] frame_crc;
  logic [31:0] payload_crc;
  logic [31:0] payload_crc_q;

  // presented beat
  logic out_valid_q;
  word_t out_data_q;
  logic out_last_q;
  logic out_end_q;
  logic out_cycle_frame_q;
  logic out_cycle_frame_d;
  logic out_transfer;
  logic frame_whole;
  logic frame_start_q;

  // The safe state latches the causes present at reset on the first clock after it and reports
  // them as a new trip. No frame starts before that clock, so that they cannot cut the trip frame
  // of the reset.
  assign can_load = !out_valid_q || m_tready_i;
  assign can_start = can_load && !reset_hold_q;
  assign out_transfer = out_valid_q && m_tready_i;
  assign frame_whole = out_transfer && out_end_q;

  // A new cause cuts any frame being generated, and a new vote pass cuts a per-cycle frame
  // that is still open, because its image words are about to be overwritten.
  always_comb begin
    gen_state = gen_state_q;
    if ((trip_new_i && frame_open) || (vote_start_i && gen_state_q == GEN_CYCLE)) begin
      gen_state = GEN_CUT;
    end
  end

  assign frame_open = gen_state_q == GEN_CYCLE || gen_state_q == GEN_TRIP;
  assign image_beat = beat_q >= BeatWidth'(BeatImage) && beat_q < BeatWidth'(BeatCrc);
  assign beat_group = GroupWidth'(beat_q - BeatWidth'(BeatImage));

  // header words
  hdr_word0_t header_word;
  hdr_word2_t length_word;

  always_comb begin
    header_word        = '0;
    header_word.ftype  = FT_OUTPUT;
    header_word.seq    = seq_q;
    length_word        = '0;
    length_word.length = 16'(OutPayloadWords);
  end

  // words of the open frame
  always_comb begin
    beat_data  = '0;
    beat_ready = 1'b1;
    if (beat_q == BeatWidth'(BeatCycle)) begin
      beat_data = frame_cycle_q;
    end else if (beat_q == BeatWidth'(BeatLength)) begin
      beat_data = length_word;
      beat_data[HeaderRoleLsb+:$bits(pair_role_e)] = frame_role_q;
      beat_data[HeaderSide] = frame_side_q;
    end else if (beat_q == BeatWidth'(BeatFlags)) begin
      beat_data[FlagEpochLsb+:PairEpochWidth] = frame_epoch_q;
      beat_data[FlagTrip] = frame_tripflag_q;
      beat_data[FlagPulse] = frame_pulse_q.valid;
      beat_data[FlagGroupLsb+:GroupWidth] = frame_pulse_q.group;
    end else if (beat_q == BeatWidth'(BeatMask)) begin
      beat_data = frame_pulse_q.mask;
    end else if (beat_q == BeatWidth'(BeatCrc)) begin
      beat_data = frame_crc;
    end else if (image_beat && !frame_tripflag_q) begin
      beat_data  = image_q[beat_group];
      beat_ready = {1'b0, beat_group} < stored_q;
    end
  end

  always_comb begin
    gen_state_d       = gen_state;
    beat_d            = beat_q;
    seq_d             = seq_q;
    trip_pending_d    = trip_pending_q || trip_new_i;
    cycle_pending_d   = cycle_pending_q || vote_start_i;
    frame_cycle_d     = frame_cycle_q;
    frame_tripflag_d  = frame_tripflag_q;
    frame_pulse_d     = frame_pulse_q;
    load              = 1'b0;
    load_data         = '0;
    load_last         = 1'b0;
    load_end          = 1'b0;
    load_crc_data     = 1'b0;
    start_cycle       = 1'b0;
    start_trip        = 1'b0;
    out_cycle_frame_d = out_cycle_frame_q;

    unique case (gen_state)
      GEN_CUT: begin
        if (can_load) begin
          load        = 1'b1;
          load_last   = 1'b1;
          gen_state_d = GEN_IDLE;
        end
      end

      GEN_CYCLE, GEN_TRIP: begin
        if (can_load && beat_ready) begin
          load          = 1'b1;
          load_data     = beat_data;
          load_crc_data = beat_q != BeatWidth'(BeatCrc);
          beat_d        = beat_q + 1'b1;
          if (beat_q == BeatWidth'(BeatCrc)) begin
            load_last   = 1'b1;
            load_end    = 1'b1;
            gen_state_d = GEN_IDLE;
          end
        end
      end

      GEN_IDLE: begin
        if (can_start && (trip_pending_q || trip_new_i)) begin
          start_trip       = 1'b1;
          trip_pending_d   = 1'b0;
          gen_state_d      = GEN_TRIP;
          frame_cycle_d    = eval_cycle_i;
          frame_tripflag_d = 1'b1;
          frame_pulse_d    = '0;
        end else if (can_start && (cycle_pending_q || vote_start_i)) begin
          start_cycle      = 1'b1;
          cycle_pending_d  = 1'b0;
          gen_state_d      = GEN_CYCLE;
          frame_cycle_d    = vote_start_i ? eval_cycle_i : pending_cycle_q;
          frame_tripflag_d = tripped_i || (pass_tripped_q && !vote_start_i);
          frame_pulse_d    = frame_tripflag_d ? '0 : cycle_pulse;
        end
        if (start_trip || start_cycle) begin
          load              = 1'b1;
          load_crc_data     = 1'b1;
          load_data         = header_word;
          seq_d             = seq_q + 1'b1;
          beat_d            = BeatWidth'(1);
          out_cycle_frame_d = start_cycle;
        end
      end
    endcase
  end

  ery_crc32c u_frame_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start_trip || start_cycle),
      .valid_i(load_crc_data),
      .data_i (load_data),
      .crc_o  (frame_crc)
  );

  // payload CRC, leaving out the header
  ery_crc32c u_payload_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start_trip || start_cycle),
      .valid_i(load_crc_data && frame_open && beat_q >= BeatWidth'(BeatFlags)),
      .data_i (load_data),
      .crc_o  (payload_crc)
  );

  // The end beat of a generated frame is never cut, so the CRC is taken when it is loaded.
  assign cycle_frame_built = load_end && gen_state_q == GEN_CYCLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_crc_q <= '0;
    end else if (cycle_frame_built) begin
      payload_crc_q <= payload_crc;
    end
  end

  assign payload_crc_o = payload_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q      <= GEN_IDLE;
      beat_q           <= '0;
      seq_q            <= '0;
      trip_pending_q   <= 1'b1;
      cycle_pending_q  <= 1'b0;
      pending_cycle_q  <= '0;
      frame_cycle_q    <= '0;
      frame_tripflag_q <= 1'b1;
      frame_pulse_q    <= '0;
      frame_role_q     <= ROLE_ALONE;
      frame_side_q     <= 1'b0;
      frame_epoch_q    <= '0;
      frame_start_q    <= 1'b0;
      reset_hold_q     <= 1'b1;
    end else begin
      gen_state_q      <= gen_state_d;
      beat_q           <= beat_d;
      seq_q            <= seq_d;
      trip_pending_q   <= trip_pending_d;
      cycle_pending_q  <= cycle_pending_d;
      frame_cycle_q    <= frame_cycle_d;
      frame_tripflag_q <= frame_tripflag_d;
      frame_pulse_q    <= frame_pulse_d;
      frame_start_q    <= start_cycle;
      reset_hold_q     <= 1'b0;
      if (vote_start_i) begin
        pending_cycle_q <= eval_cycle_i;
      end
      if (start_trip || start_cycle) begin
        frame_role_q  <= out_role_i;
        frame_side_q  <= side_i && out_role_i != ROLE_ALONE;
        frame_epoch_q <= epoch_i;
      end
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q       <= 1'b0;
      out_data_q        <= '0;
      out_last_q        <= 1'b0;
      out_end_q         <= 1'b0;
      out_cycle_frame_q <= 1'b0;
    end else if (load) begin
      out_valid_q       <= 1'b1;
      out_data_q        <= load_data;
      out_last_q        <= load_last;
      out_end_q         <= load_end;
      out_cycle_frame_q <= out_cycle_frame_d;
    end else if (m_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign m_tvalid_o = out_valid_q;
  assign m_tdata_o = out_data_q;
  assign m_tlast_o = out_last_q;
  assign frame_start_o = frame_start_q;

  // The frame registers hold until the next header is loaded, which cannot happen before the
  // end beat has transferred.
  assign frame_end_o = frame_whole && out_cycle_frame_q;
  assign frame_end_tripflag_o = frame_tripflag_q;

  // trip frame flag and frame count
  logic trip_accepted_q;
  logic [31:0] frames_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_accepted_q <= 1'b0;
      frames_q        <= '0;
    end else begin
      if (trip_new_i) begin
        trip_accepted_q <= 1'b0;
      end else if (frame_whole && !out_cycle_frame_q) begin
        trip_accepted_q <= 1'b1;
      end
      if (frame_whole && frames_q != '1) begin
        frames_q <= frames_q + 1'b1;
      end
    end
  end

  assign trip_frame_accepted_o = trip_accepted_q;
  assign output_frames_o = frames_q;

  // readback receiver
  logic rx_good;
  logic rx_tripflag;
  logic rx_pulse_passed;
  logic [NumGroups-1:0] rx_mismatch;
  logic [31:0] rx_cycle;
  logic frame_standby;

  assign frame_standby = frame_role_q == ROLE_STANDBY;

  ery_out_readback u_readback (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .image_i          (image_q),
      .frame_built_i    (cycle_frame_built),
      .frame_whole_i    (frame_whole),
      .frame_cycle_i    (frame_cycle_q),
      .frame_tripflag_i (frame_tripflag_q),
      .frame_pulse_i    (frame_pulse_q.valid),
      .frame_group_i    (frame_pulse_q.group),
      .frame_per_cycle_i(out_cycle_frame_q),
      .frame_standby_i  (frame_standby),
      .store_valid_i    (vote_strobe),
      .store_group_i    (store_group),
      .store_word_i     (vote_word),
      .s_tvalid_i       (s_tvalid_i),
      .s_tready_o       (s_tready_o),
      .s_tdata_i        (s_tdata_i),
      .s_tlast_i        (s_tlast_i),
      .good_o           (rx_good),
      .tripflag_o       (rx_tripflag),
      .pulse_passed_o   (rx_pulse_passed),
      .mismatch_o       (rx_mismatch),
      .cycle_o          (rx_cycle),
      .alarm_o          (readback_alarm_o),
      .faults_o         (readback_faults_o),
      .pulse_result_o   (pulse_result_o),
      .pair_good_o      (readback_good_o),
      .pair_cycle_o     (readback_cycle_o),
      .pair_checked_o   (readback_checked_o),
      .pair_fault_o     (readback_fault_o)
  );

  // pulse test of the per-cycle frame and the job pulse command
  logic frame_cut;
  logic rx_image_good;

  // A readback with the trip flag answers a frame without a pulse test, so it never settles one.
  assign rx_image_good = rx_good && !rx_tripflag;

  assign frame_cut = gen_state == GEN_CUT && gen_state_q == GEN_CYCLE;

  ery_out_pulse u_pulse (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .vote_start_i      (vote_start_i),
      .vote_done_i       (vote_done_q),
      .tripped_i         (tripped_i),
      .primary_valid_i   (primary_valid_i),
      .primary_pulse_i   (primary_pulse_i),
      .pulse_cmd_i       (pulse_cmd_i),
      .pulse_cmd_taken_o (pulse_cmd_taken_o),
      .job_pulse_arm_i   (job_pulse_arm_i),
      .job_pulse_i       (job_pulse_i),
      .job_pulse_taken_o (job_pulse_taken_o),
      .job_pulse_done_o  (job_pulse_done_o),
      .job_pulse_result_o(job_pulse_result_o),
      .frame_start_i     (start_cycle),
      .frame_tripflag_i  (frame_tripflag_d),
      .frame_whole_i     (frame_whole),
      .frame_cut_i       (frame_cut),
      .readback_good_i   (rx_image_good),
      .readback_passed_i (rx_pulse_passed),
      .cycle_pulse_o     (cycle_pulse)
  );

  assign cycle_pulse_o = cycle_pulse;

  // output-change and readback events
  ery_out_events u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tripped_i     (tripped_i),
      .store_change_i(store_change),
      .store_group_i (store_group),
      .store_word_i  (vote_word),
      .trip_clear_i  (trip_clear),
      .rx_good_i     (rx_good),
      .rx_mismatch_i (rx_mismatch),
      .rx_cycle_i    (rx_cycle),
      .event_valid_o (event_valid_o),
      .event_o       (event_o)
  );

  // output stream
  `ERY_ASSERT(OutHeld_A, m_tvalid_o && !m_tready_i |=> m_tvalid_o, clk_i, rst_ni)
  `ERY_ASSERT(OutStable_A, m_tvalid_o && !m_tready_i |=> $stable({out_data_q, out_last_q}), clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(OutKnown_A, {m_tvalid_o, m_tlast_o}, clk_i, rst_ni)
  `ERY_ASSERT(OutDataKnown_A, m_tvalid_o |-> !$isunknown(m_tdata_o), clk_i, rst_ni)
  `ERY_ASSERT(FrameStartValid_A, frame_start_o |-> m_tvalid_o, clk_i, rst_ni)
  `ERY_ASSERT(FrameEndLast_A, frame_end_o |-> m_tlast_o, clk_i, rst_ni)
  `ERY_ASSERT(CutBeatZero_A, m_tvalid_o && m_tlast_o && !out_end_q |-> m_tdata_o == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(TripImageZero_A,
              load && frame_open && image_beat && frame_tripflag_q |-> load_data == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(BeatInFrame_A, frame_open |-> beat_q != '0 && 32'(beat_q) <= BeatCrc, clk_i, rst_ni)
  `ERY_ASSERT(ResetCausesNoCut_A, reset_hold_q |=> gen_state != GEN_CUT, clk_i, rst_ni)

  // vote pass
  `ERY_ASSERT(VoteInPass_A, vote_a_valid_i |-> pass_active_q, clk_i, rst_ni)
  `ERY_ASSERT(VoteBInPass_A, !vote_b_valid_i |-> pass_active_q, clk_i, rst_ni)
  `ERY_ASSERT(VoteGroupOrder_A, vote_a_valid_i && pass_active_q |-> vote_a_i.group == store_group,
              clk_i, rst_ni)
  `ERY_ASSERT(NoStartInPass_A, vote_start_i |-> !pass_active_q, clk_i, rst_ni)
  `ERY_ASSERT(StoredRange_A, 32'(stored_q) <= DemandWords, clk_i, rst_ni)

  // trip changes
  `ERY_ASSERT(TrippedRecordsZero_A, tripped_i |=> recorded_set == '0, clk_i, rst_ni)

  // readback and flags
  `ERY_ASSERT(TripAcceptClears_A, trip_new_i |=> !trip_frame_accepted_o, clk_i, rst_ni)

  // pairing
  `ERY_ASSERT_KNOWN(RoleKnown_A, {out_role_i, side_i, primary_valid_i}, clk_i, rst_ni)

endmodule
