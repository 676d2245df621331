module tb_top;

  import ery_pkg::*;
  import ery_tb_pkg::*;
  import ery_tb_peer_pkg::*;

  localparam realtime ClockHalf = 7.8125ns;

  logic clk;
  logic rst_n;

  // a falling edge at time 1 resets every flop, whatever its random start value
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  logic [NumChan-1:0] ch_rx_tvalid;
  logic [NumChan-1:0] ch_rx_tready;
  logic [NumChan-1:0][WordWidth-1:0] ch_rx_tdata;
  logic [NumChan-1:0] ch_rx_tlast;
  logic [NumChan-1:0] ch_tx_tvalid;
  logic [NumChan-1:0] ch_tx_tready;
  logic [NumChan-1:0][WordWidth-1:0] ch_tx_tdata;
  logic [NumChan-1:0] ch_tx_tlast;
  logic om_tx_tvalid;
  logic om_tx_tready;
  logic [WordWidth-1:0] om_tx_tdata;
  logic om_tx_tlast;
  logic om_rx_tvalid;
  logic om_rx_tready;
  logic [WordWidth-1:0] om_rx_tdata;
  logic om_rx_tlast;
  logic peer_rx_tvalid;
  logic peer_rx_tready;
  logic [WordWidth-1:0] peer_rx_tdata;
  logic peer_rx_tlast;
  logic peer_tx_tvalid;
  logic peer_tx_tready;
  logic [WordWidth-1:0] peer_tx_tdata;
  logic peer_tx_tlast;
  logic pair_side;
  logic pair_rx_tvalid;
  logic pair_rx_tready;
  logic [WordWidth-1:0] pair_rx_tdata;
  logic pair_rx_tlast;
  logic pair_tx_tvalid;
  logic pair_tx_tready;
  logic [WordWidth-1:0] pair_tx_tdata;
  logic pair_tx_tlast;
  logic out_enable;
  logic out_enable_n;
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
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_oe;
  logic [WordWidth-1:0] trng_data;
  logic trng_valid;
  logic trng_ready;
  logic trng_health_ok;
  logic [79:0] otp_key;
  logic otp_key_valid;

  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  always @(posedge clk) clk_count <= clk_count + 1;

  ery_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .ch_rx_tvalid_i  (ch_rx_tvalid),
    .ch_rx_tready_o  (ch_rx_tready),
    .ch_rx_tdata_i   (ch_rx_tdata),
    .ch_rx_tlast_i   (ch_rx_tlast),
    .ch_tx_tvalid_o  (ch_tx_tvalid),
    .ch_tx_tready_i  (ch_tx_tready),
    .ch_tx_tdata_o   (ch_tx_tdata),
    .ch_tx_tlast_o   (ch_tx_tlast),
    .om_tx_tvalid_o  (om_tx_tvalid),
    .om_tx_tready_i  (om_tx_tready),
    .om_tx_tdata_o   (om_tx_tdata),
    .om_tx_tlast_o   (om_tx_tlast),
    .om_rx_tvalid_i  (om_rx_tvalid),
    .om_rx_tready_o  (om_rx_tready),
    .om_rx_tdata_i   (om_rx_tdata),
    .om_rx_tlast_i   (om_rx_tlast),
    .peer_rx_tvalid_i(peer_rx_tvalid),
    .peer_rx_tready_o(peer_rx_tready),
    .peer_rx_tdata_i (peer_rx_tdata),
    .peer_rx_tlast_i (peer_rx_tlast),
    .peer_tx_tvalid_o(peer_tx_tvalid),
    .peer_tx_tready_i(peer_tx_tready),
    .peer_tx_tdata_o (peer_tx_tdata),
    .peer_tx_tlast_o (peer_tx_tlast),
    .pair_side_i     (pair_side),
    .pair_rx_tvalid_i(pair_rx_tvalid),
    .pair_rx_tready_o(pair_rx_tready),
    .pair_rx_tdata_i (pair_rx_tdata),
    .pair_rx_tlast_i (pair_rx_tlast),
    .pair_tx_tvalid_o(pair_tx_tvalid),
    .pair_tx_tready_i(pair_tx_tready),
    .pair_tx_tdata_o (pair_tx_tdata),
    .pair_tx_tlast_o (pair_tx_tlast),
    .out_enable_o    (out_enable),
    .out_enable_n_o  (out_enable_n),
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
    .tck_i           (tck),
    .tms_i           (tms),
    .tdi_i           (tdi),
    .trst_ni         (trst_n),
    .tdo_o           (tdo),
    .tdo_oe_o        (tdo_oe),
    .trng_data_i     (trng_data),
    .trng_valid_i    (trng_valid),
    .trng_ready_o    (trng_ready),
    .trng_health_ok_i(trng_health_ok),
    .otp_key_i       (otp_key),
    .otp_key_valid_i (otp_key_valid)
  );

  // channel processors
  for (genvar c = 0; c < NumChan; c++) begin : gen_chan
    ery_tb_chan_bfm #(
      .Chan(c)
    ) u_chan (
      .clk_i      (clk),
      .tx_tvalid_o(ch_rx_tvalid[c]),
      .tx_tready_i(ch_rx_tready[c]),
      .tx_tdata_o (ch_rx_tdata[c]),
      .tx_tlast_o (ch_rx_tlast[c]),
      .rx_tvalid_i(ch_tx_tvalid[c]),
      .rx_tready_o(ch_tx_tready[c]),
      .rx_tdata_i (ch_tx_tdata[c]),
      .rx_tlast_i (ch_tx_tlast[c])
    );
  end

  ery_tb_om_bfm u_om (
    .clk_i      (clk),
    .tx_tvalid_i(om_tx_tvalid),
    .tx_tready_o(om_tx_tready),
    .tx_tdata_i (om_tx_tdata),
    .tx_tlast_i (om_tx_tlast),
    .rx_tvalid_o(om_rx_tvalid),
    .rx_tready_i(om_rx_tready),
    .rx_tdata_o (om_rx_tdata),
    .rx_tlast_o (om_rx_tlast)
  );

  // safety peer and its reference model
  ery_tb_peer_bfm u_peer (
    .clk_i      (clk),
    .tx_tvalid_o(peer_rx_tvalid),
    .tx_tready_i(peer_rx_tready),
    .tx_tdata_o (peer_rx_tdata),
    .tx_tlast_o (peer_rx_tlast),
    .rx_tvalid_i(peer_tx_tvalid),
    .rx_tready_o(peer_tx_tready),
    .rx_tdata_i (peer_tx_tdata),
    .rx_tlast_i (peer_tx_tlast)
  );

  ery_tb_peer_model u_peer_ref (
    .clk_i      (clk),
    .rx_tvalid_i(peer_rx_tvalid),
    .rx_tready_i(peer_rx_tready),
    .rx_tdata_i (peer_rx_tdata),
    .rx_tlast_i (peer_rx_tlast),
    .tx_tvalid_i(peer_tx_tvalid),
    .tx_tready_i(peer_tx_tready),
    .tx_tdata_i (peer_tx_tdata),
    .tx_tlast_i (peer_tx_tlast)
  );

  // a hub without a partner: side A, pair link idle
  assign pair_side      = 1'b0;
  assign pair_rx_tvalid = 1'b0;
  assign pair_rx_tdata  = '0;
  assign pair_rx_tlast  = 1'b0;
  assign pair_tx_tready = 1'b1;

  ery_tb_apb_bfm u_apb (
    .clk_i    (clk),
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

  ery_tb_port_bfm u_port (
    .clk_i           (clk),
    .tck_o           (tck),
    .tms_o           (tms),
    .tdi_o           (tdi),
    .trst_no         (trst_n),
    .tdo_i           (tdo),
    .tdo_oe_i        (tdo_oe),
    .trng_data_o     (trng_data),
    .trng_valid_o    (trng_valid),
    .trng_ready_i    (trng_ready),
    .trng_health_ok_o(trng_health_ok),
    .otp_key_o       (otp_key),
    .otp_key_valid_o (otp_key_valid)
  );

  ery_tb_model u_model (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .ch_rx_tvalid_i(ch_rx_tvalid),
    .ch_rx_tready_i(ch_rx_tready),
    .ch_rx_tdata_i (ch_rx_tdata),
    .ch_rx_tlast_i (ch_rx_tlast),
    .ch_tx_tvalid_i(ch_tx_tvalid),
    .ch_tx_tready_i(ch_tx_tready),
    .ch_tx_tdata_i (ch_tx_tdata),
    .ch_tx_tlast_i (ch_tx_tlast),
    .om_tx_tvalid_i(om_tx_tvalid),
    .om_tx_tready_i(om_tx_tready),
    .om_tx_tdata_i (om_tx_tdata),
    .om_tx_tlast_i (om_tx_tlast),
    .om_rx_tvalid_i(om_rx_tvalid),
    .om_rx_tready_i(om_rx_tready),
    .om_rx_tdata_i (om_rx_tdata),
    .om_rx_tlast_i (om_rx_tlast),
    .out_enable_i  (out_enable),
    .out_enable_n_i(out_enable_n),
    .pair_side_i   (pair_side)
  );

  // tester keystream and the expected event records
  ery_tb_trivium u_triv ();

  ery_tb_records_model u_rec (
    .clk_i         (clk),
    .om_tx_tvalid_i(om_tx_tvalid),
    .om_tx_tready_i(om_tx_tready),
    .om_tx_tdata_i (om_tx_tdata),
    .om_tx_tlast_i (om_tx_tlast)
  );

  // cover points of the test plan
  ery_tb_cover u_cover ();

  // reset values while the domain is in reset
  int unsigned reset_clocks;

  always @(posedge clk) begin
    reset_clocks = rst_n ? 0 : reset_clocks + 1;
    if (hub_in_reset && reset_clocks > 2) begin
      if (ch_rx_tready !== '0 || om_rx_tready !== 1'b0 || pready !== 1'b0 ||
          ch_tx_tvalid !== '0 || om_tx_tvalid !== 1'b0 || out_enable !== 1'b0 ||
          out_enable_n !== 1'b1 || irq !== 1'b0 || pslverr !== 1'b0) begin
        tb_fail("port not at its reset value during reset");
      end
    end
  end

  // error injection into the main macro of the resync chunk buffer; returns the address hit,
  // -1 when no word holds the data and -2 when several do
  function automatic int corrupt_buffer_word(logic [31:0] data, logic [31:0] flips);
    int found = -1;
    for (int a = 0; a < 2 * StateChunkMaxWords; a++) begin
      if (u_dut.u_resync.u_buffer.u_ram.g_ram[0].g_1r1w.u_ram.u_array.g_macros.u_main.g_row[0].g_column[0].u_tile.g_512x32.u_macro.u_model.memory[a] == data) begin
        if (found >= 0) return -2;
        found = a;
      end
    end
    if (found >= 0) begin
      u_dut.u_resync.u_buffer.u_ram.g_ram[0].g_1r1w.u_ram.u_array.g_macros.u_main.g_row[0].g_column[0].u_tile.g_512x32.u_macro.u_model.memory[found] ^= flips;
    end
    return found;
  endfunction

  `include "ery_tb_tests.svh"
  `include "ery_tb_tests_channel.svh"
  `include "ery_tb_tests_records.svh"
  `include "ery_tb_tests_selftest.svh"
  `include "ery_tb_tests_peer.svh"

endmodule
