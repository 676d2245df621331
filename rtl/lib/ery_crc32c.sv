`include "ery_assert.svh"

module ery_crc32c
  import ery_crc_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        valid_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  logic [31:0] crc_d;
  logic [31:0] crc_q;
  logic [31:0] start;

  always_comb begin
    start = clear_i ? CRC32C_INIT : crc_q;
    crc_d = valid_i ? crc32c_word(start, data_i) : start;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC32C_INIT;
    end else begin
      crc_q <= crc_d;
    end
  end

  assign crc_o = ~crc_q;

  `ERY_ASSERT_KNOWN(ControlKnown_A, {clear_i, valid_i}, clk_i, rst_ni)
  `ERY_ASSERT(DataKnown_A, valid_i |-> !$isunknown(data_i), clk_i, rst_ni)
  `ERY_ASSERT(IdleHolds_A, !clear_i && !valid_i |=> $stable(crc_q), clk_i, rst_ni)

endmodule
