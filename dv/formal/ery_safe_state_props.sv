module ery_safe_state_props
  import ery_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [NumTripCauses-1:0] cause_i,
    input logic                     trip_frame_accepted_i,
    input logic                     ack_arm_i,
    input logic                     ack_confirm_i,
    input logic                     tripped_o,
    input logic                     out_enable_o,
    input logic                     out_enable_n_o,
    input logic [NumTripCauses-1:0] trip_present_o
);

  localparam int unsigned TripLimit = 64;

  logic       enables_off;
  logic [6:0] owed_q;
  logic       arm_seen_q;
  logic       confirm_ok;
  logic       confirm_ok_q;
  logic       tripped_q;
  logic       running_q;

  assign enables_off = !out_enable_o && out_enable_n_o;

  // clocks since the oldest cause not yet followed by both enables off
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (enables_off) begin
      owed_q <= '0;
    end else if ((owed_q != '0 || cause_i != '0) && owed_q != '1) begin
      owed_q <= owed_q + 1'b1;
    end
  end

  // a confirm after an arm, with no cause present and the trip frame taken
  assign confirm_ok = ack_confirm_i && arm_seen_q && trip_present_o == '0 && trip_frame_accepted_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_seen_q   <= 1'b0;
      confirm_ok_q <= 1'b0;
      tripped_q    <= 1'b1;
      running_q    <= 1'b0;
    end else begin
      if (ack_arm_i) begin
        arm_seen_q <= 1'b1;
      end else if (ack_confirm_i) begin
        arm_seen_q <= 1'b0;
      end
      confirm_ok_q <= confirm_ok;
      tripped_q    <= tripped_o;
      running_q    <= 1'b1;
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
    if (rst_ni) begin
      DisableWithin64 : assert (owed_q <= 7'(TripLimit));
    end
    if (running_q && rst_ni) begin
      TripHeldUntilAck : assert (tripped_o || !tripped_q || confirm_ok_q);
    end
  end
`else
  DisableWithin64_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cause_i != '0 |-> ##[0:TripLimit] enables_off)
  else $error("%m: DisableWithin64_A failed");

  TripHeldUntilAck_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tripped_o ##1 !tripped_o |-> $past(
      confirm_ok
  ))
  else $error("%m: TripHeldUntilAck_A failed");
`endif

endmodule

bind ery_safe_state ery_safe_state_props u_safe_state_props (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cause_i              (cause_i),
    .trip_frame_accepted_i(trip_frame_accepted_i),
    .ack_arm_i            (ack_arm_i),
    .ack_confirm_i        (ack_confirm_i),
    .tripped_o            (tripped_o),
    .out_enable_o         (out_enable_o),
    .out_enable_n_o       (out_enable_n_o),
    .trip_present_o       (trip_present_o)
);
