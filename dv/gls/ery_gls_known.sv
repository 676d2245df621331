module ery_gls_known (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] ch_rx_tready_o,
    input logic [3:0] ch_tx_tvalid_o,
    input logic       om_tx_tvalid_o,
    input logic       om_rx_tready_o,
    input logic       out_enable_o,
    input logic       out_enable_n_o,
    input logic       pready_o,
    input logic       irq_o,
    input logic       tdo_oe_o,
    input logic       trng_ready_o
);

  localparam int unsigned SettleClocks = 4;

  int unsigned        clocks_out_of_reset = 0;
  bit                 reported = 1'b0;
  bit                 checked = 1'b0;

  logic        [17:0] controls;
  assign controls = {
    ch_rx_tready_o,
    ch_tx_tvalid_o,
    om_tx_tvalid_o,
    om_rx_tready_o,
    out_enable_o,
    out_enable_n_o,
    pready_o,
    irq_o,
    tdo_oe_o,
    trng_ready_o
  };

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      clocks_out_of_reset <= 0;
    end else if (clocks_out_of_reset < SettleClocks) begin
      clocks_out_of_reset <= clocks_out_of_reset + 1;
    end else begin
      checked <= 1'b1;
      if ($isunknown(controls) && !reported) begin
        reported <= 1'b1;
        $error(
            "control output unknown after reset: ch_rx_tready %b ch_tx_tvalid %b om_tx_tvalid %b om_rx_tready %b out_enable %b out_enable_n %b pready %b irq %b tdo_oe %b trng_ready %b",
            ch_rx_tready_o, ch_tx_tvalid_o, om_tx_tvalid_o, om_rx_tready_o, out_enable_o,
            out_enable_n_o, pready_o, irq_o, tdo_oe_o, trng_ready_o);
      end
    end
  end

  final begin
    if (!checked) $error("reset was never released, so the control outputs were not checked");
  end

endmodule

bind ery_top ery_gls_known u_gls_known (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ch_rx_tready_o(ch_rx_tready_o),
    .ch_tx_tvalid_o(ch_tx_tvalid_o),
    .om_tx_tvalid_o(om_tx_tvalid_o),
    .om_rx_tready_o(om_rx_tready_o),
    .out_enable_o  (out_enable_o),
    .out_enable_n_o(out_enable_n_o),
    .pready_o      (pready_o),
    .irq_o         (irq_o),
    .tdo_oe_o      (tdo_oe_o),
    .trng_ready_o  (trng_ready_o)
);
