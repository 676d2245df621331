module ery_pb_link
  import ery_pkg::*;
  import ery_pb_pkg::*;
#(
  parameter int unsigned From = SideA
) (
  // sending hub
  input  logic                 clk_tx_i,
  input  logic                 tx_tvalid_i,
  output logic                 tx_tready_o,
  input  logic [WordWidth-1:0] tx_tdata_i,
  input  logic                 tx_tlast_i,

  // receiving hub
  input  logic                 clk_rx_i,
  output logic                 rx_tvalid_o,
  input  logic                 rx_tready_i,
  output logic [WordWidth-1:0] rx_tdata_o,
  output logic                 rx_tlast_o
);

  timeunit 1ps;
  timeprecision 1ps;

  typedef struct {
    logic [31:0] data;
    bit          last;
    realtime     due;
  } beat_t;

  beat_t transit[$];
  logic [31:0] telegram[$];
  realtime last_due = 0;
  realtime telegram_delay = 0;
  int unsigned beat_index = 0;
  bit dropping = 1'b0;
  bit corrupting = 1'b0;
  int unsigned corrupt_beat = 0;
  logic [31:0] corrupt_mask = '0;
  bit presenting = 1'b0;

  // next telegrams of one type to drop, armed by drop_next
  logic [7:0] drop_type = '0;
  int unsigned drop_left = 0;
  int unsigned dropped_by_type = 0;

  // next telegrams of one type to hold back, armed by hold_next; the telegrams behind them wait
  logic [7:0] hold_type = '0;
  int unsigned hold_left = 0;
  longint unsigned hold_clocks = 0;
  int unsigned held = 0;

  int unsigned sent = 0;
  int unsigned lost = 0;
  int unsigned corrupted = 0;
  int unsigned repeated = 0;

  initial begin
    tx_tready_o = 1'b1;
    rx_tvalid_o = 1'b0;
    rx_tdata_o = '0;
    rx_tlast_o = 1'b0;
  end

  function automatic void drop_next(logic [7:0] kind, int unsigned count);
    drop_type = kind;
    drop_left = count;
  endfunction

  function automatic void hold_next(logic [7:0] kind, int unsigned count, longint unsigned clocks);
    hold_type = kind;
    hold_left = count;
    hold_clocks = clocks;
  endfunction

  function automatic void push_beat(logic [31:0] data, bit last, realtime due);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    beat.due = (due > last_due) ? due : last_due;
    last_due = beat.due;
    transit.push_back(beat);
  endfunction

  // taken from the sender, one telegram at a time
  always @(posedge clk_tx_i) begin
    if (tx_tvalid_i && tx_tready_o) begin
      if (beat_index == 0) begin
        dropping = link_cut[From] || $urandom_range(99, 0) < link_loss_pct[From];
        if (drop_left != 0 && tx_tdata_i[31:24] == drop_type) begin
          if (!dropping) dropped_by_type++;
          dropping = 1'b1;
          drop_left--;
        end
        corrupting = !dropping && $urandom_range(99, 0) < link_corrupt_pct[From];
        corrupt_beat = $urandom_range(PairTripWords - 1, 0);
        corrupt_mask = 32'h1 << $urandom_range(31, 0);
        telegram_delay = (link_latency + $urandom_range(link_jitter[From], 0)) * ClockPeriodPs;
        if (!dropping && hold_left != 0 && tx_tdata_i[31:24] == hold_type) begin
          telegram_delay += hold_clocks * ClockPeriodPs;
          hold_left--;
          held++;
        end
        telegram.delete();
        if (dropping) lost++;
        if (corrupting) corrupted++;
      end
      telegram.push_back(tx_tdata_i ^ ((corrupting && beat_index == corrupt_beat) ? corrupt_mask : 0));
      if (!dropping) push_beat(telegram[beat_index], tx_tlast_i, $realtime + telegram_delay);
      beat_index++;
      if (tx_tlast_i) begin
        beat_index = 0;
        if (!dropping) sent++;

        // a repeated copy follows the original at once
        if (!dropping && $urandom_range(99, 0) < link_repeat_pct[From]) begin
          repeated++;
          foreach (telegram[i]) push_beat(telegram[i], i == telegram.size() - 1, last_due);
        end
      end
    end
  end

  // handed to the receiver once due
  always @(posedge clk_rx_i) begin
    if (presenting && rx_tready_i) begin
      void'(transit.pop_front());
      presenting = 1'b0;
    end
    if (!presenting && transit.size() != 0 && transit[0].due <= $realtime) begin
      presenting = 1'b1;
      rx_tdata_o <= transit[0].data;
      rx_tlast_o <= transit[0].last;
    end
    rx_tvalid_o <= presenting;
  end

endmodule
