`include "ery_assert.svh"

module ery_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
  sg13g2_slgcp_1 u_icg (
      .GCLK(clk_o),
      .GATE(en_i),
      .CLK (clk_i),
      .SCE (test_en_i)
  );
`else
  logic enable_q;

  // transparent while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_q = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & enable_q;
`endif

  `ERY_ASSERT_KNOWN(EnableKnown_A, en_i | test_en_i, clk_i, 1'b1)

endmodule
