`include "ery_assert.svh"

module ery_chan_rx
  import ery_pkg::*;
  import ery_crc_pkg::*;
#(
    parameter int unsigned ChanId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // channel link
    input  logic                 s_tvalid_i,
    output logic                 s_tready_o,
    input  logic [WordWidth-1:0] s_tdata_i,
    input  logic                 s_tlast_i,

    // cycle sequencer
    input  logic              win_active_i,
    input  logic       [31:0] win_cycle_i,
    input  logic              win_bank_i,
    input  logic              freeze_i,
    input  logic              relearn_i,
    output logic              done_o,
    output rx_status_t        status_o,

    // image bank write port
    output logic                      wr_en_o,
    output logic                      wr_bank_o,
    output logic [ImageAddrWidth-1:0] wr_addr_o,
    output logic [     WordWidth-1:0] wr_data_o,

    // state and loopback frames
    output logic                        side_valid_o,
    output frame_type_e                 side_type_o,
    output logic        [WordWidth-1:0] side_data_o,
    output logic                        side_last_o,
    output logic                        side_ok_o
);

  // The beat index covers the largest declared length plus header and CRC, and saturates
  // above it, so an endless frame can never wrap onto a matching length.
  localparam int unsigned IndexWidth = 17;
  localparam int unsigned SeqWidth = 16;
  localparam logic [IndexWidth-1:0] FirstPayload = IndexWidth'(HeaderWords);
  localparam logic [IndexWidth-1:0] LastPayload = IndexWidth'(HeaderWords + CyclePayloadWords - 1);

  typedef struct packed {
    logic crc;
    logic seq;
    logic cycle;
    logic length;
    logic id;
    logic ftype;
    logic window;
    logic late;
    logic babble;
  } frame_faults_t;

  // link
  logic                               ready_q;
  logic                               synced_q;
  logic                               in_frame_q;
  logic          [    IndexWidth-1:0] index_q;
  logic                               beat;
  logic                               frame_beat;
  logic                               first;
  logic                               last;
  hdr_word0_t                         header0;
  hdr_word2_t                         header2;
  logic                               unused_header2;

  // header captured from the first three beats
  frame_type_e                        frame_type_q;
  logic                               is_cycle_q;
  logic                               is_side_q;
  logic                               id_bad_q;
  logic                               type_bad_q;
  logic          [      SeqWidth-1:0] seq_value_q;
  logic                               seq_match_q;
  logic                               cycle_bad_q;
  logic          [    IndexWidth-1:0] length_end_q;
  logic                               length_rule_bad_q;
  logic                               type_cycle;
  logic                               type_side;
  logic                               length_rule_bad;

  // arrival
  logic                               win_active_q;
  logic                               win_bank_q;
  logic                               started_in_window_q;
  logic                               same_window_q;
  logic                               same_window_d;
  logic                               babble_q;
  logic                               window_start;
  logic                               window_live;
  logic                               frame_cycle;
  logic                               frame_side;
  logic                               frame_started_in_window;
  logic                               frame_babble;

  // per-window bookkeeping
  logic                               ended_q;
  logic                               frozen_q;
  logic                               done_q;
  logic                               window_ended;
  logic                               window_frozen;
  logic                               freeze_here;
  logic                               cycle_end;
  logic                               late_at_freeze;

  // checks
  logic          [     WordWidth-1:0] crc_value;
  logic                               crc_good;
  logic                               short_frame;
  logic                               checked;
  logic                               header_checked;
  frame_faults_t                      frame_faults;
  frame_faults_t                      faults_q;
  frame_faults_t                      verdict_faults;
  logic                               seq_known_q;
  logic          [      SeqWidth-1:0] seq_expected_q;
  rx_status_t                         status_q;

  // outputs
  logic                               write;
  logic                               wr_en_q;
  logic                               wr_bank_q;
  logic          [ImageAddrWidth-1:0] wr_addr_q;
  logic          [     WordWidth-1:0] wr_data_q;
  logic                               side_valid_q;
  frame_type_e                        side_type_q;
  logic          [     WordWidth-1:0] side_data_q;
  logic                               side_last_q;
  logic                               side_ok_q;

  // beat decode
  assign beat           = s_tvalid_i && ready_q;
  assign frame_beat     = beat && synced_q;
  assign first          = frame_beat && !in_frame_q;
  assign last           = frame_beat && s_tlast_i;

  assign header0        = hdr_word0_t'(s_tdata_i);
  assign header2        = hdr_word2_t'(s_tdata_i);
  assign unused_header2 = ^{header2.last_chunk, header2.reserved, header2.chunk_index};

  assign type_cycle     = header0.ftype == FT_CYCLE;
  assign type_side      = header0.ftype == FT_STATE || header0.ftype == FT_LOOPBACK;

  always_comb begin
    case (frame_type_q)
      FT_CYCLE:    length_rule_bad = header2.length != 16'(CyclePayloadWords);
      FT_STATE:    length_rule_bad = header2.length > 16'(StateChunkMaxWords);
      FT_LOOPBACK: length_rule_bad = header2.length > 16'(LoopbackMaxWords);
      default:     length_rule_bad = 1'b0;
    endcase
  end

  // link state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      synced_q   <= 1'b0;
      in_frame_q <= 1'b0;
      index_q    <= '0;
    end else begin
      ready_q <= 1'b1;
      if (beat && !synced_q && s_tlast_i) begin
        synced_q <= 1'b1;
      end
      if (frame_beat) begin
        in_frame_q <= !s_tlast_i;
        if (s_tlast_i) begin
          index_q <= '0;
        end else if (index_q != '1) begin
          index_q <= index_q + 1'b1;
        end
      end
    end
  end

  // header capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_type_q      <= FT_CYCLE;
      is_cycle_q        <= 1'b0;
      is_side_q         <= 1'b0;
      id_bad_q          <= 1'b0;
      type_bad_q        <= 1'b0;
      seq_value_q       <= '0;
      seq_match_q       <= 1'b0;
      cycle_bad_q       <= 1'b0;
      length_end_q      <= '0;
      length_rule_bad_q <= 1'b0;
    end else if (frame_beat) begin
      if (first) begin
        frame_type_q <= header0.ftype;
        is_cycle_q   <= type_cycle;
        is_side_q    <= type_side;
        id_bad_q     <= header0.id != 8'(ChanId);
        type_bad_q   <= !type_cycle && !type_side;
        seq_value_q  <= header0.seq;
        seq_match_q  <= header0.seq == seq_expected_q;
      end
      if (index_q == IndexWidth'(1)) begin
        cycle_bad_q <= s_tdata_i != win_cycle_i;
      end
      if (index_q == IndexWidth'(2)) begin
        length_end_q      <= IndexWidth'(header2.length) + IndexWidth'(HeaderWords);
        length_rule_bad_q <= length_rule_bad;
      end
    end
  end

  // window tracking
  // The bank toggles from one window to the next, which separates two windows that touch when
  // the window closes on the clock before the next one opens.
  assign window_start            = win_active_i && (!win_active_q || win_bank_i != win_bank_q);
  assign window_live             = win_active_i && !window_start;

  assign window_ended            = window_start ? 1'b0 : ended_q;
  assign window_frozen           = window_start ? 1'b0 : frozen_q;

  // a freeze on the opening clock belongs to the window before
  assign freeze_here             = freeze_i && !window_start;

  // frame attributes, taken from the beat itself on the first beat
  assign frame_cycle             = first ? type_cycle : is_cycle_q;
  assign frame_side              = first ? type_side : is_side_q;
  assign frame_started_in_window = first ? win_active_i : started_in_window_q;
  assign frame_babble            = first ? type_cycle && win_active_i && window_ended : babble_q;
  assign same_window_d           = first ? win_active_i : same_window_q && window_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_active_q        <= 1'b0;
      win_bank_q          <= 1'b0;
      started_in_window_q <= 1'b0;
      same_window_q       <= 1'b0;
      babble_q            <= 1'b0;
    end else begin
      win_active_q  <= win_active_i;
      win_bank_q    <= win_bank_i;
      same_window_q <= same_window_d;
      if (first) begin
        started_in_window_q <= win_active_i;
        babble_q            <= frame_babble;
      end
    end
  end

  // frame checks on the last beat
  ery_crc32c u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(beat && s_tlast_i),
      .valid_i(beat && !s_tlast_i),
      .data_i (s_tdata_i),
      .crc_o  (crc_value)
  );

  assign crc_good       = crc_value == s_tdata_i;
  assign short_frame    = index_q < FirstPayload;
  assign checked        = last && crc_good;
  assign header_checked = checked && !short_frame;

  always_comb begin
    frame_faults        = '0;
    frame_faults.crc    = last && !crc_good;
    frame_faults.length = checked && (short_frame || index_q != length_end_q || length_rule_bad_q);
    frame_faults.id     = header_checked && id_bad_q;
    frame_faults.ftype  = header_checked && type_bad_q;
    frame_faults.seq    = header_checked && seq_known_q && !seq_match_q;
    frame_faults.cycle  = header_checked && is_cycle_q && cycle_bad_q;
    frame_faults.window = header_checked && is_cycle_q && !started_in_window_q;
    frame_faults.late   = header_checked && is_cycle_q && started_in_window_q && !same_window_d;
    frame_faults.babble = header_checked && is_cycle_q && babble_q;
  end

  // the first cycle frame of the window ends inside it
  assign cycle_end = last && frame_cycle && frame_started_in_window && !frame_babble &&
                     same_window_d;

  // sequence tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_known_q    <= 1'b0;
      seq_expected_q <= '0;
    end else begin
      if (last && !crc_good) begin
        seq_known_q <= 1'b0;
      end else if (header_checked) begin
        seq_known_q    <= 1'b1;
        seq_expected_q <= seq_value_q + 1'b1;
      end
      if (relearn_i) begin
        seq_known_q <= 1'b0;
      end
    end
  end

  // per-window state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q  <= 1'b0;
      frozen_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      ended_q <= window_ended || cycle_end;
      frozen_q <= window_frozen || freeze_here;
      done_q   <= (done_q && !freeze_i && !window_start) ||
                  (cycle_end && !window_frozen && !freeze_here);
    end
  end

  // verdict
  assign late_at_freeze = in_frame_q && is_cycle_q && started_in_window_q &&
                          !(same_window_q && window_live);

  always_comb begin
    verdict_faults      = faults_q;
    verdict_faults.late = faults_q.late || late_at_freeze;
  end

  // Faults found on the freeze clock itself go to the next verdict, as do later ones.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faults_q <= '0;
      status_q <= '0;
    end else begin
      faults_q <= (freeze_i ? '0 : faults_q) | frame_faults;
      if (freeze_i) begin
        status_q.frame_ok <= ended_q && verdict_faults == '0;
        status_q.done     <= ended_q;
        status_q.crc      <= verdict_faults.crc;
        status_q.seq      <= verdict_faults.seq;
        status_q.cycle    <= verdict_faults.cycle;
        status_q.length   <= verdict_faults.length;
        status_q.id       <= verdict_faults.id;
        status_q.ftype    <= verdict_faults.ftype;
        status_q.window   <= verdict_faults.window;
        status_q.late     <= verdict_faults.late;
        status_q.missing  <= !ended_q;
        status_q.babble   <= verdict_faults.babble;
      end
    end
  end

  // image write
  assign write = frame_beat && !first && !s_tlast_i && is_cycle_q && started_in_window_q &&
                 !babble_q && same_window_d && index_q >= FirstPayload && index_q <= LastPayload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_bank_q <= 1'b0;
      wr_addr_q <= '0;
      wr_data_q <= '0;
    end else begin
      wr_en_q <= write;
      if (write) begin
        wr_bank_q <= win_bank_i;
        wr_addr_q <= ImageAddrWidth'(index_q - FirstPayload);
        wr_data_q <= s_tdata_i;
      end
    end
  end

  // side stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= 1'b0;
      side_type_q  <= FT_STATE;
      side_data_q  <= '0;
      side_last_q  <= 1'b0;
      side_ok_q    <= 1'b0;
    end else begin
      side_valid_q <= frame_beat && frame_side;
      if (frame_beat && frame_side) begin
        if (first) begin
          side_type_q <= header0.ftype;
        end else begin
          side_type_q <= frame_type_q;
        end
        side_data_q <= s_tdata_i;
        side_last_q <= s_tlast_i;
        side_ok_q   <= checked && !frame_faults.length && !frame_faults.id && !frame_faults.seq;
      end
    end
  end

  assign s_tready_o   = ready_q;
  assign done_o       = done_q;
  assign status_o     = status_q;
  assign wr_en_o      = wr_en_q;
  assign wr_bank_o    = wr_bank_q;
  assign wr_addr_o    = wr_addr_q;
  assign wr_data_o    = wr_data_q;
  assign side_valid_o = side_valid_q;
  assign side_type_o  = side_type_q;
  assign side_data_o  = side_data_q;
  assign side_last_o  = side_valid_q && side_last_q;
  assign side_ok_o    = side_valid_q && side_last_q && side_ok_q;

  // interface checks
  `ERY_ASSERT_KNOWN(ValidKnown_A, s_tvalid_i, clk_i, rst_ni)
  `ERY_ASSERT(BeatKnown_A, s_tvalid_i && s_tready_o |-> !$isunknown({s_tdata_i, s_tlast_i}), clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(SequencerKnown_A, {win_active_i, win_bank_i, freeze_i, relearn_i}, clk_i,
                    rst_ni)
  `ERY_ASSERT(FreezePulse_A, freeze_i |=> !freeze_i, clk_i, rst_ni)
  `ERY_ASSERT(RelearnPulse_A, relearn_i |=> !relearn_i, clk_i, rst_ni)
  `ERY_ASSERT(ReadyHeld_A, s_tready_o |=> s_tready_o, clk_i, rst_ni)

  // invariants
  `ERY_ASSERT(CrcIdle_A, synced_q && !in_frame_q |-> crc_value == ~CRC32C_INIT, clk_i, rst_ni)
  `ERY_ASSERT(IndexIdle_A, !in_frame_q |-> index_q == '0, clk_i, rst_ni)
  `ERY_ASSERT(StatusHeld_A, !freeze_i |=> $stable(status_o), clk_i, rst_ni)
  `ERY_ASSERT(FrameOkEnded_A, status_o.frame_ok |-> status_o.done && !status_o.missing, clk_i,
              rst_ni)
  `ERY_ASSERT(FrameOkArrival_A,
              status_o.frame_ok |-> !status_o.window && !status_o.late && !status_o.babble, clk_i,
              rst_ni)
  `ERY_ASSERT(FrameOkCrc_A, status_o.frame_ok |-> !status_o.crc && !status_o.length, clk_i, rst_ni)
  `ERY_ASSERT(
      FrameOkHeader_A,
      status_o.frame_ok |-> !status_o.seq && !status_o.cycle && !status_o.id && !status_o.ftype,
      clk_i, rst_ni)
  `ERY_ASSERT(DoneHeld_A, done_o && !freeze_i && !window_start |=> done_o, clk_i, rst_ni)
  `ERY_ASSERT(DoneOnce_A, done_o |-> ended_q && !frozen_q, clk_i, rst_ni)

  // outputs
  `ERY_ASSERT(WriteInWindow_A, write |-> win_active_i && synced_q, clk_i, rst_ni)
  `ERY_ASSERT(WriteAddrRange_A, wr_en_o |-> 32'(wr_addr_o) < CyclePayloadWords, clk_i, rst_ni)
  `ERY_ASSERT(WriteNotBabble_A, write |-> !babble_q, clk_i, rst_ni)
  `ERY_ASSERT(SideLastValid_A, side_last_o |-> side_valid_o, clk_i, rst_ni)
  `ERY_ASSERT(SideOkLast_A, side_ok_o |-> side_last_o, clk_i, rst_ni)
  `ERY_ASSERT(SideType_A, side_valid_o |-> side_type_o inside {FT_STATE, FT_LOOPBACK}, clk_i,
              rst_ni)

  // corner cases
  `ERY_COVER(LastOnCloseClock_C, cycle_end && win_active_i && !window_start ##1 !win_active_i,
             clk_i, rst_ni)
  `ERY_COVER(LateAtFreeze_C, freeze_i && late_at_freeze, clk_i, rst_ni)
  `ERY_COVER(BabbleFrame_C, frame_faults.babble, clk_i, rst_ni)
  `ERY_COVER(EarlyFrame_C, frame_faults.window, clk_i, rst_ni)
  `ERY_COVER(RelearnMidFrame_C, relearn_i && in_frame_q, clk_i, rst_ni)
  `ERY_COVER(TouchingWindows_C, window_start && win_active_q, clk_i, rst_ni)

endmodule
