`include "ery_assert.svh"

module ery_ram_sp_array #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 39,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseFlops = Depth * Width <= FlopLimit;

  // Macro plan. A 39-bit word of up to 256 entries fits one 256x48 macro, a 72-bit word is
  // split into a 64-bit block and an 8-bit block, and any other shape is built from 512x16.
  localparam bit Narrow = Width > 32 && Width <= 48 && Depth <= 256;
  localparam bit Wide = Width > 64 && Width <= 72;
  localparam int unsigned MainWidth = Wide ? 64 : Width;
  localparam int unsigned MainTileWidth = Narrow ? 48 : Wide ? 64 : 16;
  localparam int unsigned MainTileDepth =
      Narrow ? 256 : !Wide ? 512 : (Depth <= 256) ? 256 : (Depth <= 512) ? 512 : 2048;
  localparam int unsigned TailWidth = Width - MainWidth;
  localparam int unsigned TailTileWidth = 8;
  localparam int unsigned TailTileDepth = (Depth <= 256) ? 256 : (Depth <= 512) ? 512 : 4096;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_q;

    // not reset, the wrapper sweeps the array after reset
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          storage_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= storage_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    ery_sram_1p_block #(
        .Depth    (Depth),
        .Width    (MainWidth),
        .TileDepth(MainTileDepth),
        .TileWidth(MainTileWidth)
    ) u_main (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i[MainWidth-1:0]),
        .rdata_o(rdata_o[MainWidth-1:0])
    );

    if (TailWidth > 0) begin : g_tail
      ery_sram_1p_block #(
          .Depth    (Depth),
          .Width    (TailWidth),
          .TileDepth(TailTileDepth),
          .TileWidth(TailTileWidth)
      ) u_tail (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (req_i),
          .we_i   (we_i),
          .addr_i (addr_i),
          .wdata_i(wdata_i[Width-1:MainWidth]),
          .rdata_o(rdata_o[Width-1:MainWidth])
      );
    end
  end

  `ERY_ASSERT_KNOWN(RequestKnown_A, req_i, clk_i, rst_ni)
  `ERY_ASSERT(AccessKnown_A, req_i |-> !$isunknown({we_i, addr_i}), clk_i, rst_ni)
  `ERY_ASSERT(AddressInRange_A, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)

endmodule
