module tb_pair;

  timeunit 1ps;
  timeprecision 1ps;

  import ery_pkg::*;
  import ery_pb_pkg::*;

  logic clk_ref;
  logic [NumSides-1:0] clk;
  logic [NumSides-1:0] rst_n;

  // hub ports, by side
  logic [NumSides-1:0][NumChan-1:0] ch_rx_tvalid;
  logic [NumSides-1:0][NumChan-1:0] ch_rx_tready;
  logic [NumSides-1:0][NumChan-1:0][WordWidth-1:0] ch_rx_tdata;
  logic [NumSides-1:0][NumChan-1:0] ch_rx_tlast;
  logic [NumSides-1:0][NumChan-1:0] ch_tx_tvalid;
  logic [NumSides-1:0][NumChan-1:0] ch_tx_tready;
  logic [NumSides-1:0][NumChan-1:0][WordWidth-1:0] ch_tx_tdata;
  logic [NumSides-1:0][NumChan-1:0] ch_tx_tlast;
  logic [NumSides-1:0] om_tx_tvalid;
  logic [NumSides-1:0] om_tx_tready;
  logic [NumSides-1:0][WordWidth-1:0] om_tx_tdata;
  logic [NumSides-1:0] om_tx_tlast;
  logic [NumSides-1:0] om_rx_tvalid;
  logic [NumSides-1:0] om_rx_tready;
  logic [NumSides-1:0][WordWidth-1:0] om_rx_tdata;
  logic [NumSides-1:0] om_rx_tlast;
  logic [NumSides-1:0] pair_rx_tvalid;
  logic [NumSides-1:0] pair_rx_tready;
  logic [NumSides-1:0][WordWidth-1:0] pair_rx_tdata;
  logic [NumSides-1:0] pair_rx_tlast;
  logic [NumSides-1:0] pair_tx_tvalid;
  logic [NumSides-1:0] pair_tx_tready;
  logic [NumSides-1:0][WordWidth-1:0] pair_tx_tdata;
  logic [NumSides-1:0] pair_tx_tlast;
  logic [NumSides-1:0] peer_rx_tvalid;
  logic [NumSides-1:0] peer_rx_tready;
  logic [NumSides-1:0][WordWidth-1:0] peer_rx_tdata;
  logic [NumSides-1:0] peer_rx_tlast;
  logic [NumSides-1:0] peer_tx_tvalid;
  logic [NumSides-1:0] peer_tx_tready;
  logic [NumSides-1:0][WordWidth-1:0] peer_tx_tdata;
  logic [NumSides-1:0] peer_tx_tlast;
  logic [NumSides-1:0] out_enable;
  logic [NumSides-1:0] out_enable_n;

  // channel model ports, by channel
  logic [NumChan-1:0][NumSides-1:0] cm_tx_tvalid;
  logic [NumChan-1:0][NumSides-1:0] cm_tx_tready;
  logic [NumChan-1:0][NumSides-1:0][WordWidth-1:0] cm_tx_tdata;
  logic [NumChan-1:0][NumSides-1:0] cm_tx_tlast;
  logic [NumChan-1:0][NumSides-1:0] cm_rx_tvalid;
  logic [NumChan-1:0][NumSides-1:0] cm_rx_tready;
  logic [NumChan-1:0][NumSides-1:0][WordWidth-1:0] cm_rx_tdata;
  logic [NumChan-1:0][NumSides-1:0] cm_rx_tlast;

  // plant
  logic [NumOutputs-1:0] plant;
  logic plant_enable;
  logic following;
  logic followed_side;
  logic acted;
  logic acted_trip;
  logic [31:0] acted_cycle;
  logic [NumOutputs-1:0] acted_image;
  logic hold_expired;

  // Clocks: a free-running reference, side A at the same period and side B 100 ppm slower. The
  // edges of B are kept on an exact schedule and rounded to the picosecond each, so its mean
  // period is right. A stopped hub clock holds its level.
  initial begin
    realtime next_edge;
    clk_ref = 1'b0;
    next_edge = 0;
    forever begin
      next_edge += ClockPeriodPs / 2;
      #(next_edge - $realtime);
      clk_ref = ~clk_ref;
    end
  end

  always @(posedge clk_ref) begin
    ref_clock <= ref_clock + 1;
    ery_tb_pkg::clk_count <= ref_clock + 1;
  end

  for (genvar s = 0; s < NumSides; s++) begin : g_clock
    localparam real HalfPeriod = ClockPeriodPs / 2 * (s == SideB ? 1.0 + DriftPpm * 1.0e-6 : 1.0);

    initial begin
      realtime next_edge;
      clk[s] = 1'b0;
      next_edge = ClockPeriodPs / 8 * (s + 1);
      forever begin
        next_edge += HalfPeriod;
        #(next_edge - $realtime);
        if (hub_clock_run[s]) clk[s] = ~clk[s];
      end
    end
  end

  // hubs
  for (genvar s = 0; s < NumSides; s++) begin : g_hub
    logic psel;
    logic penable;
    logic pwrite;
    logic [15:0] paddr;
    logic [WordWidth-1:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
    logic [WordWidth-1:0] prdata;
    logic pready;
    logic pslverr;
    logic irq;
    logic tdo;
    logic tdo_oe;
    logic trng_ready;

    ery_top u_dut (
      .clk_i           (clk[s]),
      .rst_ni          (rst_n[s]),
      .ch_rx_tvalid_i  (ch_rx_tvalid[s]),
      .ch_rx_tready_o  (ch_rx_tready[s]),
      .ch_rx_tdata_i   (ch_rx_tdata[s]),
      .ch_rx_tlast_i   (ch_rx_tlast[s]),
      .ch_tx_tvalid_o  (ch_tx_tvalid[s]),
      .ch_tx_tready_i  (ch_tx_tready[s]),
      .ch_tx_tdata_o   (ch_tx_tdata[s]),
      .ch_tx_tlast_o   (ch_tx_tlast[s]),
      .om_tx_tvalid_o  (om_tx_tvalid[s]),
      .om_tx_tready_i  (om_tx_tready[s]),
      .om_tx_tdata_o   (om_tx_tdata[s]),
      .om_tx_tlast_o   (om_tx_tlast[s]),
      .om_rx_tvalid_i  (om_rx_tvalid[s]),
      .om_rx_tready_o  (om_rx_tready[s]),
      .om_rx_tdata_i   (om_rx_tdata[s]),
      .om_rx_tlast_i   (om_rx_tlast[s]),
      .peer_rx_tvalid_i(peer_rx_tvalid[s]),
      .peer_rx_tready_o(peer_rx_tready[s]),
      .peer_rx_tdata_i (peer_rx_tdata[s]),
      .peer_rx_tlast_i (peer_rx_tlast[s]),
      .peer_tx_tvalid_o(peer_tx_tvalid[s]),
      .peer_tx_tready_i(peer_tx_tready[s]),
      .peer_tx_tdata_o (peer_tx_tdata[s]),
      .peer_tx_tlast_o (peer_tx_tlast[s]),
      .pair_side_i     (side_strap[s]),
      .pair_rx_tvalid_i(pair_rx_tvalid[s]),
      .pair_rx_tready_o(pair_rx_tready[s]),
      .pair_rx_tdata_i (pair_rx_tdata[s]),
      .pair_rx_tlast_i (pair_rx_tlast[s]),
      .pair_tx_tvalid_o(pair_tx_tvalid[s]),
      .pair_tx_tready_i(pair_tx_tready[s]),
      .pair_tx_tdata_o (pair_tx_tdata[s]),
      .pair_tx_tlast_o (pair_tx_tlast[s]),
      .out_enable_o    (out_enable[s]),
      .out_enable_n_o  (out_enable_n[s]),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .tck_i           (1'b0),
      .tms_i           (1'b1),
      .tdi_i           (1'b0),
      .trst_ni         (1'b0),
      .tdo_o           (tdo),
      .tdo_oe_o        (tdo_oe),
      .trng_data_i     (32'h1357_9BDF),
      .trng_valid_i    (1'b1),
      .trng_ready_o    (trng_ready),
      .trng_health_ok_i(1'b1),
      .otp_key_i       (80'h0123_4567_89AB_CDEF_F00D),
      .otp_key_valid_i (1'b1)
    );

    ery_tb_apb_bfm u_apb (
      .clk_i    (clk[s]),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
    );
  end

  // pair link, one model per direction
  ery_pb_link #(
    .From(SideA)
  ) u_link_ab (
    .clk_tx_i   (clk[SideA]),
    .tx_tvalid_i(pair_tx_tvalid[SideA]),
    .tx_tready_o(pair_tx_tready[SideA]),
    .tx_tdata_i (pair_tx_tdata[SideA]),
    .tx_tlast_i (pair_tx_tlast[SideA]),
    .clk_rx_i   (clk[SideB]),
    .rx_tvalid_o(pair_rx_tvalid[SideB]),
    .rx_tready_i(pair_rx_tready[SideB]),
    .rx_tdata_o (pair_rx_tdata[SideB]),
    .rx_tlast_o (pair_rx_tlast[SideB])
  );

  ery_pb_link #(
    .From(SideB)
  ) u_link_ba (
    .clk_tx_i   (clk[SideB]),
    .tx_tvalid_i(pair_tx_tvalid[SideB]),
    .tx_tready_o(pair_tx_tready[SideB]),
    .tx_tdata_i (pair_tx_tdata[SideB]),
    .tx_tlast_i (pair_tx_tlast[SideB]),
    .clk_rx_i   (clk[SideA]),
    .rx_tvalid_o(pair_rx_tvalid[SideA]),
    .rx_tready_i(pair_rx_tready[SideA]),
    .rx_tdata_o (pair_rx_tdata[SideA]),
    .rx_tlast_o (pair_rx_tlast[SideA])
  );

  // Remote solver on the safety peer link. Its switch merges the telegrams of both hubs into one
  // stream, since only the primary sends, and gives each hub a copy of the remote's telegrams.
  ery_pb_peer u_peer (
    .clk_ref_i  (clk_ref),
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .tx_tvalid_i(peer_tx_tvalid),
    .tx_tready_o(peer_tx_tready),
    .tx_tdata_i (peer_tx_tdata),
    .tx_tlast_i (peer_tx_tlast),
    .rx_tvalid_o(peer_rx_tvalid),
    .rx_tready_i(peer_rx_tready),
    .rx_tdata_o (peer_rx_tdata),
    .rx_tlast_o (peer_rx_tlast)
  );

  // channel processors, each wired to both hubs
  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    for (genvar s = 0; s < NumSides; s++) begin : g_wire
      assign ch_rx_tvalid[s][c] = cm_tx_tvalid[c][s];
      assign ch_rx_tdata[s][c] = cm_tx_tdata[c][s];
      assign ch_rx_tlast[s][c] = cm_tx_tlast[c][s];
      assign cm_tx_tready[c][s] = ch_rx_tready[s][c];
      assign cm_rx_tvalid[c][s] = ch_tx_tvalid[s][c];
      assign cm_rx_tdata[c][s] = ch_tx_tdata[s][c];
      assign cm_rx_tlast[c][s] = ch_tx_tlast[s][c];
      assign ch_tx_tready[s][c] = cm_rx_tready[c][s];
    end

    ery_pb_chan #(
      .Chan(c)
    ) u_chan (
      .clk_ref_i  (clk_ref),
      .clk_i      (clk),
      .tx_tvalid_o(cm_tx_tvalid[c]),
      .tx_tready_i(cm_tx_tready[c]),
      .tx_tdata_o (cm_tx_tdata[c]),
      .tx_tlast_o (cm_tx_tlast[c]),
      .rx_tvalid_i(cm_rx_tvalid[c]),
      .rx_tready_o(cm_rx_tready[c]),
      .rx_tdata_i (cm_rx_tdata[c]),
      .rx_tlast_i (cm_rx_tlast[c])
    );
  end

  ery_pb_om u_om (
    .clk_ref_i      (clk_ref),
    .clk_i          (clk),
    .tx_tvalid_i    (om_tx_tvalid),
    .tx_tready_o    (om_tx_tready),
    .tx_tdata_i     (om_tx_tdata),
    .tx_tlast_i     (om_tx_tlast),
    .rx_tvalid_o    (om_rx_tvalid),
    .rx_tready_i    (om_rx_tready),
    .rx_tdata_o     (om_rx_tdata),
    .rx_tlast_o     (om_rx_tlast),
    .enable_i       (out_enable),
    .enable_n_i     (out_enable_n),
    .plant_o        (plant),
    .plant_enable_o (plant_enable),
    .following_o    (following),
    .followed_side_o(followed_side),
    .acted_o        (acted),
    .acted_trip_o   (acted_trip),
    .acted_cycle_o  (acted_cycle),
    .acted_image_o  (acted_image),
    .hold_expired_o (hold_expired)
  );

  logic [NumSides-1:0] sync_tvalid;
  logic [NumSides-1:0] sync_tready;
  logic [NumSides-1:0][WordWidth-1:0] sync_tdata;
  logic [NumSides-1:0] sync_tlast;

  for (genvar s = 0; s < NumSides; s++) begin : g_sync
    assign sync_tvalid[s] = ch_tx_tvalid[s][0];
    assign sync_tready[s] = ch_tx_tready[s][0];
    assign sync_tdata[s] = ch_tx_tdata[s][0];
    assign sync_tlast[s] = ch_tx_tlast[s][0];
  end

  ery_pb_model u_model (
    .clk_ref_i      (clk_ref),
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .sync_tvalid_i  (sync_tvalid),
    .sync_tready_i  (sync_tready),
    .sync_tdata_i   (sync_tdata),
    .sync_tlast_i   (sync_tlast),
    .om_tvalid_i    (om_tx_tvalid),
    .om_tready_i    (om_tx_tready),
    .om_tdata_i     (om_tx_tdata),
    .om_tlast_i     (om_tx_tlast),
    .pair_tvalid_i  (pair_tx_tvalid),
    .pair_tready_i  (pair_tx_tready),
    .pair_tdata_i   (pair_tx_tdata),
    .pair_tlast_i   (pair_tx_tlast),
    .plant_i        (plant),
    .plant_enable_i (plant_enable),
    .following_i    (following),
    .followed_side_i(followed_side),
    .acted_i        (acted),
    .acted_trip_i   (acted_trip),
    .acted_cycle_i  (acted_cycle),
    .acted_image_i  (acted_image),
    .hold_expired_i (hold_expired)
  );

  // pair ports at their reset values from the third clock of a reset
  for (genvar s = 0; s < NumSides; s++) begin : g_reset_check
    int unsigned reset_clocks = 0;

    always @(posedge clk[s]) begin
      reset_clocks = rst_n[s] ? 0 : reset_clocks + 1;
      if (reset_clocks > 2 && (pair_tx_tvalid[s] !== 1'b0 || pair_rx_tready[s] !== 1'b0)) begin
        pb_fail($sformatf("side %s: pair port not at its reset value during reset", side_name(s)));
      end
    end
  end

  `include "ery_pb_tests.svh"
  `include "ery_pb_tests_peer.svh"
  `include "ery_pb_tests_loss.svh"
  `include "ery_pb_tests_ops.svh"

endmodule
