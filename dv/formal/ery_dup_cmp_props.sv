module ery_dup_cmp_props
  import ery_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input health_out_t                    health_a_i,
    input health_out_t                    health_b_i,
    input logic        [NumChan-1:0][4:0] probation_count_a_i,
    input logic        [NumChan-1:0][4:0] probation_count_b_i,
    input logic        [NumChan-1:0][7:0] persist_count_a_i,
    input logic        [NumChan-1:0][7:0] persist_count_b_i,
    input logic        [       31:0]      degraded_remaining_a_i,
    input logic        [       31:0]      degraded_remaining_b_i,
    input logic                           decide_done_a_i,
    input logic                           decide_done_b_i,
    input logic                           cmd_taken_a_i,
    input logic                           cmd_taken_b_i,
    input logic                           event_valid_a_i,
    input logic                           event_valid_b_i,
    input event_req_t                     event_a_i,
    input event_req_t                     event_b_i,
    input health_next_t                   health_next_a_i,
    input health_next_t                   health_next_b_i,
    input logic                           vote_a_valid_i,
    input vote_out_t                      vote_a_i,
    input logic                           vote_b_valid_i,
    input vote_out_t                      vote_b_i,
    input logic                           mismatch_o
);

  localparam int unsigned StateWidth = $bits(health_out_t) + NumChan * 13 + 32 + 4 +
      $bits(event_req_t) + $bits(health_next_t) + $bits(vote_out_t);

  logic [StateWidth-1:0] state_a;
  logic [StateWidth-1:0] state_b;
  logic                  differ;
  logic                  differ_q;
  logic                  running_q;

  // copy B drives every output inverted
  assign state_a = {
    health_a_i,
    probation_count_a_i,
    persist_count_a_i,
    degraded_remaining_a_i,
    decide_done_a_i,
    cmd_taken_a_i,
    event_valid_a_i,
    event_a_i,
    health_next_a_i,
    vote_a_valid_i,
    vote_a_i
  };
  assign state_b = ~{
    health_b_i,
    probation_count_b_i,
    persist_count_b_i,
    degraded_remaining_b_i,
    decide_done_b_i,
    cmd_taken_b_i,
    event_valid_b_i,
    event_b_i,
    health_next_b_i,
    vote_b_valid_i,
    vote_b_i
  };
  // every output and the next-state vectors, votes whether valid or not
  assign differ = state_a != state_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differ_q  <= 1'b0;
      running_q <= 1'b0;
    end else begin
      differ_q  <= differ;
      running_q <= 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (running_q && rst_ni) begin
      TripOnDifference : assert (!differ_q || mismatch_o);
      NoTripWithoutDifference : assert (differ_q || !mismatch_o);
    end
  end
`else
  TripOnDifference_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) differ |=> mismatch_o)
  else $error("%m: TripOnDifference_A failed");

  NoTripWithoutDifference_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !differ |=> !mismatch_o)
  else $error("%m: NoTripWithoutDifference_A failed");
`endif

endmodule

bind ery_dup_cmp ery_dup_cmp_props u_dup_cmp_props (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .health_a_i            (health_a_i),
    .health_b_i            (health_b_i),
    .probation_count_a_i   (probation_count_a_i),
    .probation_count_b_i   (probation_count_b_i),
    .persist_count_a_i     (persist_count_a_i),
    .persist_count_b_i     (persist_count_b_i),
    .degraded_remaining_a_i(degraded_remaining_a_i),
    .degraded_remaining_b_i(degraded_remaining_b_i),
    .decide_done_a_i       (decide_done_a_i),
    .decide_done_b_i       (decide_done_b_i),
    .cmd_taken_a_i         (cmd_taken_a_i),
    .cmd_taken_b_i         (cmd_taken_b_i),
    .event_valid_a_i       (event_valid_a_i),
    .event_valid_b_i       (event_valid_b_i),
    .event_a_i             (event_a_i),
    .event_b_i             (event_b_i),
    .health_next_a_i       (health_next_a_i),
    .health_next_b_i       (health_next_b_i),
    .vote_a_valid_i        (vote_a_valid_i),
    .vote_a_i              (vote_a_i),
    .vote_b_valid_i        (vote_b_valid_i),
    .vote_b_i              (vote_b_i),
    .mismatch_o            (mismatch_o)
);
