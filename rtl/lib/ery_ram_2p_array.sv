`include "ery_assert.svh"

module ery_ram_2p_array #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 39,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseFlops = Depth * Width <= FlopLimit;

  // Macro plan. A 39-bit word is split into a 32-bit block and an 8 or 16-bit block, and any
  // other shape is built from 16-bit tiles, 512 or 1024 deep.
  localparam bit Split = Width > 32 && Width <= 48;
  localparam int unsigned MainWidth = Split ? 32 : Width;
  localparam int unsigned TileDepth = (Depth <= 512) ? 512 : 1024;
  localparam int unsigned MainTileWidth = Split ? 32 : 16;
  localparam int unsigned TailWidth = Width - MainWidth;
  localparam int unsigned TailTileWidth = (TailWidth <= 8 && TileDepth == 512) ? 8 : 16;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_q;

    // not reset, the wrapper sweeps the array after reset
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= storage_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    logic                 pending_q;
    logic [AddrWidth-1:0] pending_addr_q;
    logic [    Width-1:0] pending_data_q;
    logic                 forward_q;
    logic [    Width-1:0] forward_data_q;
    logic [    Width-1:0] macro_rdata;

    // The macros do not define a read of the word that the other port writes on the same edge.
    // Each write therefore reaches them one clock late from a holding register, and a read of
    // the held address takes the held data instead.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        forward_q <= 1'b0;
      end else begin
        pending_q <= we_i;
        if (re_i) begin
          forward_q <= pending_q && pending_addr_q == raddr_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        pending_addr_q <= waddr_i;
        pending_data_q <= wdata_i;
      end
      if (re_i) begin
        forward_data_q <= pending_data_q;
      end
    end

    ery_sram_2p_block #(
        .Depth    (Depth),
        .Width    (MainWidth),
        .TileDepth(TileDepth),
        .TileWidth(MainTileWidth)
    ) u_main (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(macro_rdata[MainWidth-1:0]),
        .we_i   (pending_q),
        .waddr_i(pending_addr_q),
        .wdata_i(pending_data_q[MainWidth-1:0])
    );

    if (TailWidth > 0) begin : g_tail
      ery_sram_2p_block #(
          .Depth    (Depth),
          .Width    (TailWidth),
          .TileDepth(TileDepth),
          .TileWidth(TailTileWidth)
      ) u_tail (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (re_i),
          .raddr_i(raddr_i),
          .rdata_o(macro_rdata[Width-1:MainWidth]),
          .we_i   (pending_q),
          .waddr_i(pending_addr_q),
          .wdata_i(pending_data_q[Width-1:MainWidth])
      );
    end

    assign rdata_o = forward_q ? forward_data_q : macro_rdata;
  end

  `ERY_ASSERT_KNOWN(EnablesKnown_A, {re_i, we_i}, clk_i, rst_ni)
  `ERY_ASSERT(ReadAddressKnown_A, re_i |-> !$isunknown(raddr_i), clk_i, rst_ni)
  `ERY_ASSERT(WriteAddressKnown_A, we_i |-> !$isunknown(waddr_i), clk_i, rst_ni)
  `ERY_ASSERT(ReadInRange_A, re_i |-> 32'(raddr_i) < Depth, clk_i, rst_ni)
  `ERY_ASSERT(WriteInRange_A, we_i |-> 32'(waddr_i) < Depth, clk_i, rst_ni)

endmodule
