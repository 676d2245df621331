module ery_sram_1p_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 A_CLK,
    input  logic                 A_MEN,
    input  logic                 A_WEN,
    input  logic                 A_REN,
    input  logic [AddrWidth-1:0] A_ADDR,
    input  logic [    Width-1:0] A_DIN,
    input  logic                 A_DLY,
    output logic [    Width-1:0] A_DOUT,
    input  logic [    Width-1:0] A_BM,
    input  logic                 A_BIST_CLK,
    input  logic                 A_BIST_EN,
    input  logic                 A_BIST_MEN,
    input  logic                 A_BIST_WEN,
    input  logic                 A_BIST_REN,
    input  logic [AddrWidth-1:0] A_BIST_ADDR,
    input  logic [    Width-1:0] A_BIST_DIN,
    input  logic [    Width-1:0] A_BIST_BM
);

  logic [Width-1:0] memory [Depth];
  logic [Width-1:0] dout_q;

  // Writes land in the array at once and read data goes out through a
  // nonblocking assignment, so the user sees it after the clock edge like a flop.
  task automatic access (input logic men, input logic wen, input logic ren,
                         input logic [AddrWidth-1:0] addr, input logic [Width-1:0] din,
                         input logic [Width-1:0] bm);
    logic [Width-1:0] merged;
    if (A_DLY !== 1'b1) $error("%m: A_DLY must be tied to 1");
    if ($isunknown(men) || (men && $isunknown({wen, ren, addr}))) begin
      $error("%m: unknown control at a clock edge");
      dout_q <= 'x;
    end else if (men) begin
      merged = (memory[addr] & ~bm) | (din & bm);
      if (ren) dout_q <= wen ? merged : memory[addr];
      if (wen) memory[addr] = merged;
    end
  endtask

  always @(posedge A_CLK) begin
    if (!A_BIST_EN) access (A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM);
  end

  always @(posedge A_BIST_CLK) begin
    if (A_BIST_EN) access (A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM);
  end

  assign A_DOUT = dout_q;

endmodule
