`include "ery_assert.svh"

module ery_sram_1p_tile #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 16,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  if (Depth == 256 && Width == 48) begin : g_256x48
    RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 256 && Width == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 256 && Width == 8) begin : g_256x8
    RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 512 && Width == 16) begin : g_512x16
    RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 512 && Width == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 512 && Width == 8) begin : g_512x8
    RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 2048 && Width == 64) begin : g_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 4096 && Width == 8) begin : g_4096x8
    RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_unknown
    `ERY_ASSERT_INIT(KnownShape_A, 1'b0)
    assign rdata_o = 'x;
  end

  `ERY_ASSERT_KNOWN(RequestKnown_A, req_i, clk_i, 1'b1)
  `ERY_ASSERT(AccessKnown_A, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
