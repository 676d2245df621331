`include "ery_assert.svh"

module ery_sram_1p_block #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 16,
    parameter int unsigned TileDepth = 512,
    parameter int unsigned TileWidth = 16,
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

  localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * TileWidth;
  localparam int unsigned RowSlots = 2 ** RowWidth;

  logic [     RowWidth-1:0]                  row;
  logic [     RowWidth-1:0]                  read_row_q;
  logic [TileAddrWidth-1:0]                  tile_addr;
  logic [  PaddedWidth-1:0]                  padded_wdata;
  logic [     RowSlots-1:0][PaddedWidth-1:0] row_rdata;
  logic [  PaddedWidth-1:0]                  read_word;

  // address split
  if (Rows > 1) begin : g_rows
    assign row       = addr_i[AddrWidth-1:TileAddrWidth];
    assign tile_addr = addr_i[TileAddrWidth-1:0];
  end else begin : g_one_row
    assign row = '0;

    always_comb begin
      tile_addr = '0;
      tile_addr[AddrWidth-1:0] = addr_i;
    end
  end

  always_comb begin
    padded_wdata = '0;
    padded_wdata[Width-1:0] = wdata_i;
  end

  // tile grid
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Columns; c++) begin : g_column
      ery_sram_1p_tile #(
          .Depth(TileDepth),
          .Width(TileWidth)
      ) u_tile (
          .clk_i  (clk_i),
          .req_i  (req_i && row == RowWidth'(r)),
          .we_i   (we_i),
          .addr_i (tile_addr),
          .wdata_i(padded_wdata[c*TileWidth+:TileWidth]),
          .rdata_o(row_rdata[r][c*TileWidth+:TileWidth])
      );
    end
  end

  // unused row slots read as zero
  for (genvar r = Rows; r < RowSlots; r++) begin : g_spare_row
    assign row_rdata[r] = '0;
  end

  // read row select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= '0;
    end else if (req_i && !we_i) begin
      read_row_q <= row;
    end
  end

  assign read_word = row_rdata[read_row_q];
  assign rdata_o   = read_word[Width-1:0];

  `ERY_ASSERT_INIT(TileDepthPowerOfTwo_A, (TileDepth & (TileDepth - 1)) == 0)
  `ERY_ASSERT(AddressInRange_A, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)

endmodule
