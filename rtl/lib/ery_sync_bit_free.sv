`include "ery_assert.svh"

module ery_sync_bit_free #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [Stages-1:0] stage_q;

  // The stages run through reset, so the output has settled by the clock on which the
  // domain leaves it. rst_ni only holds off the known-output check.
  always_ff @(posedge clk_i) begin
    stage_q <= {stage_q[Stages-2:0], d_i};
  end

  assign q_o = stage_q[Stages-1];

  `ERY_ASSERT_INIT(StagesMin_A, Stages >= 2)
  `ERY_ASSERT_KNOWN(OutputKnown_A, q_o, clk_i, rst_ni)

endmodule
