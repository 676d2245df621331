module ery_tb_port_bfm
  import ery_pkg::*;
  import ery_tb_pkg::*;
(
  input  logic                 clk_i,

  // test access port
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

  localparam realtime ClockPeriod = 15.625ns;

  // half period of TCK; the small offset keeps its edges off the clk_i edges
  realtime tck_half = 62.5ns + 0.37ns;
  int unsigned clocks_per_tck = 8;
  int unsigned oe_errors;
  longint unsigned tck_edges;

  // entropy source state
  int unsigned trng_valid_pct = 100;
  logic [WordWidth-1:0] trng_seed_word = 32'h1357_9BDF;
  logic [WordWidth-1:0] replay[$];
  int unsigned trng_words_taken;

  // IV the hub must draw from the words it took
  logic [WordWidth-1:0] draw_words[3];
  int unsigned draw_count;
  logic [79:0] exp_iv;
  logic [WordWidth-1:0] exp_iv_words[3];
  bit exp_iv_known;
  int unsigned exp_ivs_drawn;
  int unsigned exp_repeats;
  int unsigned exp_unhealthy;
  int unsigned seen_epoch;

  // the power-up test starts with TRST high and TCK stopped, and the start-up leaves both alone
  function automatic bit tap_untouched_at_start();
    return $test$plusargs("test=port_power_up");
  endfunction

  initial begin
    tck_o = 1'b0;
    tms_o = 1'b1;
    tdi_o = 1'b0;
    trst_no = 1'b1;
    trng_data_o = trng_seed_word;
    trng_valid_o = 1'b1;
    trng_health_ok_o = 1'b1;
    otp_key_o = 80'h0123_4567_89AB_CDEF_F00D;
    otp_key_valid_o = 1'b1;
    // The TAP flops reset on a falling edge of their synchronized reset, which follows TRST
    // only once two TCK edges have released it. Two TCK pulses with TRST high come first, so
    // that the TRST assertion reaches every TCK flop whatever its random start value.
    if (!tap_untouched_at_start()) begin
      repeat (2) begin
        #100ps tck_o = 1'b1;
        #100ps tck_o = 1'b0;
      end
      #100ps trst_no = 1'b0;
    end
  end

  task automatic set_tck_ratio(int unsigned ratio);
    clocks_per_tck = ratio;
    tck_half = ratio * ClockPeriod / 2 + 0.37ns;
  endtask

  // one TCK period: drive after the falling edge, sample TDO before the rising edge
  /* verilator lint_off ZERODLY */
  task automatic tck_cycle(input logic tms, input logic tdi, output logic tdo, output logic oe);
    tms_o = tms;
    tdi_o = tdi;
    #(tck_half);
    tdo = tdo_i;
    oe = tdo_oe_i;
    tck_o = 1'b1;
    tck_edges++;
    #(tck_half);
    tck_o = 1'b0;
  endtask
  /* verilator lint_on ZERODLY */

  task automatic tck_move(logic tms, logic expect_oe = 1'b0);
    logic tdo;
    logic oe;
    tck_cycle(tms, 1'b0, tdo, oe);
    if (oe !== expect_oe) begin
      oe_errors++;
      tb_fail($sformatf("port: tdo_oe_o is %0b outside a shift state", oe));
    end
  endtask

  // tap reset then release, left in Test-Logic-Reset
  // a falling edge of TRST, so that the TCK domain resets while TCK stands still
  task automatic jtag_reset();
    if (tap_untouched_at_start()) return;
    trst_no = 1'b1;
    #1ns;
    trst_no = 1'b0;
    repeat (4) @(posedge clk_i);
    trst_no = 1'b1;
    repeat (5) tck_move(1'b1);
  endtask

  task automatic trst_pulse(int unsigned clocks);
    trst_no = 1'b0;
    repeat (clocks) @(posedge clk_i);
    #1ns;
    trst_no = 1'b1;
  endtask

  task automatic trst_assert();
    trst_no = 1'b0;
  endtask

  task automatic trst_release();
    #1ns;
    trst_no = 1'b1;
  endtask

  // five TMS ones reach Test-Logic-Reset from any state, then Run-Test/Idle
  task automatic tap_logic_reset();
    repeat (5) tck_move(1'b1);
    tck_move(1'b0);
  endtask

  task automatic tap_idle(int unsigned count);
    repeat (count) tck_move(1'b0);
  endtask

  // shift from the current shift state; the last bit leaves it when exit is set
  task automatic shift_bits(input int unsigned count, input logic [127:0] data_in,
                            output logic [127:0] data_out, input bit exit);
    logic oe;
    data_out = '0;
    for (int i = 0; i < count; i++) begin
      tck_cycle(exit && i == count - 1, data_in[i], data_out[i], oe);
      if (oe !== 1'b1) begin
        oe_errors++;
        tb_fail($sformatf("port: tdo_oe_o low in a shift state, bit %0d", i));
      end
    end
  endtask

  // from Run-Test/Idle through Shift-IR and back
  task automatic shift_ir(input logic [TapIrWidth-1:0] instr,
                          output logic [TapIrWidth-1:0] captured);
    logic [127:0] data_out;
    tck_move(1'b1);
    tck_move(1'b1);
    tck_move(1'b0);
    tck_move(1'b0);
    shift_bits(TapIrWidth, 128'(instr), data_out, 1'b1);
    captured = data_out[TapIrWidth-1:0];
    tck_move(1'b1);
    tck_move(1'b0);
  endtask

  // from Run-Test/Idle through Shift-DR and back
  task automatic shift_dr(input int unsigned count, input logic [127:0] data_in,
                          output logic [127:0] data_out);
    tck_move(1'b1);
    tck_move(1'b0);
    tck_move(1'b0);
    shift_bits(count, data_in, data_out, 1'b1);
    tck_move(1'b1);
    tck_move(1'b0);
  endtask

  // enter Shift-DR and stay there after count bits
  task automatic shift_dr_begin(input int unsigned count, input logic [127:0] data_in,
                                output logic [127:0] data_out);
    tck_move(1'b1);
    tck_move(1'b0);
    tck_move(1'b0);
    shift_bits(count, data_in, data_out, 1'b0);
  endtask

  // leave Shift-DR with the last of count bits, through Update-DR to Run-Test/Idle
  task automatic shift_dr_end(input int unsigned count, input logic [127:0] data_in,
                              output logic [127:0] data_out);
    shift_bits(count, data_in, data_out, 1'b1);
    tck_move(1'b1);
    tck_move(1'b0);
  endtask

  // reset values while either domain is in reset
  int unsigned trst_clocks;
  int unsigned hub_reset_clocks;
  int unsigned reset_errors;

  always @(posedge clk_i) begin
    trst_clocks = trst_no ? 0 : trst_clocks + 1;
    hub_reset_clocks = hub_in_reset ? hub_reset_clocks + 1 : 0;
    if (trst_clocks > 1 && (tdo_oe_i !== 1'b0 || tdo_i !== 1'b0)) begin
      reset_errors++;
      tb_fail("port: TDO or its enable not at the reset value while TRST is asserted");
    end
    if (hub_reset_clocks > 2 && trng_ready_i !== 1'b0) begin
      reset_errors++;
      tb_fail("port: trng_ready_o high during the system reset");
    end
  end

  // entropy source

  task automatic set_health(bit healthy);
    @(negedge clk_i);
    trng_health_ok_o = healthy;
  endtask

  // the next draw gets the three words of the latest IV again
  task automatic repeat_last_iv();
    if (!exp_iv_known) begin
      tb_fail("port: no IV to repeat");
      return;
    end
    do @(negedge clk_i); while (trng_ready_i);
    replay.delete();
    for (int i = 1; i < 3; i++) replay.push_back(exp_iv_words[i]);
    trng_data_o = exp_iv_words[0];
  endtask

  function automatic logic [WordWidth-1:0] next_word();
    trng_seed_word = trng_seed_word * 32'h0019_660D + 32'h3C6E_F35F;
    return trng_seed_word ^ (trng_seed_word >> 13);
  endfunction

  // A falling TRST edge restarts the draw, and the words taken while TRST stays low count,
  // because the clk side may draw the new IV before the TCK domain leaves reset.
  logic trst_before = 1'b1;

  // every word taken, the hub's draw rules applied to it
  always @(posedge clk_i) begin
    if (hub_in_reset || seen_epoch != reset_epoch || (trst_before && !trst_no)) begin
      draw_count = 0;
      seen_epoch = reset_epoch;
    end
    trst_before = trst_no;
    if (trng_ready_i && trng_valid_o) begin
      trng_words_taken++;
      if (!trng_health_ok_o) begin
        exp_unhealthy++;
        draw_count = 0;
      end else begin
        draw_words[draw_count] = trng_data_o;
        draw_count++;
        if (draw_count == 3) begin
          if (exp_iv_known && {draw_words[2][15:0], draw_words[1], draw_words[0]} == exp_iv) begin
            exp_repeats++;
          end else begin
            exp_iv = {draw_words[2][15:0], draw_words[1], draw_words[0]};
            foreach (exp_iv_words[i]) exp_iv_words[i] = draw_words[i];
            exp_iv_known = 1'b1;
            exp_ivs_drawn++;
          end
          draw_count = 0;
        end
      end
      trng_data_o <= (replay.size() != 0) ? replay.pop_front() : next_word();
    end
    trng_valid_o <= (trng_valid_pct >= 100) || ($urandom_range(99, 0) < trng_valid_pct);
  end

endmodule
