module ery_soe_props
  import ery_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                no_voter_i,
    input logic       [   NumEventSources-1:0] event_valid_i,
    input event_req_t [   NumEventSources-1:0] event_i,
    input logic                                ring_write,
    input event_t                              ring_record,
    input logic       [                  31:0] dropped_q,
    input logic       [$clog2(SoeFifoDepth):0] fifo_count_q
);

  logic [31:0] offered_q;
  logic [31:0] written_q;
  logic [31:0] offered_now;
  logic        accounted;

  logic                     voted_q;
  logic [NumTripCauses-1:0] reset_causes;

  // trips of the causes latched by reset are left out of the ring by rule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voted_q <= 1'b0;
    end else if (!no_voter_i) begin
      voted_q <= 1'b1;
    end
  end

  always_comb begin
    reset_causes              = '0;
    reset_causes[TC_RESET]    = 1'b1;
    reset_causes[TC_NO_VOTER] = !voted_q;
    offered_now               = '0;
    for (int s = 0; s < NumEventSources; s++) begin
      if (event_valid_i[s] && !(event_i[s].etype == EV_TRIP &&
                                (event_i[s].data[NumTripCauses-1:0] & ~reset_causes) == '0)) begin
        offered_now = offered_now + 1'b1;
      end
    end
  end

  // second markers are the recorder's own and are not counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
      written_q <= '0;
    end else begin
      offered_q <= offered_q + offered_now;
      if (ring_write && ring_record.etype != EV_SECOND) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  // with the intake fifo empty every earlier event is in the ring or in the count
  assign accounted = fifo_count_q != '0 || offered_q == written_q + dropped_q;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    for (int s = 0; s < NumEventSources; s++) begin
      assume (!event_valid_i[s] || event_i[s].etype != EV_SECOND);
    end
    if (rst_ni) begin
      WrittenOrCounted : assert (accounted);
      DrainedAfterLoss : cover (fifo_count_q == '0 && written_q != '0 && dropped_q != '0);
    end
  end
`else
  WrittenOrCounted_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accounted)
  else $error("%m: WrittenOrCounted_A failed");
`endif

endmodule

bind ery_soe ery_soe_props u_soe_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .no_voter_i   (no_voter_i),
    .event_valid_i(event_valid_i),
    .event_i      (event_i),
    .ring_write   (ring_write),
    .ring_record  (ring_record),
    .dropped_q    (dropped_q),
    .fifo_count_q (fifo_count_q)
);
