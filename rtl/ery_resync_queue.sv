`include "ery_assert.svh"

module ery_resync_queue
  import ery_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // cycle sequencer and health decision
    input logic                      tick_i,
    input logic                      decide_i,
    input logic                      decide_done_i,
    input chan_state_e [NumChan-1:0] state_i,
    input logic        [NumChan-1:0] voting_i,
    input logic        [NumChan-1:0] hash_major_i,

    // engine
    input  logic                   idle_i,
    input  logic                   clear_i,
    output logic                   start_o,
    output logic [ChanIdWidth-1:0] chan_o,
    output logic [ChanIdWidth-1:0] donor_o,
    output logic [    NumChan-1:0] voting_o,
    output logic [    NumChan-1:0] queued_o,
    output logic                   decision_end_o
);

  logic        [       NumChan-1:0]                  donor_set;

  // channel view as the latest decision left it
  chan_state_e [       NumChan-1:0]                  state_q;
  logic        [       NumChan-1:0]                  voting_q;
  logic        [       NumChan-1:0]                  major_q;
  logic        [       NumChan-1:0]                  group;
  logic                                              deciding_q;
  logic                                              tick_wait_q;
  logic                                              check_start;
  logic                                              decision_end;

  // channels in RESYNC, in order of entry
  logic        [       NumChan-1:0][ChanIdWidth-1:0] queue_q;
  logic        [ChanCountWidth-1:0]                  queue_count_q;
  logic        [       NumChan-1:0][ChanIdWidth-1:0] queue_d;
  logic        [ChanCountWidth-1:0]                  queue_count_d;

  assign decision_end = decide_done_i && deciding_q;

  // The compare reports every compared channel with the majority hash, so a PROBATION channel
  // that only matched the group is masked off here. A start-up decision takes the whole compare
  // set as its reference set and is left unmasked.
  assign group = (voting_q != '0) ? hash_major_i & voting_q : hash_major_i;

  // stayers in order, then new entries by channel number
  always_comb begin
    logic [NumChan-1:0] present;
    queue_d       = '0;
    queue_count_d = '0;
    present       = '0;
    for (int i = 0; i < NumChan; i++) begin
      if (ChanCountWidth'(i) < queue_count_q && state_i[queue_q[i]] == CH_RESYNC) begin
        queue_d[queue_count_d] = queue_q[i];
        queue_count_d          = queue_count_d + 1'b1;
        present[queue_q[i]]    = 1'b1;
      end
    end
    for (int c = 0; c < NumChan; c++) begin
      if (state_i[c] == CH_RESYNC && !present[c]) begin
        queue_d[queue_count_d] = ChanIdWidth'(c);
        queue_count_d          = queue_count_d + 1'b1;
      end
    end
  end

  always_comb begin
    queued_o = '0;
    for (int i = 0; i < NumChan; i++) begin
      if (ChanCountWidth'(i) < queue_count_q) begin
        queued_o[queue_q[i]] = 1'b1;
      end
    end
  end

  // start at a tick, or just after a decision that the tick fell into
  assign check_start = (tick_i || tick_wait_q) && !decide_i && !deciding_q;
  assign start_o = check_start && idle_i && queue_count_q != '0 &&
      state_q[queue_q[0]] == CH_RESYNC && count_chan(
      voting_q
  ) >= ChanCountWidth'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {NumChan{CH_PROBATION}};
      voting_q      <= '0;
      major_q       <= '0;
      deciding_q    <= 1'b0;
      tick_wait_q   <= 1'b0;
      queue_q       <= '0;
      queue_count_q <= '0;
    end else begin
      if (decide_i) begin
        deciding_q <= 1'b1;
        major_q    <= group;
      end else if (decision_end) begin
        deciding_q    <= 1'b0;
        state_q       <= state_i;
        voting_q      <= voting_i;
        queue_q       <= queue_d;
        queue_count_q <= queue_count_d;
      end

      // channels still in RESYNC enter again at the next decision, by channel number
      if (clear_i) begin
        queue_count_q <= '0;
        tick_wait_q   <= 1'b0;
      end else if (tick_i && (decide_i || deciding_q)) begin
        tick_wait_q <= 1'b1;
      end else if (check_start) begin
        tick_wait_q <= 1'b0;
      end
    end
  end

  assign chan_o = queue_q[0];
  assign donor_set = ((voting_q & major_q) != '0) ? (voting_q & major_q) : voting_q;
  assign donor_o = ChanIdWidth'(lowest_set(NumGroups'(donor_set)));
  assign voting_o = voting_q;
  assign decision_end_o = decision_end;

  `ERY_ASSERT_KNOWN(ControlKnown_A, {tick_i, decide_i, decide_done_i, idle_i, clear_i}, clk_i,
                    rst_ni)
  `ERY_ASSERT(QueueInRange_A, 32'(queue_count_q) <= NumChan, clk_i, rst_ni)
  `ERY_ASSERT(StartAtHeadInResync_A, start_o |-> queued_o[chan_o], clk_i, rst_ni)
  `ERY_COVER(StartDeferred_C, tick_wait_q && start_o, clk_i, rst_ni)

endmodule
