module ery_tb_port_bfm
  import ery_pkg::*;
(
  input  logic                 clk_i,

  // test access port, idle until the port is built
  output logic                 tck_o,
  output logic                 tms_o,
  output logic                 tdi_o,
  output logic                 trst_no,
  input  logic                 tdo_i,
  input  logic                 tdo_oe_i,

  // entropy source
  output logic [WordWidth-1:0] trng_data_o,
  output logic                 trng_valid_o,
  input  logic                 trng_ready_i,
  output logic                 trng_health_ok_o,

  // key store
  output logic [79:0]          otp_key_o,
  output logic                 otp_key_valid_o
);

  bit jtag_running;
  int unsigned trng_words_taken;

  initial begin
    tck_o = 1'b0;
    tms_o = 1'b1;
    tdi_o = 1'b0;
    trst_no = 1'b0;
    trng_data_o = 32'h1357_9BDF;
    trng_valid_o = 1'b1;
    trng_health_ok_o = 1'b1;
    otp_key_o = 80'h0123_4567_89AB_CDEF_F00D;
    otp_key_valid_o = 1'b1;
  end

  // tap reset then release
  task automatic jtag_reset();
    trst_no = 1'b0;
    repeat (4) @(posedge clk_i);
    trst_no = 1'b1;
    tms_o = 1'b1;
    repeat (5) begin
      #62.5ns tck_o = 1'b1;
      #62.5ns tck_o = 1'b0;
    end
  endtask

  // tck runs at 8 MHz when a test starts it
  always begin
    if (jtag_running) begin
      #62.5ns tck_o = ~tck_o;
    end else begin
      #1us;
    end
  end

  // fresh entropy on every word taken
  always @(posedge clk_i) begin
    if (trng_ready_i && trng_valid_o) begin
      trng_data_o <= trng_data_o * 32'h0019_660D + 32'h3C6E_F35F;
      trng_words_taken++;
    end
  end

endmodule
