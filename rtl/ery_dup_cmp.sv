`include "ery_assert.svh"

module ery_dup_cmp
  import ery_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  health_out_t                     health_a_i,
    input  health_out_t                     health_b_i,
    input  logic         [NumChan-1:0][4:0] probation_count_a_i,
    input  logic         [NumChan-1:0][4:0] probation_count_b_i,
    input  logic         [NumChan-1:0][7:0] persist_count_a_i,
    input  logic         [NumChan-1:0][7:0] persist_count_b_i,
    input  logic         [       31:0]      degraded_remaining_a_i,
    input  logic         [       31:0]      degraded_remaining_b_i,
    input  logic                            decide_done_a_i,
    input  logic                            decide_done_b_i,
    input  logic                            cmd_taken_a_i,
    input  logic                            cmd_taken_b_i,
    input  logic                            event_valid_a_i,
    input  logic                            event_valid_b_i,
    input  event_req_t                      event_a_i,
    input  event_req_t                      event_b_i,
    input  health_next_t                    health_next_a_i,
    input  health_next_t                    health_next_b_i,
    input  logic                            vote_a_valid_i,
    input  vote_out_t                       vote_a_i,
    input  logic                            vote_b_valid_i,
    input  vote_out_t                       vote_b_i,
    output logic                            mismatch_o
);

  typedef struct packed {
    logic health;
    logic counts;
    logic remaining;
    logic done;
    logic cmd_taken;
    logic events;
    logic next;
    logic vote_valid;
    logic vote;
  } diff_t;

  diff_t diff;
  logic  mismatch_q;

  // copy B is compared with the complement of its outputs
  always_comb begin
    diff.health = health_a_i != ~health_b_i;
    diff.counts = (probation_count_a_i != ~probation_count_b_i) ||
        (persist_count_a_i != ~persist_count_b_i);
    diff.remaining = degraded_remaining_a_i != ~degraded_remaining_b_i;
    diff.done = decide_done_a_i != !decide_done_b_i;
    diff.cmd_taken = cmd_taken_a_i != !cmd_taken_b_i;
    diff.events = (event_valid_a_i != !event_valid_b_i) || (event_a_i != ~event_b_i);
    diff.next = health_next_a_i != ~health_next_b_i;
    diff.vote_valid = vote_a_valid_i != !vote_b_valid_i;
    diff.vote = vote_a_i != ~vote_b_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= diff != '0;
    end
  end

  assign mismatch_o = mismatch_q;

  `ERY_ASSERT(MismatchFollows_A, (diff != '0) |=> mismatch_o, clk_i, rst_ni)
  `ERY_ASSERT(MatchClears_A, (diff == '0) |=> !mismatch_o, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(MismatchKnown_A, mismatch_o, clk_i, rst_ni)

endmodule
