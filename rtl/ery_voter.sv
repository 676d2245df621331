`include "ery_assert.svh"

module ery_voter
  import ery_pkg::*;
#(
    parameter bit Complement = 1'b0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  vote_in_t  in_i,
    input  logic      test_en_i,
    input  vote_in_t  test_in_i,
    output logic      valid_o,
    output vote_out_t out_o
);

  localparam int unsigned CountWidth = $clog2(NumChan + 1);

  typedef struct packed {
    logic      valid;
    vote_out_t vote;
  } result_t;

  // copy B keeps every register complemented
  localparam vote_in_t InFlip = vote_in_t'({$bits(vote_in_t) {Complement}});
  localparam result_t ResultFlip = result_t'({$bits(result_t) {Complement}});

  vote_in_t sel_in;
  vote_in_t word_q;
  vote_in_t word;
  result_t  result_d;
  result_t  result_q;
  result_t  result;

  // The pattern is ORed into the live word instead of selected, because a stuck test enable
  // must never mask a live input. The live word is all zero during a test and the pattern is
  // all zero outside one.
  assign sel_in = in_i | test_in_i;

  // trip quorum of the mode
  always_comb begin
    logic [CountWidth-1:0] quorum;
    logic [CountWidth-1:0] trips;
    logic all_trip;
    logic de_energize;
    logic [NumChan-1:0][WordWidth-1:0] demand;
    logic [NumChan-1:0] voting;
    logic [GroupSize-1:0] energize;
    logic [GroupSize-1:0] tripping[NumChan];

    unique case (word.mode)
      MODE_2OO4, MODE_2OO3: quorum = CountWidth'(2);
      MODE_1OO2, MODE_1OO1: quorum = CountWidth'(1);
      default:              quorum = '0;
    endcase

    // no voter or an unknown mode leaves a quorum of zero, which trips every output
    all_trip = word.group_trip || (word.voting == '0) || (quorum == '0);

    demand   = word.word.demand;
    voting   = word.voting;
    for (int c = 0; c < NumChan; c++) begin
      tripping[c] = ~demand[c] & {GroupSize{voting[c]}};
    end

    for (int b = 0; b < GroupSize; b++) begin
      trips = '0;
      for (int c = 0; c < NumChan; c++) begin
        trips = trips + CountWidth'(tripping[c][b]);
      end
      de_energize = all_trip || (trips >= quorum) || (word.group_1oo2 && (trips != '0));
      energize[b] = !de_energize;
    end

    // the peer link acts after the local vote, which is kept for its telegram
    result_d.valid               = word.valid;
    result_d.vote.local_energize = energize;
    result_d.vote.group          = word.word.group;
    result_d.vote.energize       = energize & ~word.peer_trip;
    result_d.vote.last           = word.word.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q   <= InFlip;
      result_q <= ResultFlip;
    end else begin
      word_q   <= vote_in_t'(sel_in ^ InFlip);
      result_q <= result_t'(result_d ^ ResultFlip);
    end
  end

  assign word = vote_in_t'(word_q ^ InFlip);
  assign result = result_t'(result_q ^ ResultFlip);

  // copy B presents its outputs complemented, which is the stored form
  assign valid_o = result_q.valid;
  assign out_o = result_q.vote;

  `ERY_ASSERT(PatternOnlyInTest_A, !test_en_i |-> (test_in_i == '0), clk_i, rst_ni)
  `ERY_ASSERT(LiveIdleInTest_A, test_en_i |-> (in_i == '0), clk_i, rst_ni)
  `ERY_ASSERT(Latency_A, sel_in.valid |-> ##2 result.valid, clk_i, rst_ni)
  `ERY_ASSERT(GroupFollows_A, word.valid |=> (result.vote.group == $past(word.word.group)), clk_i,
              rst_ni)
  `ERY_ASSERT(NoVoterTrips_A, word.valid && (word.voting == '0) |=>
              (result.vote.local_energize == '0) && (result.vote.energize == '0), clk_i, rst_ni)
  `ERY_ASSERT(GroupTripTrips_A, word.valid && word.group_trip |=>
              (result.vote.local_energize == '0) && (result.vote.energize == '0), clk_i, rst_ni)
  `ERY_ASSERT(PeerTripTrips_A, word.valid |=>
              (result.vote.energize & $past(word.peer_trip)) == '0, clk_i, rst_ni)
  `ERY_ASSERT(PeerAfterLocal_A, result.valid |->
              result.vote.energize == (result.vote.local_energize & ~$past(word.peer_trip)), clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(ValidKnown_A, valid_o, clk_i, rst_ni)

endmodule
