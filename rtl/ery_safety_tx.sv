`include "ery_assert.svh"

module ery_safety_tx
  import ery_pkg::*;
  import ery_crc_pkg::*;
#(
    parameter int unsigned NumTypes = PeerTypes,
    parameter int unsigned MaxWords = PeerTelegramWords,
    parameter logic [8*NumTypes-1:0] TypeCodes = PeerTypeCodes,
    parameter logic [8*NumTypes-1:0] TypeWords = PeerTypeWords,
    parameter int unsigned BeatWidth = $clog2(MaxWords)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       m_tvalid_o,
    input  logic                       m_tready_i,
    output logic [WordWidth-1:0]       m_tdata_o,
    output logic                       m_tlast_o,
    input  logic [31:0]                tx_id_i,
    input  logic                       enable_event_i,
    input  logic                       disable_event_i,
    input  logic                       build_i,
    input  logic [SafetyTypeWidth-1:0] build_type_i,
    input  logic [23:0]                header_i,
    input  logic [31:0]                echo_i,
    output logic                       build_slot_o,
    output logic                       body_slot_o,
    output logic [BeatWidth-1:0]       body_index_o,
    input  logic [31:0]                body_word_i,
    input  logic                       mirror_load_i,
    input  peer_mirror_t               mirror_i,
    output logic                       load_o,
    output logic [31:0]                load_seq_o,
    output logic [31:0]                next_seq_o,
    output logic [31:0]                sent_o,
    output logic [31:0]                replaced_o
);

  typedef logic [SafetyTypeWidth-1:0] type_index_t;

  typedef struct packed {
    type_index_t kind;
    logic        slot;
    logic [31:0] header;
    logic [31:0] echo;
  } telegram_t;

  function automatic logic [31:0] inc32(logic [31:0] value, logic step);
    return (step && value != '1) ? value + 32'd1 : value;
  endfunction

  telegram_t            built;
  telegram_t            send_q;
  logic [31:0]          send_seq_q;
  logic                 send_valid_q;
  logic [BeatWidth-1:0] send_beat_q;
  logic [BeatWidth-1:0] send_last_beat;
  logic [31:0]          send_crc_q;
  telegram_t            queue_q;
  logic                 queue_valid_q;
  logic                 queue_load;
  logic                 send_last;
  logic                 slot_free;
  logic [31:0]          seq_base;
  logic [31:0]          seq_q;
  logic [31:0]          sent_q;
  logic [31:0]          replaced_q;
  logic                 replace;
  logic                 build_slot;

  assign built.kind   = build_type_i;
  assign built.slot   = build_slot;
  assign built.header = {safety_type_byte(32'(TypeCodes), build_type_i), header_i};
  assign built.echo   = echo_i;

  assign send_last_beat = BeatWidth'(safety_last_word(32'(TypeWords), send_q.kind));

  // A telegram starts when its first beat is first offered, since an offered beat must stay
  // until it is taken. Only a telegram queued behind one in flight can be replaced.
  assign send_last  = send_valid_q && m_tready_i && send_beat_q == send_last_beat;
  assign slot_free  = !send_valid_q || send_last;
  assign queue_load = queue_valid_q && !disable_event_i;
  assign seq_base   = enable_event_i ? '0 : mirror_load_i ? mirror_i.next_seq : seq_q;
  assign load_o     = slot_free && (queue_load || build_i);
  assign load_seq_o = seq_base;
  assign replace    = build_i && queue_valid_q && !slot_free;

  // A waiting telegram that starts on the last beat of the one sent takes over the stream,
  // so a build on that clock gets the slot that the ended telegram frees.
  always_comb begin
    if (!send_valid_q) begin
      build_slot = 1'b0;
    end else if (send_last && queue_load) begin
      build_slot = send_q.slot;
    end else begin
      build_slot = !send_q.slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q        <= '0;
      send_seq_q    <= '0;
      send_valid_q  <= 1'b0;
      send_beat_q   <= '0;
      send_crc_q    <= '0;
      queue_q       <= '0;
      queue_valid_q <= 1'b0;
      seq_q         <= '0;
      sent_q        <= '0;
      replaced_q    <= '0;
    end else begin
      seq_q      <= seq_base + 32'(load_o);
      sent_q     <= inc32(sent_q, send_last);
      replaced_q <= inc32(replaced_q, replace);

      if (send_valid_q && m_tready_i) begin
        send_beat_q <= send_beat_q + 1'b1;
        send_crc_q  <= crc32p4_word(send_crc_q, m_tdata_o);
      end
      if (send_last) begin
        send_valid_q <= 1'b0;
        send_beat_q  <= '0;
      end
      if (load_o) begin
        send_q       <= queue_load ? queue_q : built;
        send_seq_q   <= seq_base;
        send_valid_q <= 1'b1;
        send_beat_q  <= '0;
        send_crc_q   <= tx_id_i;
      end

      if (disable_event_i) begin
        queue_valid_q <= 1'b0;
      end else if (build_i && (queue_valid_q || !slot_free)) begin
        queue_q       <= built;
        queue_valid_q <= 1'b1;
      end else if (load_o) begin
        queue_valid_q <= 1'b0;
      end

    end
  end

  assign build_slot_o = build_slot;
  assign body_slot_o  = send_q.slot;
  assign body_index_o = send_beat_q - BeatWidth'(SafetyLeadWords);

  logic unused_mirror;
  assign unused_mirror = ^{mirror_i.held, mirror_i.mark_seq, mirror_i.rt_count, mirror_i.marked,
                           mirror_i.state};

  // beat select, the CRC on the last beat of the type
  always_comb begin
    m_tdata_o = ~send_crc_q;
    if (send_beat_q == BeatWidth'(0)) begin
      m_tdata_o = send_q.header;
    end else if (send_beat_q == BeatWidth'(1)) begin
      m_tdata_o = send_seq_q;
    end else if (send_beat_q == BeatWidth'(2)) begin
      m_tdata_o = send_q.echo;
    end else if (send_beat_q < send_last_beat) begin
      m_tdata_o = body_word_i;
    end
  end

  assign m_tvalid_o = send_valid_q;
  assign m_tlast_o  = send_valid_q && send_beat_q == send_last_beat;
  assign next_seq_o = seq_q;
  assign sent_o     = sent_q;
  assign replaced_o = replaced_q;

  // checks

  `ERY_ASSERT_INIT(TypesFit_A, NumTypes >= 1 && NumTypes <= 2 ** SafetyTypeWidth)
  `ERY_ASSERT_INIT(BeatFits_A, MaxWords >= SafetyMinWords && MaxWords <= 2 ** BeatWidth)
  `ERY_ASSERT(BuildTypeInRange_A, build_i |-> 32'(build_type_i) < NumTypes, clk_i, rst_ni)
  `ERY_ASSERT(BeatInRange_A, send_beat_q <= send_last_beat, clk_i, rst_ni)
  `ERY_ASSERT(BeatOrder_A, m_tvalid_o && m_tready_i && !m_tlast_o |=>
                           send_beat_q == $past(send_beat_q) + 1'b1, clk_i, rst_ni)
  `ERY_ASSERT(StartsAtHeader_A, m_tvalid_o && !$past(m_tvalid_o) |-> send_beat_q == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(TxHeld_A, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(m_tdata_o) &&
                        $stable(m_tlast_o), clk_i, rst_ni)
  `ERY_ASSERT(TxWhole_A, m_tvalid_o && !(m_tready_i && m_tlast_o) |=> m_tvalid_o, clk_i, rst_ni)
  `ERY_ASSERT(QueueOnlyBehindSend_A, queue_valid_q |-> send_valid_q, clk_i, rst_ni)
  `ERY_ASSERT(QueueOtherSlot_A, queue_valid_q |-> queue_q.slot != send_q.slot, clk_i, rst_ni)
  `ERY_ASSERT(BuildSlotFree_A, build_i && send_valid_q && !(send_last && queue_load) |->
                               build_slot_o != send_q.slot, clk_i, rst_ni)
  `ERY_ASSERT(LoadOnlyWhenFree_A, load_o |-> slot_free, clk_i, rst_ni)
  `ERY_COVER(Replace_C, replace, clk_i, rst_ni)
  `ERY_COVER(BuildAsQueueStarts_C, build_i && send_last && queue_load, clk_i, rst_ni)

endmodule
