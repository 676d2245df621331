`include "ery_assert.svh"

module ery_out_readback
  import ery_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic          [DemandWords-1:0][WordWidth-1:0] image_i,
    input  logic                                           frame_built_i,
    input  logic                                           frame_whole_i,
    input  logic          [           31:0]                frame_cycle_i,
    input  logic                                           frame_tripflag_i,
    input  logic                                           frame_pulse_i,
    input  logic          [ GroupWidth-1:0]                frame_group_i,
    input  logic                                           frame_per_cycle_i,
    input  logic                                           frame_standby_i,
    input  logic                                           store_valid_i,
    input  logic          [ GroupWidth-1:0]                store_group_i,
    input  logic          [  WordWidth-1:0]                store_word_i,
    input  logic                                           s_tvalid_i,
    output logic                                           s_tready_o,
    input  logic          [  WordWidth-1:0]                s_tdata_i,
    input  logic                                           s_tlast_i,
    output logic                                           good_o,
    output logic                                           tripflag_o,
    output logic                                           pulse_passed_o,
    output logic          [  NumGroups-1:0]                mismatch_o,
    output logic          [           31:0]                cycle_o,
    output logic          [  NumGroups-1:0]                alarm_o,
    output logic          [           15:0]                faults_o,
    output pulse_result_t                                  pulse_result_o,
    output logic                                           pair_good_o,
    output logic          [           31:0]                pair_cycle_o,
    output logic                                           pair_checked_o,
    output logic                                           pair_fault_o
);

  // beats of a readback frame, laid out as an output frame
  localparam int unsigned FrameWords = HeaderWords + OutPayloadWords + 1;
  localparam int unsigned BeatWidth = $clog2(FrameWords + 1);
  localparam int unsigned BeatCycle = 1;
  localparam int unsigned BeatLength = 2;
  localparam int unsigned BeatFlags = HeaderWords;
  localparam int unsigned BeatMask = HeaderWords + 1;
  localparam int unsigned BeatImage = HeaderWords + 2;
  localparam int unsigned BeatCrc = FrameWords - 1;
  localparam int unsigned RxIndexMax = (1 << BeatWidth) - 1;

  // payload word 0
  localparam int unsigned FlagTrip = 0;
  localparam int unsigned FlagPulse = 1;
  localparam int unsigned FlagPassed = 2;

  typedef logic [WordWidth-1:0] word_t;

  // Groups whose word a vote pass changed since the end beat of the last per-cycle frame was
  // generated. A frame whose end beat is generated is always sent whole, and the pass of the
  // next frame stores no word before that clock, so the mask of each frame is taken then. A word
  // that changes and changes back counts as changed, which leaves it out of the pair check.
  logic [NumGroups-1:0] changed_q;
  logic [NumGroups-1:0] changed_d;
  logic [NumGroups-1:0] unchanged;
  logic prev_tripflag_q;

  always_comb begin
    changed_d = changed_q;
    if (frame_built_i) begin
      changed_d = '0;
    end
    if (store_valid_i && store_word_i != image_i[store_group_i]) begin
      changed_d[store_group_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q       <= '0;
      prev_tripflag_q <= 1'b1;
    end else begin
      changed_q <= changed_d;
      if (frame_built_i) begin
        prev_tripflag_q <= frame_tripflag_i;
      end
    end
  end

  // a trip flag in the frame before leaves no energized output to compare
  assign unchanged = prev_tripflag_q ? '0 : ~changed_q;

  // The next vote pass can overwrite the image register before the end beat of a frame has been
  // taken, so the image and mask of a frame without the trip flag are copied when its end beat
  // is generated, and become the image basis when it is sent whole.
  logic image_built;
  logic built_pending_q;
  logic [DemandWords-1:0][WordWidth-1:0] built_image_q;
  logic [NumGroups-1:0] built_unchanged_q;

  assign image_built = frame_built_i && !frame_tripflag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_pending_q   <= 1'b0;
      built_image_q     <= '0;
      built_unchanged_q <= '0;
    end else begin
      if (frame_built_i) begin
        built_pending_q <= 1'b1;
      end else if (frame_whole_i && frame_per_cycle_i) begin
        built_pending_q <= 1'b0;
      end
      if (image_built) begin
        built_image_q     <= image_i;
        built_unchanged_q <= unchanged;
      end
    end
  end

  // Each value of the trip flag has its own basis, the last frame sent whole with that flag. The
  // zero basis (trip flag) has an all-zero image.
  logic image_frame_whole;
  logic zero_frame_whole;
  logic image_valid_q;
  logic [31:0] image_cycle_q;
  logic image_pulse_q;
  logic [GroupWidth-1:0] image_group_q;
  logic image_standby_q;
  logic [NumGroups-1:0] image_unchanged_q;
  logic [DemandWords-1:0][WordWidth-1:0] image_basis_q;
  logic zero_valid_q;
  logic [31:0] zero_cycle_q;
  logic zero_per_cycle_q;

  assign image_frame_whole = frame_whole_i && !frame_tripflag_i;
  assign zero_frame_whole  = frame_whole_i && frame_tripflag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_valid_q     <= 1'b0;
      image_cycle_q     <= '0;
      image_pulse_q     <= 1'b0;
      image_group_q     <= '0;
      image_standby_q   <= 1'b0;
      image_unchanged_q <= '0;
      image_basis_q     <= '0;
      zero_valid_q      <= 1'b0;
      zero_cycle_q      <= '0;
      zero_per_cycle_q  <= 1'b0;
    end else begin
      if (image_frame_whole) begin
        image_valid_q     <= 1'b1;
        image_cycle_q     <= frame_cycle_i;
        image_pulse_q     <= frame_pulse_i;
        image_group_q     <= frame_group_i;
        image_standby_q   <= frame_standby_i;
        image_unchanged_q <= built_unchanged_q;
        image_basis_q     <= built_image_q;
      end
      if (zero_frame_whole) begin
        zero_valid_q     <= 1'b1;
        zero_cycle_q     <= frame_cycle_i;
        zero_per_cycle_q <= frame_per_cycle_i;
      end
    end
  end

  // receiver
  logic rx_ready_q;
  logic rx_beat;
  logic [BeatWidth-1:0] rx_index_q;
  logic rx_type_ok_q;
  logic rx_length_ok_q;
  logic [31:0] rx_cycle_q;
  logic [FlagPassed:0] rx_flags_q;
  word_t rx_fail_q;
  logic [NumGroups-1:0] rx_mismatch_q;
  logic [NumGroups-1:0] rx_dropped_q;
  logic rx_image_moved_q;
  logic [31:0] rx_crc;
  logic [GroupWidth-1:0] rx_group;
  logic rx_tripflag;
  logic rx_end;
  logic rx_basis_ok;
  logic rx_good;
  word_t basis_word;
  logic [NumGroups-1:0] alarm_q;
  logic [15:0] faults_q;
  pulse_result_t pulse_result_q;

  assign rx_beat = s_tvalid_i && rx_ready_q;
  assign rx_end = rx_beat && s_tlast_i;
  assign rx_group = GroupWidth'(rx_index_q - BeatWidth'(BeatImage));
  assign rx_tripflag = rx_flags_q[FlagTrip];

  // image of the answered frame, chosen by the flag word that precedes the image words
  assign basis_word = rx_tripflag ? '0 : image_basis_q[rx_group];

  // The zero basis is the same image for every cycle, so a trip frame sent whole during a
  // reception leaves the compare valid. An image frame sent whole then has already replaced
  // the words that the beats before it were compared with.
  always_comb begin
    if (rx_tripflag) begin
      rx_basis_ok = zero_valid_q && (rx_cycle_q == zero_cycle_q);
    end else begin
      rx_basis_ok = image_valid_q && (rx_cycle_q == image_cycle_q) && !rx_image_moved_q;
    end
  end

  assign rx_good = rx_end && (rx_index_q == BeatWidth'(BeatCrc)) && (s_tdata_i == rx_crc) &&
      rx_type_ok_q && rx_length_ok_q && rx_basis_ok;

  ery_crc32c u_rx_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(rx_beat && rx_index_q == '0),
      .valid_i(rx_beat && !s_tlast_i),
      .data_i (s_tdata_i),
      .crc_o  (rx_crc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ready_q       <= 1'b0;
      rx_index_q       <= '0;
      rx_type_ok_q     <= 1'b0;
      rx_length_ok_q   <= 1'b0;
      rx_cycle_q       <= '0;
      rx_flags_q       <= '0;
      rx_fail_q        <= '0;
      rx_mismatch_q    <= '0;
      rx_dropped_q     <= '0;
      rx_image_moved_q <= 1'b0;
    end else begin
      rx_ready_q <= 1'b1;
      if (rx_end) begin
        rx_index_q <= '0;
      end else if (rx_beat && 32'(rx_index_q) != RxIndexMax) begin
        rx_index_q <= rx_index_q + 1'b1;
      end

      // image basis moved during a reception
      if (rx_end) begin
        rx_image_moved_q <= 1'b0;
      end else if ((rx_beat || rx_index_q != '0) && image_frame_whole) begin
        rx_image_moved_q <= 1'b1;
      end

      if (rx_beat) begin
        if (rx_index_q == '0) begin
          rx_type_ok_q <= s_tdata_i[31:24] == FT_READBACK;
        end
        if (rx_index_q == BeatWidth'(BeatCycle)) begin
          rx_cycle_q <= s_tdata_i;
        end
        if (rx_index_q == BeatWidth'(BeatLength)) begin
          rx_length_ok_q <= s_tdata_i[15:0] == 16'(OutPayloadWords);
        end
        if (rx_index_q == BeatWidth'(BeatFlags)) begin
          rx_flags_q <= s_tdata_i[FlagPassed:0];
        end
        if (rx_index_q == BeatWidth'(BeatMask)) begin
          rx_fail_q <= s_tdata_i;
        end
        if (rx_index_q >= BeatWidth'(BeatImage) && rx_index_q < BeatWidth'(BeatCrc)) begin
          rx_mismatch_q[rx_group] <= s_tdata_i != basis_word;
          rx_dropped_q[rx_group]  <= (basis_word & ~s_tdata_i) != '0;
        end
      end
    end
  end

  // results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_q        <= '0;
      faults_q       <= '0;
      pulse_result_q <= '0;
    end else if (rx_end) begin
      if (rx_good) begin
        alarm_q <= rx_mismatch_q;
        if (!rx_tripflag && image_pulse_q && !image_standby_q) begin
          pulse_result_q.valid     <= rx_flags_q[FlagPulse];
          pulse_result_q.pass      <= rx_flags_q[FlagPassed];
          pulse_result_q.group     <= image_group_q;
          pulse_result_q.fail_mask <= rx_fail_q;
        end
      end else if (faults_q != '1) begin
        faults_q <= faults_q + 1'b1;
      end
    end
  end

  // pair readback check, on the image basis alone
  logic pair_check;
  logic [NumGroups-1:0] pulsed_group;
  logic pair_good_q;
  logic [31:0] pair_cycle_q;
  logic pair_checked_q;
  logic pair_fault_q;

  always_comb begin
    pulsed_group = '0;
    if (image_pulse_q) begin
      pulsed_group[image_group_q] = 1'b1;
    end
  end

  assign pair_check = rx_good && !rx_tripflag && image_standby_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_good_q    <= 1'b0;
      pair_cycle_q   <= '0;
      pair_checked_q <= 1'b0;
      pair_fault_q   <= 1'b0;
    end else begin
      pair_good_q    <= rx_good && (!rx_tripflag || zero_per_cycle_q);
      pair_checked_q <= pair_check;
      pair_fault_q   <= pair_check && (rx_dropped_q & image_unchanged_q & ~pulsed_group) != '0;
      if (rx_good) begin
        pair_cycle_q <= rx_cycle_q;
      end
    end
  end

  assign s_tready_o = rx_ready_q;
  assign good_o = rx_good;
  assign tripflag_o = rx_tripflag;
  assign pulse_passed_o = rx_flags_q[FlagPulse] && rx_flags_q[FlagPassed];
  assign mismatch_o = rx_mismatch_q;
  assign cycle_o = rx_cycle_q;
  assign alarm_o = alarm_q;
  assign faults_o = faults_q;
  assign pulse_result_o = pulse_result_q;
  assign pair_good_o = pair_good_q;
  assign pair_cycle_o = pair_cycle_q;
  assign pair_checked_o = pair_checked_q;
  assign pair_fault_o = pair_fault_q;

  `ERY_ASSERT(RxReadyHeld_A, s_tready_o |=> s_tready_o, clk_i, rst_ni)
  `ERY_ASSERT(GoodAtEnd_A, good_o |-> rx_end && (tripflag_o ? zero_valid_q : image_valid_q), clk_i,
              rst_ni)
  `ERY_ASSERT(TripFrameNoPulse_A, zero_frame_whole |-> !frame_pulse_i, clk_i, rst_ni)
  `ERY_ASSERT(ImageFramePerCycle_A, image_frame_whole |-> frame_per_cycle_i, clk_i, rst_ni)
  `ERY_ASSERT(BuiltBeforeWhole_A, frame_whole_i && frame_per_cycle_i |-> built_pending_q, clk_i,
              rst_ni)
  `ERY_ASSERT(BuiltOneAtATime_A, frame_built_i |-> !built_pending_q && !frame_whole_i, clk_i,
              rst_ni)
  `ERY_ASSERT(AlarmOnGood_A, !(rx_end && rx_good) |=> $stable(alarm_o), clk_i, rst_ni)
  `ERY_ASSERT(FaultsOnBad_A, !(rx_end && !rx_good) |=> $stable(faults_o), clk_i, rst_ni)
  `ERY_ASSERT(PairFaultChecked_A, pair_fault_o |-> pair_checked_o, clk_i, rst_ni)
  `ERY_ASSERT(PairCheckedGood_A, pair_checked_o |-> pair_good_o, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(GoodKnown_A, {s_tready_o, good_o}, clk_i, rst_ni)

endmodule
