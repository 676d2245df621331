`include "ery_assert.svh"

module ery_ram_yield
  import ery_ecc_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned DataWidth = 32,
    parameter bit Ecc = 1'b1,
    parameter bit TwoPort = 1'b0,
    parameter int unsigned NumRams = 1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned RawWidth = !Ecc ? DataWidth : (DataWidth == 64) ? 72 : DataWidth + 7,
    localparam int unsigned SelWidth = (NumRams > 1) ? $clog2(NumRams) : 0,
    localparam int unsigned MtAddrWidth = AddrWidth + SelWidth
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    output logic                                  init_done_o,
    input  logic [    NumRams-1:0]                re_i,
    input  logic [    NumRams-1:0][AddrWidth-1:0] raddr_i,
    output logic [    NumRams-1:0][DataWidth-1:0] rdata_o,
    output logic [    NumRams-1:0]                ecc_corr_o,
    output logic [    NumRams-1:0]                ecc_uncorr_o,
    input  logic [    NumRams-1:0]                we_i,
    input  logic [    NumRams-1:0][AddrWidth-1:0] waddr_i,
    input  logic [    NumRams-1:0][DataWidth-1:0] wdata_i,
    input  logic                                  yield_i,
    input  logic                                  mt_req_i,
    output logic                                  mt_gnt_o,
    output logic                                  mt_gnt_next_o,
    input  logic                                  mt_access_i,
    input  logic                                  mt_we_i,
    input  logic [MtAddrWidth-1:0]                mt_addr_i,
    input  logic [   RawWidth-1:0]                mt_wdata_i,
    output logic [   RawWidth-1:0]                mt_rdata_o
);

  logic                               gnt_q;
  logic                               gnt_d;
  logic [  NumRams-1:0]               init_done;
  logic [  NumRams-1:0]               test_req;
  logic [  NumRams-1:0][RawWidth-1:0] test_rdata;
  logic [AddrWidth-1:0]               test_addr;
  logic                               test_access;

  assign test_access = mt_req_i && gnt_q && mt_access_i;
  assign test_addr = mt_addr_i[AddrWidth-1:0];

  // The grant is given once the owner yields and then held for the whole step, whatever the
  // owner wants meanwhile.
  assign gnt_d = mt_req_i && (&init_done) && (gnt_q || yield_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= 1'b0;
    end else begin
      gnt_q <= gnt_d;
    end
  end

  // test RAM select
  if (NumRams > 1) begin : g_select
    logic [SelWidth-1:0] sel_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_q <= '0;
      end else if (test_access) begin
        sel_q <= mt_addr_i[MtAddrWidth-1:AddrWidth];
      end
    end

    for (genvar r = 0; r < NumRams; r++) begin : g_req
      assign test_req[r] = test_access && mt_addr_i[MtAddrWidth-1:AddrWidth] == SelWidth'(r);
    end

    assign mt_rdata_o = test_rdata[sel_q];
  end else begin : g_single
    assign test_req   = test_access;
    assign mt_rdata_o = test_rdata[0];
  end

  for (genvar r = 0; r < NumRams; r++) begin : g_ram
    if (TwoPort) begin : g_1r1w
      ery_ram_1r1w #(
          .Depth    (Depth),
          .DataWidth(DataWidth),
          .Ecc      (Ecc)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .init_done_o (init_done[r]),
          .re_i        (re_i[r]),
          .raddr_i     (raddr_i[r]),
          .rdata_o     (rdata_o[r]),
          .ecc_corr_o  (ecc_corr_o[r]),
          .ecc_uncorr_o(ecc_uncorr_o[r]),
          .we_i        (we_i[r]),
          .waddr_i     (waddr_i[r]),
          .wdata_i     (wdata_i[r]),
          .test_en_i   (gnt_q),
          .test_req_i  (test_req[r]),
          .test_we_i   (mt_we_i),
          .test_addr_i (test_addr),
          .test_wdata_i(mt_wdata_i),
          .test_rdata_o(test_rdata[r])
      );
    end else begin : g_sp
      ery_ram_sp #(
          .Depth    (Depth),
          .DataWidth(DataWidth),
          .Ecc      (Ecc)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .init_done_o (init_done[r]),
          .req_i       (re_i[r] || we_i[r]),
          .we_i        (we_i[r]),
          .addr_i      (we_i[r] ? waddr_i[r] : raddr_i[r]),
          .wdata_i     (wdata_i[r]),
          .rdata_o     (rdata_o[r]),
          .ecc_corr_o  (ecc_corr_o[r]),
          .ecc_uncorr_o(ecc_uncorr_o[r]),
          .test_en_i   (gnt_q),
          .test_req_i  (test_req[r]),
          .test_we_i   (mt_we_i),
          .test_addr_i (test_addr),
          .test_wdata_i(mt_wdata_i),
          .test_rdata_o(test_rdata[r])
      );

      `ERY_ASSERT(OneAccessPerClock_A, !(re_i[r] && we_i[r]), clk_i, rst_ni)
    end
  end

  assign init_done_o   = &init_done;
  assign mt_gnt_o      = gnt_q;
  assign mt_gnt_next_o = gnt_d;

  `ERY_ASSERT_KNOWN(MarchRequestKnown_A, {mt_req_i, mt_access_i, yield_i}, clk_i, rst_ni)
  `ERY_ASSERT(GrantFollowsRequest_A, gnt_q |-> $past(mt_req_i), clk_i, rst_ni)
  `ERY_ASSERT(GrantHeld_A, gnt_q && mt_req_i |=> gnt_q, clk_i, rst_ni)
  `ERY_ASSERT(NoUseInGrant_A, gnt_q |-> !(|re_i) && !(|we_i), clk_i, rst_ni)
  `ERY_ASSERT(AccessOnlyGranted_A, mt_access_i && mt_req_i |-> gnt_q, clk_i, rst_ni)

endmodule
