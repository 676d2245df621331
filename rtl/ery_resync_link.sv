`include "ery_assert.svh"

module ery_resync_link
  import ery_pkg::*;
#(
    localparam int unsigned ChunkWidth = $clog2(StateChunkMaxWords + 1),
    localparam int unsigned IndexWidth = $clog2(SnapshotMaxChunks + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // engine state
    input logic                   start_i,
    input logic                   run_i,
    input logic                   stop_i,
    input logic                   close_i,
    input logic                   commit_i,
    input logic [ChanIdWidth-1:0] chan_i,
    input logic [ChanIdWidth-1:0] donor_i,
    input logic [           31:0] cycle_i,

    // donor link requests
    input  logic                  request_i,
    input  logic                  credit_due_i,
    input  logic [IndexWidth-1:0] credit_index_i,
    output logic                  donor_idle_o,
    output logic                  rejoin_idle_o,
    output logic                  credit_sent_o,

    // rejoiner link requests
    input  logic                  start_owed_i,
    input  logic                  chunk_ready_i,
    input  logic [ChunkWidth-1:0] chunk_length_i,
    input  logic [           7:0] chunk_index_i,
    input  logic                  chunk_last_i,
    output logic                  start_sent_o,
    output logic                  chunk_start_o,
    output logic                  chunk_sent_o,
    output logic                  marker_sent_o,
    output logic [   NumChan-1:0] relearn_o,

    // buffer read stream
    input  logic                 rd_valid_i,
    input  logic [WordWidth-1:0] rd_data_i,
    input  logic                 rd_last_i,
    input  logic                 rd_bad_i,
    output logic                 rd_ready_o,
    output logic                 forward_beat_o,

    // command port 0 of every transmitter
    output logic     [NumChan-1:0]                cmd_valid_o,
    input  logic     [NumChan-1:0]                cmd_ready_i,
    output cmd_hdr_t [NumChan-1:0]                cmd_hdr_o,
    output logic     [NumChan-1:0][WordWidth-1:0] cmd_data_o,
    output logic     [NumChan-1:0]                cmd_last_o,
    output logic     [NumChan-1:0]                cmd_bad_o,
    input  logic     [NumChan-1:0]                cmd_sent_i
);

  typedef enum logic [1:0] {
    DN_IDLE,
    DN_FRAME,
    DN_WAIT
  } donor_link_e;

  typedef enum logic [2:0] {
    RJ_IDLE,
    RJ_START,
    RJ_CHUNK,
    RJ_MARKER,
    RJ_WAIT,
    RJ_DROP
  } rejoin_link_e;

  typedef enum logic [1:0] {
    FR_START,
    FR_CHUNK,
    FR_MARKER
  } rejoin_frame_e;

  // donor link
  donor_link_e                     dn_q;
  logic                            dn_credit_q;
  logic          [ChanIdWidth-1:0] dn_chan_q;
  logic          [  WordWidth-1:0] dn_data_q;
  logic                            dn_sent;
  cmd_hdr_t                        dn_hdr;

  // rejoiner link
  rejoin_link_e                    rj_q;
  rejoin_frame_e                   rj_frame_q;
  logic                            rj_second_q;
  logic                            rj_offered_q;
  logic                            rj_drop;
  logic          [ ChunkWidth-1:0] rj_beats_q;
  logic                            rj_valid;
  logic          [  WordWidth-1:0] rj_data;
  logic                            rj_last;
  cmd_hdr_t                        rj_hdr;
  logic                            rj_take;
  logic                            rj_sent;
  logic          [    NumChan-1:0] relearn_q;

  // donor link: snapshot request, then credits
  assign dn_sent = dn_q == DN_WAIT && cmd_sent_i[dn_chan_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dn_q        <= DN_IDLE;
      dn_credit_q <= 1'b0;
      dn_chan_q   <= '0;
      dn_data_q   <= '0;
    end else begin
      unique case (dn_q)
        DN_IDLE: begin
          if (!start_i && run_i && request_i) begin
            dn_q        <= DN_FRAME;
            dn_credit_q <= 1'b0;
            dn_chan_q   <= donor_i;
            dn_data_q   <= cycle_i;
          end else if (!start_i && run_i && credit_due_i) begin
            dn_q        <= DN_FRAME;
            dn_credit_q <= 1'b1;
            dn_chan_q   <= donor_i;
            dn_data_q   <= WordWidth'(credit_index_i);
          end
        end
        DN_FRAME: begin
          if (cmd_ready_i[dn_chan_q]) begin
            dn_q <= DN_WAIT;
          end
        end
        DN_WAIT: begin
          if (dn_sent) begin
            dn_q <= DN_IDLE;
          end
        end
        default: dn_q <= DN_IDLE;
      endcase
    end
  end

  always_comb begin
    dn_hdr = '0;
    dn_hdr.ftype = FT_SNAP_REQ;
    if (dn_credit_q) begin
      dn_hdr.ftype = FT_CREDIT;
    end
    dn_hdr.word1 = cycle_i;
    dn_hdr.word2.length = 16'd1;
  end

  // rejoiner link: start, chunks in order, then the marker
  assign chunk_start_o = rj_q == RJ_IDLE && !start_owed_i && run_i && chunk_ready_i;
  assign rj_sent = rj_q == RJ_WAIT && cmd_sent_i[chan_i];
  assign chunk_sent_o = rj_sent && rj_frame_q == FR_CHUNK;
  assign marker_sent_o = rj_sent && rj_frame_q == FR_MARKER;

  always_comb begin
    hdr_word2_t word2;
    rj_valid = 1'b0;
    rj_data  = cycle_i;
    rj_last  = 1'b1;
    word2    = '0;
    rj_hdr   = '0;
    rj_hdr.word1 = cycle_i;
    unique case (rj_q)
      RJ_START: begin
        rj_valid     = 1'b1;
        rj_data      = rj_second_q ? WordWidth'(donor_i) : cycle_i;
        rj_last      = rj_second_q;
        rj_hdr.ftype = FT_START;
        word2.length = 16'd2;
      end
      RJ_CHUNK: begin
        rj_valid          = rd_valid_i;
        rj_data           = rd_data_i;
        rj_last           = rd_last_i;
        rj_hdr.ftype      = FT_STATE_FWD;
        word2.length      = 16'(chunk_length_i);
        word2.chunk_index = chunk_index_i;
        word2.last_chunk  = chunk_last_i;
      end
      RJ_MARKER: begin
        rj_valid     = 1'b1;
        rj_hdr.ftype = FT_ABORT;
        if (commit_i) begin
          rj_hdr.ftype = FT_COMMIT;
        end
        word2.length = 16'd1;
      end
      default: begin
        rj_hdr.ftype = FT_START;
      end
    endcase
    rj_hdr.word2 = word2;
  end

  assign rj_take = rj_valid && cmd_ready_i[chan_i];

  // A chunk whose first beat was never offered cannot have started at the transmitter, so a
  // stop drops it. Its words are still read out of the buffer, to leave the read stream empty.
  assign rj_drop = stop_i && rj_q == RJ_CHUNK && !rj_offered_q && !rj_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rj_q         <= RJ_IDLE;
      rj_frame_q   <= FR_START;
      rj_second_q  <= 1'b0;
      rj_offered_q <= 1'b0;
      rj_beats_q   <= '0;
    end else begin
      unique case (rj_q)
        RJ_IDLE: begin
          rj_second_q  <= 1'b0;
          rj_offered_q <= 1'b0;
          rj_beats_q   <= '0;
          if (start_owed_i && !stop_i) begin
            rj_q       <= RJ_START;
            rj_frame_q <= FR_START;
          end else if (chunk_start_o) begin
            rj_q       <= RJ_CHUNK;
            rj_frame_q <= FR_CHUNK;
          end else if (close_i) begin
            rj_q       <= RJ_MARKER;
            rj_frame_q <= FR_MARKER;
          end
        end
        RJ_START, RJ_CHUNK, RJ_MARKER: begin
          if (rj_valid) begin
            rj_offered_q <= 1'b1;
          end
          if (rj_drop) begin
            rj_q <= RJ_DROP;
          end else if (rj_take) begin
            rj_second_q <= 1'b1;
            rj_beats_q  <= rj_beats_q + 1'b1;
            if (rj_last) begin
              rj_q <= RJ_WAIT;
            end
          end
        end
        RJ_WAIT: begin
          if (rj_sent) begin
            rj_q <= RJ_IDLE;
          end
        end
        RJ_DROP: begin
          if (rd_valid_i && rd_last_i) begin
            rj_q <= RJ_IDLE;
          end
        end
        default: rj_q <= RJ_IDLE;
      endcase
    end
  end

  // both links drive command port 0 of their own transmitter
  always_comb begin
    cmd_valid_o = '0;
    cmd_hdr_o   = '0;
    cmd_data_o  = '0;
    cmd_last_o  = '0;
    cmd_bad_o   = '0;
    if (dn_q == DN_FRAME) begin
      cmd_valid_o[dn_chan_q] = 1'b1;
      cmd_hdr_o[dn_chan_q]   = dn_hdr;
      cmd_data_o[dn_chan_q]  = dn_data_q;
      cmd_last_o[dn_chan_q]  = 1'b1;
    end
    if (rj_q == RJ_START || rj_q == RJ_CHUNK || rj_q == RJ_MARKER) begin
      cmd_valid_o[chan_i] = rj_valid;
      cmd_hdr_o[chan_i]   = rj_hdr;
      cmd_data_o[chan_i]  = rj_data;
      cmd_last_o[chan_i]  = rj_last;
      cmd_bad_o[chan_i]   = rj_q == RJ_CHUNK && rd_bad_i;
    end
  end

  // relearn once FT_COMMIT has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relearn_q <= '0;
    end else begin
      relearn_q <= '0;
      if (marker_sent_o && commit_i) begin
        relearn_q[chan_i] <= 1'b1;
      end
    end
  end

  assign donor_idle_o   = dn_q == DN_IDLE;
  assign rejoin_idle_o  = rj_q == RJ_IDLE;
  assign credit_sent_o  = dn_sent && dn_credit_q;
  assign start_sent_o   = rj_q == RJ_START && rj_take && rj_last;
  assign rd_ready_o     = (rj_q == RJ_CHUNK && cmd_ready_i[chan_i]) || rj_q == RJ_DROP;
  assign forward_beat_o = rj_q == RJ_CHUNK && rj_take;
  assign relearn_o      = relearn_q;

  `ERY_ASSERT(ForwardWhole_A,
              rj_q == RJ_CHUNK && rj_take && rj_last |-> rj_beats_q + 1'b1 == chunk_length_i,
              clk_i, rst_ni)
  `ERY_ASSERT(MarkerAfterStart_A, rj_q == RJ_MARKER |-> !start_owed_i, clk_i, rst_ni)
  `ERY_ASSERT(BadOnlyInChunk_A, cmd_bad_o != '0 |-> rj_q == RJ_CHUNK, clk_i, rst_ni)
  `ERY_ASSERT(StopEndsRun_A, stop_i |-> !run_i && !close_i, clk_i, rst_ni)
  `ERY_ASSERT(OfferedChunkGoesWhole_A,
              stop_i && rj_q == RJ_CHUNK && (rj_offered_q || rj_valid) |=> rj_q != RJ_DROP, clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(ControlKnown_A, {start_i, run_i, stop_i, close_i, cmd_ready_i, cmd_sent_i},
                    clk_i, rst_ni)
  `ERY_ASSERT(
      CommandHeld_A,
      cmd_valid_o[chan_i] && !cmd_ready_i[chan_i] && rj_q != RJ_IDLE && rj_q != RJ_WAIT |=> cmd_valid_o[$past
      (chan_i)], clk_i, rst_ni)
  `ERY_ASSERT(LinksApart_A,
              dn_q == DN_FRAME && rj_q != RJ_IDLE && rj_q != RJ_WAIT |-> dn_chan_q != chan_i,
              clk_i, rst_ni)
  `ERY_COVER(BadWordForwarded_C, cmd_bad_o != '0 && rj_take, clk_i, rst_ni)
  `ERY_COVER(UnofferedChunkDropped_C, rj_drop, clk_i, rst_ni)

endmodule
