`include "ery_assert.svh"

module ery_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stage_q;

  // asserted at once, released on the second clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 2'b00;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  // The output follows an asserted input at once, so it reads as in reset even before the
  // stages have seen a clock edge or an edge of their own reset.
  assign rst_no = stage_q[1] & rst_ni;

  // A synchronizer whose reset has not been asserted since power-up is known from the
  // second clock on.
  `ERY_ASSERT(OutputKnown_A, !$isunknown(stage_q[0]) |=> !$isunknown(rst_no), clk_i, rst_ni)

endmodule
