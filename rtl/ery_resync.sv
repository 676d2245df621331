`include "ery_assert.svh"

module ery_resync
  import ery_pkg::*;
#(
    localparam int unsigned BufferDepth = 2 * StateChunkMaxWords,
    localparam int unsigned BufferAddrWidth = $clog2(BufferDepth),
    localparam int unsigned BufferRawWidth = WordWidth + 7
) (
    input logic clk_i,
    input logic rst_ni,

    // cycle sequencer and configuration
    input logic        tick_i,
    input logic [31:0] cycle_i,
    input logic [31:0] eval_cycle_i,
    input logic [31:0] timeout_i,

    // pairing role
    input logic standby_i,
    input logic leave_primary_i,

    // health decision, copy A
    input  logic                         decide_i,
    input  logic                         decide_done_i,
    input  health_out_t                  health_i,
    input  cmp_result_t                  cmp_i,
    input  logic           [NumChan-1:0] isolate_i,
    output resync_result_t               result_o,

    // compare pass
    input logic        sweep_valid_i,
    input sweep_word_t sweep_word_i,

    // receiver side streams
    input  logic        [NumChan-1:0]                side_valid_i,
    input  frame_type_e [NumChan-1:0]                side_type_i,
    input  logic        [NumChan-1:0][WordWidth-1:0] side_data_i,
    input  logic        [NumChan-1:0]                side_last_i,
    input  logic        [NumChan-1:0]                side_ok_i,
    output logic        [NumChan-1:0]                relearn_o,

    // command port 0 of every transmitter
    output logic     [NumChan-1:0]                cmd_valid_o,
    input  logic     [NumChan-1:0]                cmd_ready_i,
    output cmd_hdr_t [NumChan-1:0]                cmd_hdr_o,
    output logic     [NumChan-1:0][WordWidth-1:0] cmd_data_o,
    output logic     [NumChan-1:0]                cmd_last_o,
    output logic     [NumChan-1:0]                cmd_bad_o,
    input  logic     [NumChan-1:0]                cmd_sent_i,
    input  logic     [NumChan-1:0][         15:0] sync_skipped_i,

    // registers, interrupt, events
    input  win_req_t   win_req_i,
    output win_rsp_t   win_rsp_o,
    output logic       irq_o,
    output logic       event_valid_o,
    output event_req_t event_o,
    output logic       ecc_corr_o,
    output logic       ecc_uncorr_o,

    // chunk buffer march port
    input  logic                       mt_req_i,
    input  logic                       mt_access_i,
    input  logic                       mt_we_i,
    input  logic [BufferAddrWidth-1:0] mt_addr_i,
    input  logic [ BufferRawWidth-1:0] mt_wdata_i,
    output logic [ BufferRawWidth-1:0] mt_rdata_o,
    output logic                       mt_gnt_o
);

  localparam int unsigned ChunkWidth = $clog2(StateChunkMaxWords + 1);
  localparam int unsigned WordIndexWidth = $clog2(StateChunkMaxWords);
  localparam int unsigned IndexWidth = $clog2(SnapshotMaxChunks + 1);
  localparam int unsigned CreditWidth = 2;
  localparam int unsigned TickWidth = 32;
  localparam int unsigned NumSlots = 2;
  localparam logic [IndexWidth-1:0] IndexLimit = IndexWidth'(SnapshotMaxChunks);

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_RUN   = 2'd1,
    PH_HOLD  = 2'd2,
    PH_CLOSE = 2'd3
  } phase_e;

  typedef struct packed {
    logic [ChunkWidth-1:0] length;
    logic [7:0]            index;
    logic                  last;
  } slot_t;

  function automatic resync_code_e lower(resync_code_e held, resync_code_e code);
    if (held == RS_COMMIT || code < held) begin
      return code;
    end
    return held;
  endfunction

  // engine
  phase_e                                            phase_q;
  logic                                              commit_q;
  resync_code_e                                      code_q;
  logic         [    ChanIdWidth-1:0]                chan_q;
  logic         [    ChanIdWidth-1:0]                donor_q;
  logic         [               31:0]                cycle_q;
  logic         [      TickWidth-1:0]                ticks_q;
  logic                                              hash_known_q;
  logic                                              hash_ok_q;
  logic         [               63:0]                donor_hash_q;
  logic                                              start_owed_q;
  logic                                              request_owed_q;
  logic                                              open_q;
  logic                                              start;
  logic                                              engine_idle;
  logic                                              leave;
  logic                                              start_unseen;
  logic                                              run;
  logic                                              hold;
  logic                                              hold_commit;
  resync_code_e                                      hold_code;

  // decisions
  logic         [        NumChan-1:0]                voting_q;
  logic                                              sample_live_q;
  logic                                              sample_commit_q;
  resync_code_e                                      sample_code_q;
  logic                                              sample_isolate_q;
  logic                                              decision_end;
  logic                                              hash_due;
  logic                                              pair_agree;
  logic                                              crc_match;
  logic                                              abort_now;
  resync_code_e                                      present_code;
  logic                                              ended;
  logic                                              donor_fault;
  logic                                              pair_lost;
  logic                                              taken_commit;
  resync_code_e                                      taken_code;
  logic         [    ChanIdWidth-1:0]                head_chan;
  logic         [    ChanIdWidth-1:0]                donor_pick;
  logic         [        NumChan-1:0]                queued;

  // credits and chunks
  logic         [    CreditWidth-1:0]                owed_q;
  logic         [    CreditWidth-1:0]                out_q;
  logic                                              flight_q;
  logic         [    CreditWidth-1:0]                fill_q;
  logic         [     IndexWidth-1:0]                expected_q;
  logic         [     IndexWidth-1:0]                credit_index_q;
  logic                                              last_in_q;
  logic                                              last_out_q;
  logic         [                7:0]                forwarded_q;
  slot_t        [       NumSlots-1:0]                slot_q;
  slot_t                                             chunk_slot;
  logic                                              wr_slot_q;
  logic                                              rd_slot_q;

  // chunk intake from the donor link
  logic                                              chunk_take;
  logic                                              chunk_abort;
  resync_code_e                                      chunk_code;
  hdr_word2_t                                        chunk_word2;
  logic                                              wr_valid;
  logic         [BufferAddrWidth-1:0]                wr_addr;
  logic         [      WordWidth-1:0]                wr_data;
  logic                                              wr_pending;
  logic                                              wr_lost;

  // links
  logic                                              donor_idle;
  logic                                              rejoin_idle;
  logic                                              credit_sent;
  logic                                              start_sent;
  logic                                              forward_beat;
  logic                                              chunk_start;
  logic                                              chunk_sent;
  logic                                              marker_sent;
  logic                                              rd_valid;
  logic         [      WordWidth-1:0]                rd_data;
  logic                                              rd_last;
  logic                                              rd_bad;
  logic                                              rd_ready;
  logic                                              rd_busy;
  logic                                              buffer_corr;
  logic                                              buffer_uncorr;
  logic                                              init_done;
  logic         [               63:0]                snapshot_crc;

  // input fields picked by channel
  chan_state_e  [        NumChan-1:0]                chan_state;
  logic         [        NumChan-1:0]                chan_voting;
  logic         [        NumChan-1:0]                hash_major;
  logic         [        NumChan-1:0][WordWidth-1:0] sweep_data;

  assign chan_state = health_i.state;
  assign chan_voting = health_i.voting;
  assign hash_major = cmp_i.hash_major;
  assign sweep_data = sweep_word_i.data;

  // Pair hashes of the snapshot cycle, reported by its decision. Only a difference is taken at
  // that decision. A finished transfer whose hashes agree waits in HOLD for the next decision.
  assign hash_due = phase_q == PH_RUN && !hash_known_q && eval_cycle_i == cycle_q;
  assign pair_agree = hash_major[donor_q] && (count_chan(
      hash_major & voting_q
  ) >= ChanCountWidth'(2));
  assign crc_match = snapshot_crc == donor_hash_q;
  assign abort_now = hash_due && !pair_agree;

  always_comb begin
    present_code = RS_COMMIT;
    if (phase_q == PH_HOLD && !commit_q) begin
      present_code = code_q;
    end else if (abort_now) begin
      present_code = RS_PAIR_HASH;
    end
  end

  always_comb begin
    result_o           = '0;
    result_o.running   = phase_q == PH_RUN || phase_q == PH_HOLD;
    result_o.chan      = chan_q;
    result_o.donor     = donor_q;
    result_o.committed = phase_q == PH_HOLD && commit_q;
    result_o.aborted   = (phase_q == PH_HOLD && !commit_q) || abort_now;
  end

  // outcome of a decision, read from the states it wrote
  assign ended = sample_live_q && chan_state[chan_q] != CH_RESYNC;
  assign donor_fault = !chan_voting[donor_q];
  assign pair_lost = count_chan(health_i.voting) < ChanCountWidth'(2);
  assign taken_commit = sample_commit_q && chan_state[chan_q] == CH_PROBATION &&
      !donor_fault && !pair_lost;

  always_comb begin
    taken_code = sample_code_q;
    if (sample_commit_q) begin
      taken_code = RS_COMMIT;
    end
    if (!taken_commit) begin
      if (donor_fault) begin
        taken_code = lower(taken_code, RS_DONOR);
      end
      if (pair_lost) begin
        taken_code = lower(taken_code, RS_PAIR_LOST);
      end
      // an abort with no reason seen here counts as an isolate
      if (sample_isolate_q || taken_code == RS_COMMIT) begin
        taken_code = lower(taken_code, RS_ISOLATE);
      end
    end
  end

  // starts wait for both links, and a paired STANDBY starts none
  assign engine_idle = phase_q == PH_IDLE && donor_idle && rejoin_idle && !standby_i &&
      !leave_primary_i;

  ery_resync_queue u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .decide_i      (decide_i),
      .decide_done_i (decide_done_i),
      .state_i       (chan_state),
      .voting_i      (chan_voting),
      .hash_major_i  (hash_major),
      .idle_i        (engine_idle),
      .clear_i       (leave_primary_i),
      .start_o       (start),
      .chan_o        (head_chan),
      .donor_o       (donor_pick),
      .voting_o      (voting_q),
      .queued_o      (queued),
      .decision_end_o(decision_end)
  );

  // A hub that leaves PRIMARY ends a running transfer at once and offers no further frame of it
  // but FT_ABORT, which is left out when FT_START was never offered. A marker already owed in
  // CLOSE still goes, because its result was taken at a decision.
  assign leave = leave_primary_i && open_q;
  assign start_unseen = start_owed_q && rejoin_idle;
  assign run = phase_q == PH_RUN && !leave;

  // what each decision saw of the engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_live_q    <= 1'b0;
      sample_commit_q  <= 1'b0;
      sample_code_q    <= RS_COMMIT;
      sample_isolate_q <= 1'b0;
    end else if (leave) begin
      sample_live_q <= 1'b0;
    end else if (decide_i) begin
      sample_live_q    <= result_o.running;
      sample_commit_q  <= result_o.committed;
      sample_code_q    <= present_code;
      sample_isolate_q <= isolate_i[chan_q];
    end
  end

  // chunk intake, donor link only
  ery_resync_intake u_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .side_valid_i (side_valid_i),
      .side_type_i  (side_type_i),
      .side_data_i  (side_data_i),
      .side_last_i  (side_last_i),
      .side_ok_i    (side_ok_i),
      .start_i      (start),
      .donor_i      (donor_q),
      .next_donor_i (donor_pick),
      .run_i        (phase_q == PH_RUN),
      .commit_held_i(phase_q == PH_HOLD && commit_q),
      .cycle_i      (cycle_q),
      .credit_i     (out_q != '0),
      .expected_i   (expected_q),
      .last_in_i    (last_in_q),
      .slot_i       (wr_slot_q),
      .wr_valid_o   (wr_valid),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data),
      .wr_lost_i    (wr_lost),
      .take_o       (chunk_take),
      .abort_o      (chunk_abort),
      .code_o       (chunk_code),
      .word2_o      (chunk_word2)
  );

  // engine
  always_comb begin
    hold        = 1'b0;
    hold_commit = 1'b0;
    hold_code   = RS_COMMIT;
    if (phase_q == PH_RUN) begin
      if (tick_i && ticks_q + 1'b1 >= timeout_i) begin
        hold      = 1'b1;
        hold_code = RS_TIMEOUT;
      end else if (chunk_abort) begin
        hold      = 1'b1;
        hold_code = chunk_code;
      end else if (buffer_uncorr) begin
        hold      = 1'b1;
        hold_code = RS_BUFFER_ECC;
      end else if (last_out_q && hash_known_q && hash_ok_q) begin
        hold        = 1'b1;
        hold_commit = crc_match;
        hold_code   = RS_MISMATCH;
        if (crc_match) begin
          hold_code = RS_COMMIT;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PH_IDLE;
      commit_q       <= 1'b0;
      code_q         <= RS_COMMIT;
      chan_q         <= '0;
      donor_q        <= '0;
      cycle_q        <= '0;
      ticks_q        <= '0;
      hash_known_q   <= 1'b0;
      hash_ok_q      <= 1'b0;
      donor_hash_q   <= '0;
      start_owed_q   <= 1'b0;
      request_owed_q <= 1'b0;
      open_q         <= 1'b0;
    end else begin
      if (start) begin
        phase_q        <= PH_RUN;
        commit_q       <= 1'b0;
        code_q         <= RS_COMMIT;
        chan_q         <= head_chan;
        donor_q        <= donor_pick;
        cycle_q        <= cycle_i;
        ticks_q        <= '0;
        hash_known_q   <= 1'b0;
        hash_ok_q      <= 1'b0;
        start_owed_q   <= 1'b1;
        request_owed_q <= 1'b1;
        open_q         <= 1'b1;
      end else begin
        if (tick_i && (phase_q == PH_RUN || phase_q == PH_HOLD) && ticks_q != '1) begin
          ticks_q <= ticks_q + 1'b1;
        end

        if (decide_i && hash_due) begin
          hash_known_q <= 1'b1;
          hash_ok_q    <= pair_agree;
        end

        // a decision that ends the resync takes what it sampled
        if (leave) begin
          phase_q        <= start_unseen ? PH_IDLE : PH_CLOSE;
          commit_q       <= 1'b0;
          code_q         <= RS_ROLE;
          open_q         <= 1'b0;
          request_owed_q <= 1'b0;
          if (start_unseen) begin
            start_owed_q <= 1'b0;
          end
        end else if (decision_end && ended) begin
          phase_q  <= PH_CLOSE;
          commit_q <= taken_commit;
          code_q   <= taken_code;
          open_q   <= 1'b0;
        end else if (decide_i && abort_now) begin
          phase_q  <= PH_HOLD;
          commit_q <= 1'b0;
          code_q   <= RS_PAIR_HASH;
        end else if (hold) begin
          phase_q  <= PH_HOLD;
          commit_q <= hold_commit;
          code_q   <= hold_code;
        end else if (phase_q == PH_HOLD && commit_q && chunk_abort) begin
          commit_q <= 1'b0;
          code_q   <= chunk_code;
        end else if (phase_q == PH_CLOSE && marker_sent) begin
          phase_q <= PH_IDLE;
        end

        if (start_sent) begin
          start_owed_q <= 1'b0;
        end
        if (donor_idle && phase_q == PH_RUN && request_owed_q) begin
          request_owed_q <= 1'b0;
        end
      end

      if (sweep_valid_i && sweep_word_i.pass == PASS_COMPARE && phase_q == PH_RUN &&
          eval_cycle_i == cycle_q) begin
        if (32'(sweep_word_i.addr) == HashBase) begin
          donor_hash_q[31:0] <= sweep_data[donor_q];
        end
        if (32'(sweep_word_i.addr) == HashBase + 1) begin
          donor_hash_q[63:32] <= sweep_data[donor_q];
        end
      end
    end
  end

  // credits and buffer slots
  assign chunk_slot.length = ChunkWidth'(chunk_word2.length);
  assign chunk_slot.index  = chunk_word2.chunk_index;
  assign chunk_slot.last   = chunk_word2.last_chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q         <= '0;
      out_q          <= '0;
      flight_q       <= 1'b0;
      fill_q         <= '0;
      expected_q     <= '0;
      credit_index_q <= '0;
      last_in_q      <= 1'b0;
      last_out_q     <= 1'b0;
      forwarded_q    <= '0;
      slot_q         <= '0;
      wr_slot_q      <= 1'b0;
      rd_slot_q      <= 1'b0;
    end else if (start) begin
      owed_q         <= CreditWidth'(NumSlots);
      out_q          <= '0;
      flight_q       <= 1'b0;
      fill_q         <= '0;
      expected_q     <= '0;
      credit_index_q <= '0;
      last_in_q      <= 1'b0;
      last_out_q     <= 1'b0;
      forwarded_q    <= '0;
      wr_slot_q      <= 1'b0;
      rd_slot_q      <= 1'b0;
    end else begin
      logic [CreditWidth-1:0] owed;
      logic [CreditWidth-1:0] out;
      logic [CreditWidth-1:0] fill;
      owed = owed_q;
      out  = out_q;
      fill = fill_q;

      if (donor_idle && run && !request_owed_q && owed_q != '0 &&
          credit_index_q != IndexLimit) begin
        owed = owed - 1'b1;
        flight_q       <= 1'b1;
        credit_index_q <= credit_index_q + 1'b1;
      end
      if (credit_sent) begin
        flight_q <= 1'b0;
        out = out + 1'b1;
      end

      if (chunk_take) begin
        out  = out - 1'b1;
        fill = fill + 1'b1;
        expected_q <= expected_q + 1'b1;
        slot_q[wr_slot_q] <= chunk_slot;
        wr_slot_q <= !wr_slot_q;
        if (chunk_word2.last_chunk) begin
          last_in_q <= 1'b1;
          owed = '0;
        end
      end

      if (chunk_sent) begin
        fill = fill - 1'b1;
        rd_slot_q   <= !rd_slot_q;
        forwarded_q <= forwarded_q + 1'b1;
        if (phase_q == PH_RUN && !last_in_q && !(chunk_take && chunk_word2.last_chunk)) begin
          owed = owed + 1'b1;
        end
        if (slot_q[rd_slot_q].last && phase_q == PH_RUN) begin
          last_out_q <= 1'b1;
        end
      end

      owed_q <= owed;
      out_q  <= out;
      fill_q <= fill;
    end
  end

  ery_resync_buffer u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (init_done),
      .wr_valid_i  (wr_valid),
      .wr_addr_i   (wr_addr),
      .wr_data_i   (wr_data),
      .wr_pending_o(wr_pending),
      .wr_lost_o   (wr_lost),
      .rd_start_i  (chunk_start),
      .rd_base_i   ({rd_slot_q, WordIndexWidth'(0)}),
      .rd_count_i  (slot_q[rd_slot_q].length),
      .rd_valid_o  (rd_valid),
      .rd_ready_i  (rd_ready),
      .rd_data_o   (rd_data),
      .rd_last_o   (rd_last),
      .rd_bad_o    (rd_bad),
      .rd_busy_o   (rd_busy),
      .ecc_corr_o  (buffer_corr),
      .ecc_uncorr_o(buffer_uncorr),
      .mt_req_i    (mt_req_i),
      .mt_access_i (mt_access_i),
      .mt_we_i     (mt_we_i),
      .mt_addr_i   (mt_addr_i),
      .mt_wdata_i  (mt_wdata_i),
      .mt_rdata_o  (mt_rdata_o),
      .mt_gnt_o    (mt_gnt_o)
  );

  // snapshot check over the forwarded words
  ery_crc64 u_crc64 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start),
      .valid_i(forward_beat && phase_q == PH_RUN),
      .data_i (rd_data),
      .crc_o  (snapshot_crc)
  );

  ery_resync_link u_link (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .run_i         (run),
      .stop_i        (leave_primary_i),
      .close_i       (phase_q == PH_CLOSE),
      .commit_i      (commit_q),
      .chan_i        (chan_q),
      .donor_i       (donor_q),
      .cycle_i       (cycle_q),
      .request_i     (request_owed_q),
      .credit_due_i  (owed_q != '0 && credit_index_q != IndexLimit),
      .credit_index_i(credit_index_q),
      .donor_idle_o  (donor_idle),
      .rejoin_idle_o (rejoin_idle),
      .credit_sent_o (credit_sent),
      .start_owed_i  (start_owed_q),
      .chunk_ready_i (fill_q != '0 && !wr_pending && !rd_busy),
      .chunk_length_i(slot_q[rd_slot_q].length),
      .chunk_index_i (slot_q[rd_slot_q].index),
      .chunk_last_i  (slot_q[rd_slot_q].last),
      .start_sent_o  (start_sent),
      .chunk_start_o (chunk_start),
      .chunk_sent_o  (chunk_sent),
      .marker_sent_o (marker_sent),
      .relearn_o     (relearn_o),
      .rd_valid_i    (rd_valid),
      .rd_data_i     (rd_data),
      .rd_last_i     (rd_last),
      .rd_bad_i      (rd_bad),
      .rd_ready_o    (rd_ready),
      .forward_beat_o(forward_beat),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_hdr_o     (cmd_hdr_o),
      .cmd_data_o    (cmd_data_o),
      .cmd_last_o    (cmd_last_o),
      .cmd_bad_o     (cmd_bad_o),
      .cmd_sent_i    (cmd_sent_i)
  );

  ery_resync_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .result_i      (leave || (decision_end && ended)),
      .code_i        (leave ? RS_ROLE : taken_code),
      .phase_i       (phase_q),
      .chan_i        (chan_q),
      .donor_i       (donor_q),
      .queued_i      (queued),
      .cycle_i       (cycle_q),
      .forwarded_i   (forwarded_q),
      .sync_skipped_i(sync_skipped_i),
      .ecc_corr_i    (buffer_corr),
      .ecc_uncorr_i  (buffer_uncorr),
      .win_req_i     (win_req_i),
      .win_rsp_o     (win_rsp_o),
      .irq_o         (irq_o),
      .event_valid_o (event_valid_o),
      .event_o       (event_o)
  );

  assign ecc_corr_o   = buffer_corr;
  assign ecc_uncorr_o = buffer_uncorr;

  logic unused_inputs;
  assign unused_inputs = ^{init_done, chunk_word2.reserved, health_i.mode, health_i.startup,
                           health_i.trip_no_voter, health_i.trip_degraded,
                           health_i.trip_hash_split, cmp_i.compared, cmp_i.hash_attr,
                           cmp_i.hash_split, cmp_i.demand_attr, cmp_i.demand_major,
                           cmp_i.input_attr, cmp_i.analog_attr, sweep_word_i.uncorr,
                           sweep_word_i.last};

  // credits and chunks fit the buffer
  `ERY_ASSERT(
      CreditsFitBuffer_A,
      phase_q == PH_RUN |-> 32'(owed_q) + 32'(flight_q) + 32'(out_q) + 32'(fill_q) <= NumSlots,
      clk_i, rst_ni)
  `ERY_ASSERT(BufferNoOverflow_A, chunk_take |-> 32'(fill_q) < NumSlots, clk_i, rst_ni)
  `ERY_ASSERT(ChunkNeedsCredit_A, chunk_take |-> out_q != '0, clk_i, rst_ni)
  `ERY_ASSERT(ForwardOnlyFilled_A, chunk_start |-> fill_q != '0, clk_i, rst_ni)

  // every started resync ends once, by commit or abort
  `ERY_ASSERT(StartWhenClosed_A, start |-> !open_q && phase_q == PH_IDLE, clk_i, rst_ni)
  `ERY_ASSERT(EndWhenOpen_A, decision_end && ended |-> open_q, clk_i, rst_ni)
  `ERY_ASSERT(OpenWhileLive_A, phase_q == PH_RUN || phase_q == PH_HOLD |-> open_q, clk_i, rst_ni)
  `ERY_ASSERT(IdleIsClosed_A, phase_q == PH_IDLE || phase_q == PH_CLOSE |-> !open_q, clk_i, rst_ni)
  `ERY_ASSERT(CommitHasNoCode_A,
              decision_end && ended |-> taken_commit == (taken_code == RS_COMMIT), clk_i, rst_ni)

  // health and engine agree on every result they both see
  `ERY_ASSERT(
      ResultTaken_A,
      decision_end && sample_live_q && (sample_commit_q || sample_code_q != RS_COMMIT) |-> ended,
      clk_i, rst_ni)
  `ERY_ASSERT(CommitOnlyToProbation_A,
              decision_end && ended && taken_commit |-> health_i.state[chan_q] == CH_PROBATION,
              clk_i, rst_ni)
  `ERY_ASSERT(
      AbortLeavesResync_A,
      decision_end && ended && !taken_commit |-> health_i.state[chan_q] inside {CH_ISOLATED, CH_PROBATION},
      clk_i, rst_ni)

  `ERY_ASSERT_KNOWN(ControlKnown_A, {tick_i, decide_i, decide_done_i, side_valid_i, cmd_ready_i,
                                     cmd_sent_i, win_req_i.valid, mt_req_i}, clk_i, rst_ni)
  `ERY_ASSERT(NoCommitAtHashDecision_A, decide_i && hash_due |-> !result_o.committed, clk_i, rst_ni)

  // pairing role
  `ERY_ASSERT(NoStartOnStandby_A, standby_i |-> !start, clk_i, rst_ni)
  `ERY_ASSERT(LeaveEndsAtOnce_A, leave |=> !open_q && !commit_q && phase_q != PH_RUN, clk_i, rst_ni)
  `ERY_ASSERT(LeaveBeforeStartSilent_A,
              leave && start_unseen |=> phase_q == PH_IDLE && !start_owed_q, clk_i, rst_ni)
  `ERY_ASSERT(LeaveAfterStartAborts_A, leave && !start_unseen |=> phase_q == PH_CLOSE, clk_i,
              rst_ni)
  `ERY_ASSERT(LeaveClearsQueue_A, leave_primary_i |=> queued == '0, clk_i, rst_ni)
  `ERY_COVER(LeaveDuringTransfer_C, leave && phase_q == PH_RUN, clk_i, rst_ni)
  `ERY_COVER(LeaveWithResultHeld_C, leave && phase_q == PH_HOLD, clk_i, rst_ni)
  `ERY_COVER(LeaveBeforeStartOffered_C, leave && start_unseen, clk_i, rst_ni)

  `ERY_COVER(CommitTaken_C, decision_end && ended && taken_commit, clk_i, rst_ni)
  `ERY_COVER(CommitVetoed_C, decision_end && ended && sample_commit_q && !taken_commit, clk_i,
             rst_ni)
  `ERY_COVER(AbortBeforeStartSent_C, phase_q == PH_CLOSE && start_owed_q, clk_i, rst_ni)
  `ERY_COVER(BufferEccAbort_C, hold && hold_code == RS_BUFFER_ECC, clk_i, rst_ni)

endmodule
