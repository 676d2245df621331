module ery_sram_2p_model #(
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
    input  logic [    Width-1:0] A_BIST_BM,
    input  logic                 B_CLK,
    input  logic                 B_MEN,
    input  logic                 B_WEN,
    input  logic                 B_REN,
    input  logic [AddrWidth-1:0] B_ADDR,
    input  logic [    Width-1:0] B_DIN,
    input  logic                 B_DLY,
    output logic [    Width-1:0] B_DOUT,
    input  logic [    Width-1:0] B_BM,
    input  logic                 B_BIST_CLK,
    input  logic                 B_BIST_EN,
    input  logic                 B_BIST_MEN,
    input  logic                 B_BIST_WEN,
    input  logic                 B_BIST_REN,
    input  logic [AddrWidth-1:0] B_BIST_ADDR,
    input  logic [    Width-1:0] B_BIST_DIN,
    input  logic [    Width-1:0] B_BIST_BM
);

  logic [Width-1:0] memory[Depth];
  logic [Width-1:0] a_dout_q;
  logic [Width-1:0] b_dout_q;

  // the macro has no conflict handling: a read of a word that the other port
  // writes on the same edge returns unknown data
  function automatic logic other_writes(
      input logic other_clk, input logic other_men, input logic other_wen,
      input logic [AddrWidth-1:0] other_addr, input logic [AddrWidth-1:0] addr);
    return other_clk === 1'b1 && other_men === 1'b1 && other_wen === 1'b1 && other_addr == addr;
  endfunction

  task automatic access (input logic dly, input logic men, input logic wen, input logic ren,
                         input logic [AddrWidth-1:0] addr, input logic [Width-1:0] din,
                         input logic [Width-1:0] bm, input logic collision, output logic read,
                         output logic [Width-1:0] dout);
    logic [Width-1:0] merged;
    read = 1'b0;
    dout = 'x;
    if (dly !== 1'b1) $error("%m: DLY must be tied to 1");
    if ($isunknown(men) || (men && $isunknown({wen, ren, addr}))) begin
      $error("%m: unknown control at a clock edge");
      read = 1'b1;
    end else if (men) begin
      merged = (memory[addr] & ~bm) | (din & bm);
      read   = ren;
      if (ren && !collision) dout = wen ? merged : memory[addr];
      if (wen) memory[addr] = merged;
    end
  endtask

  always @(posedge A_CLK) begin
    logic read;
    logic [Width-1:0] dout;
    if (!A_BIST_EN) begin
      access (A_DLY, A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM, other_writes(
              B_CLK, B_MEN && !B_BIST_EN, B_WEN, B_ADDR, A_ADDR), read, dout);
      if (read) a_dout_q <= dout;
    end
  end

  always @(posedge A_BIST_CLK) begin
    logic read;
    logic [Width-1:0] dout;
    if (A_BIST_EN) begin
      access (A_DLY, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM, 1'b0,
              read, dout);
      if (read) a_dout_q <= dout;
    end
  end

  always @(posedge B_CLK) begin
    logic read;
    logic [Width-1:0] dout;
    if (!B_BIST_EN) begin
      access (B_DLY, B_MEN, B_WEN, B_REN, B_ADDR, B_DIN, B_BM, other_writes(
              A_CLK, A_MEN && !A_BIST_EN, A_WEN, A_ADDR, B_ADDR), read, dout);
      if (read) b_dout_q <= dout;
    end
  end

  always @(posedge B_BIST_CLK) begin
    logic read;
    logic [Width-1:0] dout;
    if (B_BIST_EN) begin
      access (B_DLY, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR, B_BIST_DIN, B_BIST_BM, 1'b0,
              read, dout);
      if (read) b_dout_q <= dout;
    end
  end

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

endmodule
