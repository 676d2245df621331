module ery_regfile_commit_props
  import ery_pkg::*;
#(
    parameter int unsigned NumBanks = 3,
    parameter int unsigned CfgAddrWidth = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [CfgAddrWidth-1:0] rd_addr_i,
    input logic [   WordWidth-1:0] rd_data_o,
    input logic [    NumBanks-1:0] lock_o,
    input logic [    NumBanks-1:0] commit_start_o,
    input logic [    NumBanks-1:1] check_done_i,
    input logic                    commit_done_o,
    input logic                    commit_rejected_o
);

  localparam logic [CfgAddrWidth-1:0] AddrCrcExpected = 8'h42;
  localparam logic [CfgAddrWidth-1:0] AddrCoreShadow = 8'h80;

  // bank of a shadow word, NumBanks for other addresses
  function automatic int unsigned bank_of(logic [CfgAddrWidth-1:0] addr);
    if (addr >= AddrCoreShadow && 32'(addr) < 32'(AddrCoreShadow) + CoreBankWords) begin
      return 0;
    end
    if (addr >= AddrCrcExpected && 32'(addr) < 32'(AddrCrcExpected) + NumBanks) begin
      return 32'(addr - AddrCrcExpected);
    end
    return NumBanks;
  endfunction

  logic        [CfgAddrWidth-1:0] rd_addr_q;
  logic        [   WordWidth-1:0] rd_data_q;
  logic        [    NumBanks-1:0] lock_q;
  logic        [    NumBanks-1:0] start_q;
  logic                           running_q;
  int unsigned                    bank;
  logic                           held_ok;
  logic                           lock_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_addr_q <= '0;
      rd_data_q <= '0;
      lock_q    <= '0;
      start_q   <= '0;
      running_q <= 1'b0;
    end else begin
      rd_addr_q <= rd_addr_i;
      rd_data_q <= rd_data_o;
      lock_q    <= lock_o;
      start_q   <= commit_start_o;
      running_q <= 1'b1;
    end
  end

  // a shadow word read twice across a locked clock has not changed
  assign bank = bank_of(rd_addr_i);
  assign held_ok = !(running_q && bank < NumBanks && rd_addr_i == rd_addr_q && lock_q[bank]) ||
      rd_data_o == rd_data_q;

  // the lock rises with a commit request and falls with its swap or rejection
  assign lock_ok = ((lock_o & ~lock_q) & ~start_q) == '0 &&
      ((lock_q & ~lock_o) == '0 || commit_done_o || commit_rejected_o);

`ifdef FORMAL
  logic started_q = 1'b0;
  (* anyconst *) logic [CfgAddrWidth-1:0] watch;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // the table walks of the other banks report only while their bank is locked
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (rd_addr_i == watch);
    assume ((check_done_i & ~lock_o[NumBanks-1:1]) == '0);
    if (rst_ni) begin
      LockedShadowHeld : assert (held_ok);
    end
    if (running_q && rst_ni) begin
      LockUntilSwapOrReject : assert (lock_ok);
    end
  end
`else
  LockedShadowHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_ok)
  else $error("%m: LockedShadowHeld_A failed");

  LockUntilSwapOrReject_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> lock_ok)
  else $error("%m: LockUntilSwapOrReject_A failed");
`endif

endmodule

bind ery_regfile_commit ery_regfile_commit_props u_regfile_commit_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rd_addr_i        (rd_addr_i),
    .rd_data_o        (rd_data_o),
    .lock_o           (lock_o),
    .commit_start_o   (commit_start_o),
    .check_done_i     (check_done_i),
    .commit_done_o    (commit_done_o),
    .commit_rejected_o(commit_rejected_o)
);
