`include "ery_assert.svh"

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

  // the codeword of zero is zero in both codes
  localparam logic [RawWidth-1:0] InitWord = '0;

  logic [AddrWidth-1:0] init_addr_q;
  logic                 init_done_q;
  logic                 read_q;

  logic                 array_re;
  logic [AddrWidth-1:0] array_raddr;
  logic [ RawWidth-1:0] array_rdata;
  logic                 array_we;
  logic [AddrWidth-1:0] array_waddr;
  logic [ RawWidth-1:0] array_wdata;
  logic [ RawWidth-1:0] encoded;

  // init sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_addr_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      init_done_q <= (32'(init_addr_q) == Depth - 1);
    end
  end

  // port select
  always_comb begin
    if (!init_done_q) begin
      array_re    = 1'b0;
      array_raddr = raddr_i;
      array_we    = 1'b1;
      array_waddr = init_addr_q;
      array_wdata = InitWord;
    end else if (test_en_i) begin
      array_re    = test_req_i && !test_we_i;
      array_raddr = test_addr_i;
      array_we    = test_req_i && test_we_i;
      array_waddr = test_addr_i;
      array_wdata = test_wdata_i;
    end else begin
      array_re    = re_i;
      array_raddr = raddr_i;
      array_we    = we_i;
      array_waddr = waddr_i;
      array_wdata = encoded;
    end
  end

  // a read result is flagged only in the clock after a functional read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= init_done_q && !test_en_i && re_i;
    end
  end

  ery_ram_2p_array #(
      .Depth(Depth),
      .Width(RawWidth)
  ) u_array (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (array_re),
      .raddr_i(array_raddr),
      .rdata_o(array_rdata),
      .we_i   (array_we),
      .waddr_i(array_waddr),
      .wdata_i(array_wdata)
  );

  // code
  if (Ecc && DataWidth == ECC39_DATA_WIDTH) begin : g_ecc39
    ecc39_dec_t decoded;

    assign encoded      = ecc39_encode(wdata_i);
    assign decoded      = ecc39_decode(array_rdata);
    assign rdata_o      = decoded.data;
    assign ecc_corr_o   = read_q && decoded.corrected;
    assign ecc_uncorr_o = read_q && decoded.uncorrectable;
  end else if (Ecc && DataWidth == ECC72_DATA_WIDTH) begin : g_ecc72
    ecc72_dec_t decoded;

    assign encoded      = ecc72_encode(wdata_i);
    assign decoded      = ecc72_decode(array_rdata);
    assign rdata_o      = decoded.data;
    assign ecc_corr_o   = read_q && decoded.corrected;
    assign ecc_uncorr_o = read_q && decoded.uncorrectable;
  end else begin : g_raw
    assign encoded      = wdata_i;
    assign rdata_o      = array_rdata;
    assign ecc_corr_o   = 1'b0;
    assign ecc_uncorr_o = 1'b0;
  end

  assign init_done_o  = init_done_q;
  assign test_rdata_o = array_rdata;

  `ERY_ASSERT_INIT(EccWidth_A, !Ecc || DataWidth == 32 || DataWidth == 64)
  `ERY_ASSERT_KNOWN(RequestsKnown_A, {re_i, we_i, test_en_i, test_req_i}, clk_i, rst_ni)
  `ERY_ASSERT(NoRequestInInit_A, !init_done_o |-> !re_i && !we_i && !test_req_i, clk_i, rst_ni)
  `ERY_ASSERT(FunctionalIdleInTest_A, test_en_i |-> !re_i && !we_i, clk_i, rst_ni)
  `ERY_ASSERT(InitDoneHeld_A, init_done_o |=> init_done_o, clk_i, rst_ni)
  `ERY_ASSERT(ReadInRange_A, re_i |-> 32'(raddr_i) < Depth, clk_i, rst_ni)
  `ERY_ASSERT(WriteInRange_A, we_i |-> 32'(waddr_i) < Depth, clk_i, rst_ni)
  `ERY_ASSERT(TestAddressInRange_A, test_en_i && test_req_i |-> 32'(test_addr_i) < Depth, clk_i,
              rst_ni)
  `ERY_ASSERT(ReadDataKnown_A, read_q |-> !$isunknown({rdata_o, ecc_corr_o, ecc_uncorr_o}), clk_i,
              rst_ni)

endmodule
