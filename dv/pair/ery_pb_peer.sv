module ery_pb_peer
  import ery_pkg::*;
  import ery_pb_pkg::*;
  import ery_tb_peer_pkg::*;
(
  input  logic                                clk_ref_i,
  input  logic [NumSides-1:0]                 clk_i,
  input  logic [NumSides-1:0]                 rst_ni,

  // peer telegrams of both hubs, into the switch
  input  logic [NumSides-1:0]                 tx_tvalid_i,
  output logic [NumSides-1:0]                 tx_tready_o,
  input  logic [NumSides-1:0][WordWidth-1:0]  tx_tdata_i,
  input  logic [NumSides-1:0]                 tx_tlast_i,

  // the remote solver's telegrams, one copy to each hub
  output logic [NumSides-1:0]                 rx_tvalid_o,
  input  logic [NumSides-1:0]                 rx_tready_i,
  output logic [NumSides-1:0][WordWidth-1:0]  rx_tdata_o,
  output logic [NumSides-1:0]                 rx_tlast_o
);

  timeunit 1ps;
  timeprecision 1ps;

  localparam int unsigned MaxWords = 8;
  localparam int unsigned DeliveryDepth = 64;

  typedef struct packed {
    logic [MaxWords-1:0][31:0] words;
    logic [7:0]                length;
    logic                      side;
    logic [63:0]               first_beat;
    logic [63:0]               due;
  } arrival_t;

  typedef struct {
    logic [31:0] data;
    bit          last;
    logic [31:0] seq;
    realtime     due;
  } beat_t;

  // settings, written by the tests before start()
  logic [31:0] send_id = '0;
  logic [31:0] expect_id = '0;
  int unsigned period = 41_003;
  int unsigned latency = 640;
  int unsigned wdog_us = 20_000;
  int unsigned startup_count = 3;
  logic [31:0] word[PeerCrossWords] = '{default: '1};
  bit cross_check = 1'b0;
  logic [31:0] cross_expected[PeerCrossWords] = '{default: '1};
  int unsigned min_gap = 32_000;

  // the remote's link, as its own receiver keeps it
  peer_state_e state = PEER_STARTUP;
  bit relearn = 1'b1;
  bit echo_restarted = 1'b0;
  bit have_valid = 1'b0;
  int unsigned consecutive = 0;
  logic [31:0] last_seq = '0;
  logic [7:0] last_epoch = '0;
  logic [31:0] echo = '0;
  longint unsigned wd_restart = 0;
  logic [31:0] mark = '0;
  bit mark_valid = 1'b0;
  bit mark_next = 1'b0;

  // the remote's transmitter
  bit sending = 1'b0;
  longint unsigned next_build = 0;
  logic [31:0] seq_next = '0;

  // what each hub took from the remote, for the echo check
  logic [31:0] delivered_seq[NumSides][DeliveryDepth];
  longint unsigned delivered_clock[NumSides][DeliveryDepth];
  int unsigned delivered_count[NumSides] = '{default: 0};
  logic [31:0] hub_echo = '0;
  bit hub_ok_seen = 1'b0;

  arrival_t arrivals[$];
  beat_t outgoing[NumSides][$];
  longint unsigned last_arrival = 0;

  // results
  int unsigned telegrams[NumSides] = '{default: 0};
  int unsigned built = 0;
  int unsigned valid = 0;
  int unsigned relearns = 0;
  int unsigned epoch_drops = 0;
  int unsigned invalid[8] = '{default: 0};
  int unsigned expiries = 0;
  int unsigned left_ok = 0;
  int unsigned check_errors = 0;
  int unsigned cross_checked = 0;
  bit ever_ok = 1'b0;

  initial begin
    tx_tready_o = '1;
    rx_tvalid_o = '0;
    rx_tdata_o = '0;
    rx_tlast_o = '0;
  end

  function automatic void remote_error(string text);
    check_errors++;
    pb_fail({"remote solver: ", text});
  endfunction

  function automatic void restart_watchdog();
    wd_restart = ref_clock;
    mark_valid = 1'b0;
    mark_next = 1'b1;
  endfunction

  function automatic void start();
    sending = 1'b1;
    next_build = ref_clock + 1 + $urandom_range(period - 1, 0);
    restart_watchdog();
  endfunction

  function automatic void set_state(peer_state_e next, string why);
    if (next == state) return;
    $display("%0d: remote solver link %s -> %s (%s)", ref_clock, state.name(), next.name(), why);
    if (state == PEER_OK) begin
      left_ok++;
      remote_error($sformatf("link left OK: %s", why));
    end
    if (next == PEER_OK) ever_ok = 1'b1;
    if (next == PEER_STARTUP) begin
      consecutive = 0;
      echo_restarted = 1'b0;
      restart_watchdog();
    end
    if (next == PEER_STARTUP || next == PEER_FAILED) relearn = 1'b1;
    state = next;
  endfunction

  function automatic void fail(int unsigned reason, string why);
    invalid[reason]++;
    remote_error($sformatf("invalid telegram, reason %0d: %s", reason, why));
    if (state != PEER_FAILED) set_state(PEER_FAILED, why);
  endfunction

  // newest remote telegram that a hub had taken whole some clocks before the given one
  function automatic bit delivered_before(int unsigned side, longint unsigned clock,
                                          output logic [31:0] seq);
    for (int i = 0; i < DeliveryDepth && i < delivered_count[side]; i++) begin
      int unsigned slot;
      slot = (delivered_count[side] - 1 - i) % DeliveryDepth;
      if (delivered_clock[side][slot] + 16 <= clock) begin
        seq = delivered_seq[side][slot];
        return 1'b1;
      end
    end
    seq = '0;
    return 1'b0;
  endfunction

  // one telegram of a hub, as the switch delivers it
  function automatic void take(arrival_t arrival);
    logic [31:0] header;
    logic [31:0] seq;
    logic [31:0] crc;
    logic [7:0] epoch;
    logic [7:0] distance;
    logic [31:0] newest;
    bit epoch_relearn;
    int unsigned side;

    side = arrival.side;
    header = arrival.words[0];
    seq = arrival.words[1];
    telegrams[side]++;

    if (have_valid && ref_clock - last_arrival < min_gap) begin
      remote_error($sformatf("telegram from side %s %0d clocks after the previous one",
                             side_name(side), ref_clock - last_arrival));
    end
    last_arrival = ref_clock;

    if (arrival.length < PeerTelegramWords) begin
      fail(1, $sformatf("%0d words from side %s", arrival.length, side_name(side)));
      return;
    end
    if (arrival.length > PeerTelegramWords) begin
      fail(2, $sformatf("%0d words from side %s", arrival.length, side_name(side)));
      return;
    end
    crc = telegram_crc(expect_id, arrival.words[0], arrival.words[1], arrival.words[2],
                       arrival.words[3], arrival.words[4]);
    if (crc != arrival.words[5]) begin
      fail(3, $sformatf("CRC %08h from side %s, expected %08h", arrival.words[5],
                        side_name(side), crc));
      return;
    end
    if (header[31:24] != PeerTelegramType) begin
      fail(4, $sformatf("type %02h from side %s", header[31:24], side_name(side)));
      return;
    end

    // sender fields
    epoch = header[23:16];
    if (header[11:10] != 0 || header[7:0] != 0) begin
      remote_error($sformatf("side %s header %08h has bits set that are sent as 0",
                             side_name(side), header));
    end
    if (epoch == 0 || epoch[0] != (side == SideA)) begin
      remote_error($sformatf("side %s sends epoch byte %0d, not one of its own side",
                             side_name(side), epoch));
    end
    if (header[15] && (arrival.words[3] != 0 || arrival.words[4] != 0)) begin
      remote_error($sformatf("side %s tripped but sends cross-trip words %08h %08h",
                             side_name(side), arrival.words[3], arrival.words[4]));
    end
    if (!header[15] && cross_check) begin
      cross_checked++;
      for (int k = 0; k < PeerCrossWords; k++) begin
        if (arrival.words[3+k] != cross_expected[k]) begin
          remote_error($sformatf("side %s cross-trip word %0d is %08h, expected %08h",
                                 side_name(side), k, arrival.words[3+k], cross_expected[k]));
        end
      end
    end
    if (hub_ok_seen && header[9:8] != PEER_OK) begin
      remote_error($sformatf("side %s sends its link state %0d after OK", side_name(side),
                             header[9:8]));
    end
    if (header[9:8] == PEER_OK) hub_ok_seen = 1'b1;

    // echo: a number the remote sent, never behind the previous one nor behind what the
    // sending hub had already taken when it started the telegram
    if (built == 0 ? arrival.words[2] != 0 : !seq_reached(seq_next - 1, arrival.words[2])) begin
      remote_error($sformatf("side %s echoes %0d, the remote sent up to %0d", side_name(side),
                             arrival.words[2], seq_next - 1));
    end
    if (!seq_reached(arrival.words[2], hub_echo)) begin
      remote_error($sformatf("side %s echo went back from %0d to %0d", side_name(side),
                             hub_echo, arrival.words[2]));
    end
    if (hub_ok_seen && delivered_before(side, arrival.first_beat - 2, newest) &&
        !seq_reached(arrival.words[2], newest)) begin
      remote_error($sformatf("side %s echoes %0d after it took telegram %0d", side_name(side),
                             arrival.words[2], newest));
    end

    // epoch, then sequence
    epoch_relearn = 1'b0;
    if (have_valid && !relearn) begin
      distance = epoch - last_epoch;
      if (distance >= 128) begin
        epoch_drops++;
        $display("%0d: remote solver dropped a telegram of epoch byte %0d from side %s",
                 ref_clock, epoch, side_name(side));
        return;
      end
      if (distance != 0) begin
        epoch_relearn = 1'b1;
        relearns++;
        $display("%0d: remote solver relearns at epoch byte %0d, sequence %0d from side %s",
                 ref_clock, epoch, seq, side_name(side));
      end
    end
    if (!relearn && !epoch_relearn && seq != last_seq + 1) begin
      fail(5, $sformatf("sequence %0d from side %s after %0d", seq, side_name(side), last_seq));
      return;
    end

    // valid
    valid++;
    hub_echo = arrival.words[2];
    have_valid = 1'b1;
    last_seq = seq;
    last_epoch = epoch;
    echo = seq;
    if (state == PEER_STARTUP) relearn = 1'b0;
    if (mark_valid && seq_reached(arrival.words[2], mark)) begin
      restart_watchdog();
      echo_restarted = 1'b1;
    end
    if (state != PEER_FAILED) begin
      consecutive++;
      if (state == PEER_STARTUP && consecutive >= startup_count && echo_restarted) begin
        set_state(PEER_OK, "started");
      end
    end
  endfunction

  function automatic void build();
    logic [5:0][31:0] words;
    if (state == PEER_FAILED) set_state(PEER_STARTUP, "automatic restart");
    words[0] = telegram_header(1'b0, MODE_2OO4, state);
    words[1] = seq_next;
    words[2] = echo;
    words[3] = word[0];
    words[4] = word[1];
    words[5] = telegram_crc(send_id, words[0], words[1], words[2], words[3], words[4]);
    if (mark_next) begin
      mark = seq_next;
      mark_valid = 1'b1;
      mark_next = 1'b0;
    end
    for (int s = 0; s < NumSides; s++) begin
      for (int i = 0; i < PeerTelegramWords; i++) begin
        beat_t beat;
        beat.data = words[i];
        beat.last = i == PeerTelegramWords - 1;
        beat.seq = seq_next;
        beat.due = $realtime + latency * ClockPeriodPs;
        outgoing[s].push_back(beat);
      end
    end
    seq_next++;
    built++;
  endfunction

  // the remote's cycle, its watchdog and the switch output
  always @(posedge clk_ref_i) begin
    while (arrivals.size() != 0 && arrivals[0].due <= ref_clock) take(arrivals.pop_front());
    if (sending && ref_clock - wd_restart >= longint'(wdog_us) * ClkPerUs) begin
      expiries++;
      restart_watchdog();
      remote_error("round-trip watchdog expired");
      if (state != PEER_FAILED) set_state(PEER_FAILED, "watchdog");
    end
    if (sending && ref_clock >= next_build) begin
      build();
      next_build += period;
    end
  end

  for (genvar s = 0; s < NumSides; s++) begin : g_side
    logic [MaxWords-1:0][31:0] words;
    int unsigned size = 0;
    longint unsigned first_beat = 0;
    bit presenting = 1'b0;

    // switch input: whole telegrams only, so one cut by a reset never leaves the switch
    always @(posedge clk_i[s]) begin
      if (!rst_ni[s]) begin
        size = 0;
      end else if (tx_tvalid_i[s] && tx_tready_o[s]) begin
        arrival_t arrival;
        if (size == 0) first_beat = ref_clock;
        if (size < MaxWords) words[size] = tx_tdata_i[s];
        size++;
        if (tx_tlast_i[s]) begin
          arrival.words = words;
          arrival.length = 8'(size > 255 ? 255 : size);
          arrival.side = 1'(s);
          arrival.first_beat = first_beat;
          arrival.due = ref_clock + latency;
          arrivals.push_back(arrival);
          size = 0;
        end
      end
    end

    // switch output toward the hub; the port drops what a hub in reset cannot take
    always @(posedge clk_i[s]) begin
      if (!rst_ni[s]) begin
        outgoing[s].delete();
        presenting = 1'b0;
      end else if (presenting && rx_tready_i[s]) begin
        if (outgoing[s][0].last) begin
          delivered_seq[s][delivered_count[s]%DeliveryDepth] = outgoing[s][0].seq;
          delivered_clock[s][delivered_count[s]%DeliveryDepth] = ref_clock;
          delivered_count[s]++;
        end
        void'(outgoing[s].pop_front());
        presenting = 1'b0;
      end
      if (!presenting && rst_ni[s] && outgoing[s].size() != 0 && outgoing[s][0].due <= $realtime) begin
        presenting = 1'b1;
        rx_tdata_o[s] <= outgoing[s][0].data;
        rx_tlast_o[s] <= outgoing[s][0].last;
      end
      rx_tvalid_o[s] <= presenting;
    end
  end

endmodule
