module ery_pair_ctrl_props
  import ery_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      enable_i,
    input logic                      enabled_q,
    input pair_role_e                role_q,
    input logic [PairEpochWidth-1:0] epoch_q,
    input logic                      side_q,
    input logic                      side_taken_q,
    input logic                      released_q,
    input logic                      settling_q,
    input logic                      settling_o,
    input logic                      running_q,
    input logic                      ack_q
);

  // the state of the clock before
  logic                      seen_q;
  logic                      enabled_before_q;
  pair_role_e                role_before_q;
  logic [PairEpochWidth-1:0] epoch_before_q;
  logic                      released_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q            <= 1'b0;
      enabled_before_q  <= 1'b0;
      role_before_q     <= ROLE_ALONE;
      epoch_before_q    <= '0;
      released_before_q <= 1'b0;
    end else begin
      seen_q            <= 1'b1;
      enabled_before_q  <= enable_i && enabled_q;
      role_before_q     <= role_q;
      epoch_before_q    <= epoch_q;
      released_before_q <= released_q;
    end
  end

  logic own_side;
  logic epoch_kept;
  logic change_allowed;
  logic claim_allowed;
  logic claiming;
  logic flags_consistent;

  // A claim at the top of the range keeps the highest epoch of the side, which is the only
  // place where a claim does not raise the epoch and where the epoch of a running hub falls.
  assign epoch_kept = !seen_q || !enabled_before_q || epoch_before_q == '1 ||
      epoch_q >= epoch_before_q;

  assign own_side = epoch_q != '0 && epoch_q[0] != side_q;

  assign change_allowed = !seen_q || role_q == role_before_q ||
      role_q == ROLE_ALONE && epoch_q == '0 ||
      role_before_q == ROLE_ALONE && role_q == ROLE_STANDBY && epoch_q == '0 ||
      role_before_q == ROLE_STANDBY && role_q == ROLE_PRIMARY ||
      role_before_q == ROLE_PRIMARY && role_q == ROLE_STANDBY;

  assign claiming = seen_q && role_before_q == ROLE_STANDBY && role_q == ROLE_PRIMARY;
  assign claim_allowed = !claiming || epoch_q > epoch_before_q ||
      released_before_q && epoch_q == epoch_before_q ||
      epoch_before_q[PairEpochWidth-1:1] == '1 && epoch_q[PairEpochWidth-1:1] == '1;

  assign flags_consistent = (!released_q || role_q == ROLE_STANDBY) &&
      (!settling_q || role_q == ROLE_PRIMARY) && (!settling_o || role_q == ROLE_PRIMARY) &&
      (!running_q || role_q == ROLE_PRIMARY) && (!ack_q || role_q == ROLE_STANDBY && !released_q) &&
      (side_taken_q || role_q == ROLE_ALONE) && (enabled_q || role_q == ROLE_ALONE && epoch_q == '0);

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
      EpochNeverFalls : assert (epoch_kept);
      PrimaryOwnSide : assert (role_q != ROLE_PRIMARY || own_side);
      ReleasedOwnSide : assert (!released_q || own_side);
      RoleChangeAllowed : assert (change_allowed);
      ClaimEpoch : assert (claim_allowed);
      FlagsConsistent : assert (flags_consistent);
    end
  end
`else
  EpochNeverFalls_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && enabled_q && epoch_q != '1 |=> epoch_q >= $past(epoch_q))
  else $error("%m: EpochNeverFalls_A failed");

  PrimaryOwnSide_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      role_q == ROLE_PRIMARY || released_q |-> own_side)
  else $error("%m: PrimaryOwnSide_A failed");

  RoleChangeAllowed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      role_q != $past(role_q) |-> role_q == ROLE_ALONE && epoch_q == '0 ||
      $past(role_q) == ROLE_ALONE && role_q == ROLE_STANDBY && epoch_q == '0 ||
      $past(role_q) == ROLE_STANDBY && role_q == ROLE_PRIMARY ||
      $past(role_q) == ROLE_PRIMARY && role_q == ROLE_STANDBY)
  else $error("%m: RoleChangeAllowed_A failed");

  ClaimEpoch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(role_q) == ROLE_STANDBY && role_q == ROLE_PRIMARY |->
      epoch_q > $past(epoch_q) || $past(released_q) && epoch_q == $past(epoch_q) ||
      $past(epoch_q[PairEpochWidth-1:1]) == '1 && epoch_q[PairEpochWidth-1:1] == '1)
  else $error("%m: ClaimEpoch_A failed");

  FlagsConsistent_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_consistent)
  else $error("%m: FlagsConsistent_A failed");
`endif

endmodule

bind ery_pair_role ery_pair_ctrl_props u_pair_ctrl_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (enable_i),
    .enabled_q   (enabled_q),
    .role_q      (role_q),
    .epoch_q     (epoch_q),
    .side_q      (side_q),
    .side_taken_q(side_taken_q),
    .released_q  (released_q),
    .settling_q  (settling_q),
    .settling_o  (settling_o),
    .running_q   (running_q),
    .ack_q       (ack_q)
);
