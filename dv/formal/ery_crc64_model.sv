module ery_crc64 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        valid_i,
    input  logic [31:0] data_i,
    output logic [63:0] crc_o
);

  // CRC cut out: a free value, so both a match and a mismatch are explored
  (* anyseq *) logic [63:0] any_crc;

  assign crc_o = any_crc;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, clear_i, valid_i, data_i};

endmodule
