module ery_ram_sp
  import ery_ecc_pkg::*;
#(
    parameter int unsigned Depth = 256,
    parameter int unsigned DataWidth = 32,
    parameter bit Ecc = 1'b1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned RawWidth = !Ecc ? DataWidth : (DataWidth == 64) ? 72 : DataWidth + 7
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic                 init_done_o,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [DataWidth-1:0] wdata_i,
    output logic [DataWidth-1:0] rdata_o,
    output logic                 ecc_corr_o,
    output logic                 ecc_uncorr_o,
    input  logic                 test_en_i,
    input  logic                 test_req_i,
    input  logic                 test_we_i,
    input  logic [AddrWidth-1:0] test_addr_i,
    input  logic [ RawWidth-1:0] test_wdata_i,
    output logic [ RawWidth-1:0] test_rdata_o
);

  // array cut out: free read data and ECC flags, ready one clock after reset
  (* anyseq *)logic [DataWidth-1:0] any_rdata;
  (* anyseq *)logic [ RawWidth-1:0] any_test_rdata;
  (* anyseq *)logic                 any_corr;
  (* anyseq *)logic                 any_uncorr;
  logic                 init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o  = init_done_q;
  assign rdata_o      = any_rdata;
  assign ecc_corr_o   = any_corr;
  assign ecc_uncorr_o = any_uncorr && !any_corr;
  assign test_rdata_o = any_test_rdata;

  logic unused_inputs;
  assign unused_inputs = ^{req_i, we_i, addr_i, wdata_i, test_en_i, test_req_i, test_we_i,
                           test_addr_i, test_wdata_i};

endmodule
