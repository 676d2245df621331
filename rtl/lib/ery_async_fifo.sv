`include "ery_assert.svh"

module ery_async_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4
) (
    input  logic             wclk_i,
    input  logic             wrst_ni,
    input  logic             wvalid_i,
    output logic             wready_o,
    input  logic [Width-1:0] wdata_i,
    input  logic             rclk_i,
    input  logic             rrst_ni,
    output logic             rvalid_o,
    input  logic             rready_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PtrWidth = AddrWidth + 1;

  logic                both_rst_n;
  logic                wside_rst_n;
  logic                rside_rst_n;

  logic                write;
  logic [PtrWidth-1:0] wbin_d;
  logic [PtrWidth-1:0] wbin_q;
  logic [PtrWidth-1:0] wgray_d;
  logic [PtrWidth-1:0] wgray_q;
  logic [PtrWidth-1:0] rgray_wclk;
  logic [PtrWidth-1:0] rbin_wclk;
  logic                wfull_d;
  logic                wfull_q;

  logic                read;
  logic [PtrWidth-1:0] rbin_d;
  logic [PtrWidth-1:0] rbin_q;
  logic [PtrWidth-1:0] rgray_d;
  logic [PtrWidth-1:0] rgray_q;
  logic [PtrWidth-1:0] wgray_rclk;
  logic                rempty_d;
  logic                rempty_q;

  logic [   Width-1:0] storage_q   [Depth];

  function automatic logic [PtrWidth-1:0] gray_to_bin(logic [PtrWidth-1:0] gray);
    logic [PtrWidth-1:0] bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Either reset clears the pointers of both sides, so the two sides never disagree
  // on what is stored. Each side leaves reset on its own clock.
  assign both_rst_n = wrst_ni & rrst_ni;

  ery_rst_sync u_wside_rst_sync (
      .clk_i (wclk_i),
      .rst_ni(both_rst_n),
      .rst_no(wside_rst_n)
  );

  ery_rst_sync u_rside_rst_sync (
      .clk_i (rclk_i),
      .rst_ni(both_rst_n),
      .rst_no(rside_rst_n)
  );

  // pointer crossings
  for (genvar i = 0; i < PtrWidth; i++) begin : g_ptr_sync
    ery_sync_bit u_rgray_sync (
        .clk_i (wclk_i),
        .rst_ni(wside_rst_n),
        .d_i   (rgray_q[i]),
        .q_o   (rgray_wclk[i])
    );

    ery_sync_bit u_wgray_sync (
        .clk_i (rclk_i),
        .rst_ni(rside_rst_n),
        .d_i   (wgray_q[i]),
        .q_o   (wgray_rclk[i])
    );
  end

  // write side
  assign write = wvalid_i & ~wfull_q;
  assign wbin_d = wbin_q + PtrWidth'(write);
  assign wgray_d = (wbin_d >> 1) ^ wbin_d;
  assign rbin_wclk = gray_to_bin(rgray_wclk);
  assign wfull_d = (wbin_d[AddrWidth] != rbin_wclk[AddrWidth]) &&
                   (wbin_d[AddrWidth-1:0] == rbin_wclk[AddrWidth-1:0]);

  always_ff @(posedge wclk_i or negedge wside_rst_n) begin
    if (!wside_rst_n) begin
      wbin_q  <= '0;
      wgray_q <= '0;
      wfull_q <= 1'b1;
    end else begin
      wbin_q  <= wbin_d;
      wgray_q <= wgray_d;
      wfull_q <= wfull_d;
    end
  end

  always_ff @(posedge wclk_i) begin
    if (write) begin
      storage_q[wbin_q[AddrWidth-1:0]] <= wdata_i;
    end
  end

  assign wready_o = ~wfull_q;

  // read side
  assign read = rready_i & ~rempty_q;
  assign rbin_d = rbin_q + PtrWidth'(read);
  assign rgray_d = (rbin_d >> 1) ^ rbin_d;
  assign rempty_d = (rgray_d == wgray_rclk);

  always_ff @(posedge rclk_i or negedge rside_rst_n) begin
    if (!rside_rst_n) begin
      rbin_q   <= '0;
      rgray_q  <= '0;
      rempty_q <= 1'b1;
    end else begin
      rbin_q   <= rbin_d;
      rgray_q  <= rgray_d;
      rempty_q <= rempty_d;
    end
  end

  assign rvalid_o = ~rempty_q;
  assign rdata_o  = storage_q[rbin_q[AddrWidth-1:0]];

  `ERY_ASSERT_INIT(DepthPowerOfTwo_A, Depth >= 2 && (Depth & (Depth - 1)) == 0)

  `ERY_ASSERT_KNOWN(WriteValidKnown_A, wvalid_i, wclk_i, wside_rst_n)
  `ERY_ASSERT(WriteDataKnown_A, wvalid_i |-> !$isunknown(wdata_i), wclk_i, wside_rst_n)
  `ERY_ASSERT(WriteFill_A, wbin_q - rbin_wclk <= PtrWidth'(Depth), wclk_i, wside_rst_n)
  `ERY_ASSERT(WriteGrayOneStep_A, $countones(wgray_q ^ $past(wgray_q)) <= 1, wclk_i, wside_rst_n)

  `ERY_ASSERT_KNOWN(ReadReadyKnown_A, rready_i, rclk_i, rside_rst_n)
  `ERY_ASSERT(ReadFill_A, gray_to_bin(wgray_rclk) - rbin_q <= PtrWidth'(Depth), rclk_i, rside_rst_n)
  `ERY_ASSERT(ReadValidHeld_A, rvalid_o && !rready_i |=> rvalid_o, rclk_i, rside_rst_n)
  `ERY_ASSERT(ReadDataHeld_A, rvalid_o && !rready_i |=> $stable(rdata_o), rclk_i, rside_rst_n)
  `ERY_ASSERT(ReadDataKnown_A, rvalid_o |-> !$isunknown(rdata_o), rclk_i, rside_rst_n)

endmodule
