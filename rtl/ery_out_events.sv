`include "ery_assert.svh"

module ery_out_events
  import ery_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tripped_i,
    input  logic                         store_change_i,
    input  logic        [GroupWidth-1:0] store_group_i,
    input  logic        [ WordWidth-1:0] store_word_i,
    input  logic        [DemandWords-1:0] trip_clear_i,
    input  logic                         rx_good_i,
    input  logic        [ NumGroups-1:0] rx_mismatch_i,
    input  logic        [          31:0] rx_cycle_i,
    output logic                         event_valid_o,
    output event_req_t                   event_o
);

  // Output changes of a pass go out first because they cannot wait. The changes of a trip and
  // the readback events queue as masks, the trip first.
  logic [DemandWords-1:0] trip_change_q;
  logic [DemandWords-1:0] trip_change_d;
  logic [GroupWidth-1:0] trip_group;
  logic [NumGroups-1:0] rb_pending_q;
  logic [NumGroups-1:0] rb_pending_d;
  logic [31:0] rb_cycle_q;
  logic [GroupWidth-1:0] rb_group;
  logic event_valid_q;
  event_req_t event_q;
  event_req_t event_d;
  logic event_valid_d;

  assign trip_group = lowest_set(NumGroups'(trip_change_q));
  assign rb_group   = lowest_set(rb_pending_q);

  always_comb begin
    trip_change_d = trip_change_q;
    rb_pending_d  = rb_pending_q;
    event_valid_d = 1'b0;
    event_d       = '0;
    if (store_change_i) begin
      event_valid_d = 1'b1;
      event_d.etype = EV_OUT_CHANGE;
      event_d.aux   = 6'(store_group_i);
      event_d.data  = store_word_i;
    end else if (trip_change_q != '0) begin
      event_valid_d             = 1'b1;
      event_d.etype             = EV_OUT_CHANGE;
      event_d.aux               = 6'(trip_group);
      trip_change_d[trip_group] = 1'b0;
    end else if (rb_pending_q != '0) begin
      event_valid_d          = 1'b1;
      event_d.etype          = EV_READBACK;
      event_d.aux            = 6'(rb_group);
      event_d.data           = rb_cycle_q;
      rb_pending_d[rb_group] = 1'b0;
    end
    trip_change_d = trip_change_d | trip_clear_i;
    if (rx_good_i) begin
      rb_pending_d = rb_pending_d | rx_mismatch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_change_q <= '0;
      rb_pending_q  <= '0;
      rb_cycle_q    <= '0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      trip_change_q <= trip_change_d;
      rb_pending_q  <= rb_pending_d;
      event_valid_q <= event_valid_d;
      event_q       <= event_d;
      if (rx_good_i) begin
        rb_cycle_q <= rx_cycle_i;
      end
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  `ERY_ASSERT(TripClearsOnce_A, (trip_clear_i & trip_change_q) == '0, clk_i, rst_ni)
  `ERY_ASSERT(TripChangeFirst_A, store_change_i |-> !trip_change_q[store_group_i], clk_i, rst_ni)
  `ERY_ASSERT(TripChangeInTrip_A, trip_change_q != '0 |-> tripped_i, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(EventKnown_A, event_valid_o, clk_i, rst_ni)

endmodule
