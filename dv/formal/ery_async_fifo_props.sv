module ery_async_fifo_props #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4
) (
    input logic             wclk_i,
    input logic             wrst_ni,
    input logic             wvalid_i,
    input logic             wready_o,
    input logic [Width-1:0] wdata_i,
    input logic             rclk_i,
    input logic             rrst_ni,
    input logic             rvalid_o,
    input logic             rready_i,
    input logic [Width-1:0] rdata_o
);

  localparam int unsigned CountWidth = $clog2(Depth) + 2;
  localparam int unsigned RefDepth = 2 * Depth;

  logic                  both_rst_n;
  logic [CountWidth-1:0] written_q;
  logic [CountWidth-1:0] read_q;
  logic [CountWidth-1:0] fill;
  logic [     Width-1:0] ref_q      [RefDepth];
  logic [     Width-1:0] expected;
  logic                  head_ok;
  logic                  fill_ok;
  logic                  held_empty;

  assign both_rst_n = wrst_ni & rrst_ni;

  // words accepted and taken since the last reset of either side, with a copy of each word
  always_ff @(posedge wclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      written_q <= '0;
    end else if (wvalid_i && wready_o) begin
      written_q <= written_q + 1'b1;
    end
  end

  always_ff @(posedge wclk_i) begin
    if (wvalid_i && wready_o) begin
      ref_q[written_q[$clog2(RefDepth)-1:0]] <= wdata_i;
    end
  end

  always_ff @(posedge rclk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      read_q <= '0;
    end else if (rvalid_o && rready_i) begin
      read_q <= read_q + 1'b1;
    end
  end

  assign fill = written_q - read_q;
  assign expected = ref_q[read_q[$clog2(RefDepth)-1:0]];
  assign head_ok = !rvalid_o || (fill != '0 && rdata_o == expected);
  assign fill_ok = fill <= CountWidth'(Depth);
  assign held_empty = both_rst_n || (!rvalid_o && !wready_o);

`ifdef FORMAL
  (* gclk *)logic formal_clk;
  logic started_q = 1'b0;

  always_ff @(posedge formal_clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!both_rst_n);
    end
    InOrderOnce : assert (head_ok);
    FillBound : assert (fill_ok);
    EmptyInReset : assert (held_empty);
  end
`else
  InOrderOnce_A :
  assert property (@(posedge rclk_i) disable iff (!both_rst_n) head_ok)
  else $error("%m: InOrderOnce_A failed");

  FillBound_A :
  assert property (@(posedge wclk_i) disable iff (!both_rst_n) fill_ok)
  else $error("%m: FillBound_A failed");

  EmptyInResetWrite_A :
  assert property (@(posedge wclk_i) held_empty)
  else $error("%m: EmptyInResetWrite_A failed");

  EmptyInResetRead_A :
  assert property (@(posedge rclk_i) held_empty)
  else $error("%m: EmptyInResetRead_A failed");
`endif

endmodule

bind ery_async_fifo ery_async_fifo_props #(
    .Width(Width),
    .Depth(Depth)
) u_async_fifo_props (
    .wclk_i  (wclk_i),
    .wrst_ni (wrst_ni),
    .wvalid_i(wvalid_i),
    .wready_o(wready_o),
    .wdata_i (wdata_i),
    .rclk_i  (rclk_i),
    .rrst_ni (rrst_ni),
    .rvalid_o(rvalid_o),
    .rready_i(rready_i),
    .rdata_o (rdata_o)
);
