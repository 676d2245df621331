`include "ery_assert.svh"

module ery_sync_bit #(
    parameter int unsigned Stages = 2,
    parameter bit ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], d_i};
    end
  end

  assign q_o = stage_q[Stages-1];

  `ERY_ASSERT_INIT(StagesMin_A, Stages >= 2)
  `ERY_ASSERT_KNOWN(OutputKnown_A, q_o, clk_i, rst_ni)

endmodule
