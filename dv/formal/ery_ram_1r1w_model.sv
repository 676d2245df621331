module ery_ram_1r1w
  import ery_ecc_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned DataWidth = 32,
    parameter bit Ecc = 1'b1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned RawWidth = !Ecc ? DataWidth : (DataWidth == 64) ? 72 : DataWidth + 7
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic                 init_done_o,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [DataWidth-1:0] rdata_o,
    output logic                 ecc_corr_o,
    output logic                 ecc_uncorr_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [DataWidth-1:0] wdata_i,
    input  logic                 test_en_i,
    input  logic                 test_req_i,
    input  logic                 test_we_i,
    input  logic [AddrWidth-1:0] test_addr_i,
    input  logic [ RawWidth-1:0] test_wdata_i,
    output logic [ RawWidth-1:0] test_rdata_o
);

  // the single-port model ignores its inputs, so both ports map onto its one port
  ery_ram_sp #(
      .Depth    (Depth),
      .DataWidth(DataWidth),
      .Ecc      (Ecc)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (init_done_o),
      .req_i       (re_i || we_i),
      .we_i        (we_i),
      .addr_i      (we_i ? waddr_i : raddr_i),
      .wdata_i     (wdata_i),
      .rdata_o     (rdata_o),
      .ecc_corr_o  (ecc_corr_o),
      .ecc_uncorr_o(ecc_uncorr_o),
      .test_en_i   (test_en_i),
      .test_req_i  (test_req_i),
      .test_we_i   (test_we_i),
      .test_addr_i (test_addr_i),
      .test_wdata_i(test_wdata_i),
      .test_rdata_o(test_rdata_o)
  );

endmodule
