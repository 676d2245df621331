`include "ery_assert.svh"

module ery_diag_port
  import ery_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tck_i,
    input  logic                         trst_ni,
    input  logic                         sys_rst_ni,
    input  logic                         tms_i,
    input  logic                         tdi_i,
    output logic                         tdo_o,
    output logic                         tdo_oe_o,
    input  logic       [  WordWidth-1:0] trng_data_i,
    input  logic                         trng_valid_i,
    output logic                         trng_ready_o,
    input  logic                         trng_health_ok_i,
    input  logic       [OtpKeyWidth-1:0] otp_key_i,
    input  logic                         otp_key_valid_i,
    output logic                         dap_req_o,
    output logic                         dap_we_o,
    output logic       [           15:0] dap_addr_o,
    output logic       [  WordWidth-1:0] dap_wdata_o,
    input  logic                         dap_gnt_i,
    input  logic                         dap_rvalid_i,
    input  logic       [  WordWidth-1:0] dap_rdata_i,
    input  logic                         dap_err_i,
    input  logic       [            1:0] dap_err_reason_i,
    input  win_req_t                     win_req_i,
    output win_rsp_t                     win_rsp_o,
    output logic                         event_valid_o,
    output event_req_t                   event_o
);

  localparam int unsigned KsFifoDepth = 4;
  localparam int unsigned KsWordWidth = TrivBitsPerClock + 1;

  // clk_i side of the keystream
  logic triv_clear;
  logic triv_load;
  logic triv_running;
  logic ks_wvalid;
  logic ks_wready;
  logic [TrivBitsPerClock-1:0] ks_wdata;
  logic ks_wfirst;
  logic ks_flush;
  logic [IvWidth-1:0] iv;
  logic iv_valid;

  // TCK side
  logic tck_rst_n;
  logic ks_rst_n;
  logic ks_rvalid;
  logic ks_rready;
  logic [TrivBitsPerClock-1:0] ks_rdata;
  logic ks_rfirst;
  logic stale;
  logic drop_toggle;
  logic acc_req;
  logic acc_we;
  logic [15:0] acc_addr;
  logic [WordWidth-1:0] acc_wdata;

  // results towards TCK
  logic acc_ack;
  logic res_we;
  logic [15:0] res_addr;
  logic [WordWidth-1:0] res_rdata;
  logic res_error;

  ery_trivium u_trivium (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (triv_clear),
      .load_i    (triv_load),
      .key_i     (otp_key_i),
      .iv_i      (iv),
      .running_o (triv_running),
      .ks_valid_o(ks_wvalid),
      .ks_ready_i(ks_wready),
      .ks_data_o (ks_wdata),
      .ks_first_o(ks_wfirst)
  );

  // Either side in reset holds the FIFO empty on both sides, and the keystream side of TCK
  // is held in reset during a flush.
  ery_async_fifo #(
      .Width(KsWordWidth),
      .Depth(KsFifoDepth)
  ) u_ks_fifo (
      .wclk_i  (clk_i),
      .wrst_ni (rst_ni),
      .wvalid_i(ks_wvalid),
      .wready_o(ks_wready),
      .wdata_i ({ks_wfirst, ks_wdata}),
      .rclk_i  (tck_i),
      .rrst_ni (ks_rst_n),
      .rvalid_o(ks_rvalid),
      .rready_i(ks_rready),
      .rdata_o ({ks_rfirst, ks_rdata})
  );

  ery_tap u_tap (
      .tck_i        (tck_i),
      .trst_ni      (trst_ni),
      .sys_rst_ni   (sys_rst_ni),
      .tms_i        (tms_i),
      .tdi_i        (tdi_i),
      .tdo_o        (tdo_o),
      .tdo_oe_o     (tdo_oe_o),
      .ks_flush_i   (ks_flush),
      .tck_rst_no   (tck_rst_n),
      .ks_rst_no    (ks_rst_n),
      .iv_i         (iv),
      .iv_valid_i   (iv_valid),
      .ks_valid_i   (ks_rvalid),
      .ks_ready_o   (ks_rready),
      .ks_data_i    (ks_rdata),
      .ks_first_i   (ks_rfirst),
      .stale_o      (stale),
      .acc_req_o    (acc_req),
      .acc_we_o     (acc_we),
      .acc_addr_o   (acc_addr),
      .acc_wdata_o  (acc_wdata),
      .acc_ack_i    (acc_ack),
      .res_we_i     (res_we),
      .res_addr_i   (res_addr),
      .res_rdata_i  (res_rdata),
      .res_error_i  (res_error),
      .drop_toggle_o(drop_toggle)
  );

  ery_dap_bridge u_bridge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trng_data_i     (trng_data_i),
      .trng_valid_i    (trng_valid_i),
      .trng_ready_o    (trng_ready_o),
      .trng_health_ok_i(trng_health_ok_i),
      .otp_key_valid_i (otp_key_valid_i),
      .triv_clear_o    (triv_clear),
      .triv_load_o     (triv_load),
      .triv_running_i  (triv_running),
      .ks_flush_o      (ks_flush),
      .iv_o            (iv),
      .iv_valid_o      (iv_valid),
      .trst_ni         (trst_ni),
      .tck_rst_ni      (tck_rst_n),
      .ks_rst_ni       (ks_rst_n),
      .stale_i         (stale),
      .drop_toggle_i   (drop_toggle),
      .acc_req_i       (acc_req),
      .acc_we_i        (acc_we),
      .acc_addr_i      (acc_addr),
      .acc_wdata_i     (acc_wdata),
      .acc_ack_o       (acc_ack),
      .res_we_o        (res_we),
      .res_addr_o      (res_addr),
      .res_rdata_o     (res_rdata),
      .res_error_o     (res_error),
      .dap_req_o       (dap_req_o),
      .dap_we_o        (dap_we_o),
      .dap_addr_o      (dap_addr_o),
      .dap_wdata_o     (dap_wdata_o),
      .dap_gnt_i       (dap_gnt_i),
      .dap_rvalid_i    (dap_rvalid_i),
      .dap_rdata_i     (dap_rdata_i),
      .dap_err_i       (dap_err_i),
      .dap_err_reason_i(dap_err_reason_i),
      .win_req_i       (win_req_i),
      .win_rsp_o       (win_rsp_o),
      .event_valid_o   (event_valid_o),
      .event_o         (event_o)
  );

  `ERY_ASSERT(NoKeystreamWhileFlushing_A, ks_wvalid && ks_wready |-> !ks_flush, clk_i, rst_ni)
  `ERY_ASSERT(NoKeystreamBeforeIv_A, ks_wvalid |-> iv_valid || $past(iv_valid), clk_i, rst_ni)
  `ERY_ASSERT(NoTakeWhileClkReset_A, ks_rvalid && ks_rready |-> !ks_flush, tck_i, ks_rst_n)

endmodule
