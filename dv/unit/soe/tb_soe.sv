module tb_soe;
  import ery_pkg::*;

  localparam int unsigned RingDepth = 4096;
  localparam int unsigned FifoDepth = 128;
  localparam int unsigned UsecPerSecond = 1_000_000;
  localparam longint unsigned WatchdogClocks = 2_000_000;

  // window indices
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegStatus = 1;
  localparam int unsigned RegDataLo = 2;
  localparam int unsigned RegDataHi = 3;
  localparam int unsigned RegDropped = 4;
  localparam int unsigned RegOverwritten = 5;
  localparam int unsigned RegEcc = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Reset falls before the first clock edge, so that the RAM requests are known at that edge in
  // a simulator that starts every register unknown.
  initial #1 rst_n = 1'b0;

  // stimulus
  logic [NumEventSources-1:0] event_valid = '0;
  event_req_t [NumEventSources-1:0] event_in = '0;
  logic [19:0] usec = '0;
  logic [31:0] sec = '0;
  logic [31:0] posttrip = 32'd64;
  logic no_voter = 1'b1;
  win_req_t win_req = '0;
  logic mt_req = 1'b0;
  logic mt_access = 1'b0;
  logic mt_we = 1'b0;
  localparam int unsigned MarchAddrWidth = 12;
  logic [MarchAddrWidth-1:0] mt_addr = '0;
  logic [71:0] mt_wdata = '0;

  // results
  win_rsp_t win_rsp;
  logic irq_frozen;
  logic irq_lost;
  logic init_done;
  logic ecc_uncorr;
  logic mt_gnt;
  logic [71:0] mt_rdata;

  ery_soe dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .event_valid_i     (event_valid),
      .event_i           (event_in),
      .usec_i            (usec),
      .sec_i             (sec),
      .posttrip_records_i(posttrip),
      .no_voter_i        (no_voter),
      .win_req_i         (win_req),
      .win_rsp_o         (win_rsp),
      .irq_frozen_o      (irq_frozen),
      .irq_lost_o        (irq_lost),
      .init_done_o       (init_done),
      .ecc_uncorr_o      (ecc_uncorr),
      .mt_req_i          (mt_req),
      .mt_gnt_o          (mt_gnt),
      .mt_access_i       (mt_access),
      .mt_we_i           (mt_we),
      .mt_addr_i         (mt_addr),
      .mt_wdata_i        (mt_wdata),
      .mt_rdata_o        (mt_rdata)
  );

  `include "tb_checks.svh"

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  // ---------------------------------------------------------------------------------------------
  // reference model of the ring, fed in arrival order

  typedef logic [63:0] record_t;

  record_t ring_m[$];
  int unsigned ring_wr_m = 0;
  bit marker_valid_m = 1'b0;
  logic [31:0] marker_sec_m = '0;
  bit frozen_m = 1'b0;
  bit voted_m = 1'b0;
  bit armed_m = 1'b0;
  longint unsigned post_m = 0;
  longint unsigned dropped_m = 0;
  longint unsigned overwritten_m = 0;
  int unsigned ecc_corr_m = 0;
  int unsigned ecc_uncorr_m = 0;
  int unsigned freezes_m = 0;
  logic [31:0] hi_m = '0;

  // fifo occupancy, kept only while the ring is held by the march port
  bit fifo_mode = 1'b0;
  int unsigned fifo_occ_m = 0;

  function automatic record_t make_record(logic [5:0] etype, logic [5:0] aux, logic [19:0] us,
                                          logic [31:0] data);
    return {etype, aux, us, data};
  endfunction

  function automatic void write_record(record_t r);
    if (ring_m.size() == RingDepth) begin
      void'(ring_m.pop_front());
      overwritten_m++;
    end
    ring_m.push_back(r);
    ring_wr_m = (ring_wr_m + 1) % RingDepth;
    if (armed_m) begin
      post_m++;
      if (post_m >= longint'(posttrip)) begin
        frozen_m = 1'b1;
        armed_m  = 1'b0;
        freezes_m++;
      end
    end else if (r[63:58] == EV_TRIP) begin
      post_m = 0;
      if (posttrip == 0) begin
        frozen_m = 1'b1;
        freezes_m++;
      end else begin
        armed_m = 1'b1;
      end
    end
  endfunction

  // one accepted event: second marker first when its second has none yet
  function automatic void record_event(event_req_t e, logic [19:0] us, logic [31:0] s);
    if (frozen_m) begin
      dropped_m++;
      return;
    end
    if (!marker_valid_m || s != marker_sec_m) begin
      write_record(make_record(EV_SECOND, 6'd0, us, s));
      marker_valid_m = 1'b1;
      marker_sec_m   = s;
      if (frozen_m) begin
        dropped_m++;
        return;
      end
    end
    write_record(make_record(e.etype, e.aux, us, e.data));
  endfunction

  // a trip that holds only causes latched by reset is not recorded
  function automatic bit reset_trip(event_req_t e);
    logic [NumTripCauses-1:0] causes;
    causes = e.data[NumTripCauses-1:0];
    causes[TC_RESET] = 1'b0;
    if (!voted_m) causes[TC_NO_VOTER] = 1'b0;
    return e.etype == EV_TRIP && causes == '0;
  endfunction

  // every event of one clock, sources in table order
  function automatic void offer_clock(logic [NumEventSources-1:0] valid,
                                      event_req_t [NumEventSources-1:0] events, logic [19:0] us,
                                      logic [31:0] s);
    int unsigned free;
    bit need_marker;
    for (int i = 0; i < NumEventSources; i++) begin
      if (valid[i] && reset_trip(events[i])) valid[i] = 1'b0;
    end
    if (valid == '0) return;
    if (!fifo_mode) begin
      for (int i = 0; i < NumEventSources; i++) begin
        if (valid[i]) record_event(events[i], us, s);
      end
      return;
    end
    free = FifoDepth - fifo_occ_m;
    need_marker = !marker_valid_m || s != marker_sec_m;
    if (need_marker && free < 2) free = 0;
    else if (need_marker) begin
      free--;
      fifo_occ_m++;
    end
    for (int i = 0; i < NumEventSources; i++) begin
      if (!valid[i]) continue;
      if (free > 0) begin
        free--;
        fifo_occ_m++;
        record_event(events[i], us, s);
      end else begin
        dropped_m++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // clock driver: time, events and the model move together on the falling edge

  int unsigned time_step = 1;
  logic [NumEventSources-1:0] next_valid = '0;
  event_req_t [NumEventSources-1:0] next_event = '0;

  task automatic next_clock();
    int unsigned us;
    @(negedge clk);
    clocks++;
    us = int'(usec) + time_step;
    if (us >= UsecPerSecond) begin
      us -= UsecPerSecond;
      sec = sec + 1;
    end
    usec = 20'(us);
    event_valid = next_valid;
    event_in = next_event;
    offer_clock(next_valid, next_event, usec, sec);
    next_valid = '0;
    next_event = '0;
  endtask

  task automatic idle(int unsigned count);
    repeat (count) next_clock();
  endtask

  // long enough for a full fifo to drain into the ring
  task automatic quiesce();
    idle(FifoDepth + 40);
  endtask

  // interrupt monitor
  int unsigned irq_frozen_seen = 0;
  int unsigned irq_lost_seen = 0;

  int unsigned ecc_uncorr_seen = 0;

  always @(negedge clk) begin
    if (rst_n && ecc_uncorr) ecc_uncorr_seen++;
    if (rst_n && irq_frozen) irq_frozen_seen++;
    if (rst_n && irq_lost) irq_lost_seen++;
  end

  // ---------------------------------------------------------------------------------------------
  // window access: request on a falling edge, effect on the rising edge where ready is high

  int unsigned longest_wait = 0;

  task automatic win_access(input bit write, input int unsigned index, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned waited;
    waited = 0;
    next_clock();
    win_req.valid = 1'b1;
    win_req.write = write;
    win_req.index = WindowIndexWidth'(index);
    win_req.wdata = wdata;
    win_req.strb = 4'hF;
    win_req.safety_ok = 1'b0;
    win_req.port = 1'b0;
    #1;
    while (!win_rsp.ready) begin
      waited++;
      if (waited > WindowWaitMax) begin
        fail($sformatf("window index %0d not ready within %0d clocks", index, WindowWaitMax));
        break;
      end
      next_clock();
      #1;
    end
    if (waited > longest_wait) longest_wait = waited;
    rdata = win_rsp.rdata;
    err   = win_rsp.err;
    // the unit answers a write with read data 0
    if (write) begin
      checks++;
      if (rdata !== '0) fail($sformatf("index %0d answers a write with 0x%08h", index, rdata));
    end
    next_clock();
    win_req = '0;
  endtask

  task automatic win_read(input int unsigned index, output logic [31:0] rdata);
    bit err;
    win_access(1'b0, index, '0, rdata, err);
    if (err) fail($sformatf("read of index %0d failed", index));
  endtask

  task automatic win_write(input int unsigned index, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit err;
    win_access(1'b1, index, wdata, rdata, err);
    if (err) fail($sformatf("write of index %0d failed", index));
  endtask

  // ---------------------------------------------------------------------------------------------
  // model-checked register reads

  task automatic check_counters(string where);
    logic [31:0] value;
    win_read(RegDropped, value);
    check32({where, " SOE_DROPPED"}, value, 32'(dropped_m));
    win_read(RegOverwritten, value);
    check32({where, " SOE_OVERWRITTEN"}, value, 32'(overwritten_m));
    win_read(RegEcc, value);
    check32({where, " SOE_ECC"}, value, {16'(ecc_uncorr_m), 16'(ecc_corr_m)});
  endtask

  task automatic check_status(string where);
    logic [31:0] value;
    win_read(RegStatus, value);
    check32({where, " SOE_STATUS"}, value, {3'd0, 13'(ring_m.size()), 14'd0, armed_m, frozen_m});
  endtask

  // one record through SOE_DATA_LO and SOE_DATA_HI; corrupt is 0, 1 or 2 flipped bits
  task automatic read_record(string where, int unsigned corrupt);
    logic [31:0] lo;
    logic [31:0] hi;
    bit err;
    record_t want;
    want = (ring_m.size() != 0) ? ring_m[0] : '0;
    win_access(1'b0, RegDataLo, '0, lo, err);
    if (ring_m.size() != 0) void'(ring_m.pop_front());
    checks++;
    if (err != (corrupt == 2)) fail($sformatf("%s: SOE_DATA_LO err %0d", where, err));
    if (corrupt == 1) ecc_corr_m++;
    if (corrupt == 2) ecc_uncorr_m++;
    if (corrupt != 2) begin
      check32({where, " SOE_DATA_LO"}, lo, want[31:0]);
      win_read(RegDataHi, hi);
      check32({where, " SOE_DATA_HI"}, hi, want[63:32]);
    end
  endtask

  task automatic read_all(string where);
    int unsigned count;
    count = ring_m.size();
    for (int unsigned i = 0; i < count; i++) begin
      read_record($sformatf("%s record %0d", where, i), 0);
      if (errors > 20) return;
    end
    read_record({where, " empty"}, 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // events

  function automatic event_req_t random_event(int unsigned source, bit allow_trip);
    event_req_t e;
    logic [5:0] etype;
    case (source)
      ES_SAFE: begin
        case ($urandom_range(
            2
        ))
          0: etype = allow_trip ? EV_TRIP : EV_ACK_REFUSE;
          1: etype = EV_TRIP_CLEAR;
          default: etype = EV_ACK_REFUSE;
        endcase
      end
      ES_HEALTH: etype = 6'($urandom_range(EV_CHAN_FAULT, EV_MODE));
      ES_OUT: etype = ($urandom_range(1) == 0) ? EV_OUT_CHANGE : EV_READBACK;
      ES_RESYNC: etype = EV_RESYNC;
      ES_DIAG: etype = EV_DIAG_FAIL;
      ES_PEER: etype = EV_PEER;
      ES_PAIR: etype = EV_PAIR;
      default: etype = EV_PORT_REFUSE;
    endcase
    e.etype = event_type_e'(etype);
    e.aux   = 6'($urandom);
    e.data  = $urandom;
    return e;
  endfunction

  task automatic random_events(int unsigned count, int unsigned percent, bit allow_trip);
    for (int unsigned c = 0; c < count; c++) begin
      for (int s = 0; s < NumEventSources; s++) begin
        if ($urandom_range(99) < percent) begin
          next_valid[s] = 1'b1;
          next_event[s] = random_event(s, allow_trip);
        end
      end
      next_clock();
    end
  endtask

  task automatic all_sources(bit allow_trip);
    for (int s = 0; s < NumEventSources; s++) begin
      next_valid[s] = 1'b1;
      next_event[s] = random_event(s, allow_trip);
    end
    next_clock();
  endtask

  // a directed trip always holds a cause latched after reset
  task automatic one_event(int unsigned source, logic [5:0] etype);
    event_req_t e;
    next_valid[source] = 1'b1;
    e.etype = event_type_e'(etype);
    e.aux = 6'($urandom);
    e.data = $urandom;
    if (etype == EV_TRIP) e.data[TC_SOFTWARE] = 1'b1;
    next_event[source] = e;
    next_clock();
  endtask

  task automatic trip_event(logic [NumTripCauses-1:0] causes);
    next_valid[ES_SAFE] = 1'b1;
    next_event[ES_SAFE].etype = EV_TRIP;
    next_event[ES_SAFE].aux = '0;
    next_event[ES_SAFE].data = 32'(causes);
    next_clock();
  endtask

  // ---------------------------------------------------------------------------------------------
  // march port

  `include "tb_march_port.svh"

  function automatic logic [11:0] record_addr(int unsigned position);
    return 12'((ring_wr_m + RingDepth - ring_m.size() + position) % RingDepth);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // tests

  task automatic test_order_and_time();
    int unsigned lost_before;
    $display("test: ordering, timestamps and second markers");
    posttrip = 32'hFFFF_FFFF;
    lost_before = irq_lost_seen;
    time_step = 97;
    random_events(3000, 6, 1'b1);
    // full clocks back to back, as many as the fifo holds
    for (int i = 0; i < FifoDepth / NumEventSources; i++) all_sources(1'b0);
    // sparse events across several seconds
    for (int i = 0; i < 6; i++) begin
      time_step = 400_000;
      idle(2);
      time_step = 1;
      one_event($urandom_range(NumEventSources - 1), EV_MODE);
      one_event(ES_PORT, EV_PORT_REFUSE);
    end
    quiesce();
    check_counters("order");
    check_status("order");
    check_counters("order");
    read_all("order");
    check_status("order after read-out");
    checks++;
    if (irq_lost_seen != lost_before) fail("event lost reported without a loss");
    win_write(RegCtrl, 32'h1);
    armed_m = 1'b0;
    check_status("disarmed");
  endtask

  // the worst burst of one cycle while a march step holds the ring
  task automatic test_burst();
    logic [31:0] value;
    $display("test: burst of %0d events during a march step", 14 * NumEventSources);
    time_step = 1;
    march_begin();
    for (int i = 0; i < 14; i++) all_sources(1'b0);
    march_end();
    quiesce();
    check_counters("burst");
    win_read(RegDropped, value);
    check32("burst dropped", value, 0);
    read_all("burst");
  endtask

  // every source and a second marker on each clock, nine entries, while the ring is held
  task automatic test_marker_every_clock();
    logic [31:0] value;
    int unsigned seconds_before;
    $display("test: %0d sources and a marker on each of 14 clocks", NumEventSources);
    time_step = 1;
    march_begin();
    seconds_before = sec;
    time_step = UsecPerSecond;
    for (int i = 0; i < 14; i++) all_sources(1'b0);
    time_step = 1;
    march_end();
    quiesce();
    checks++;
    if (sec - seconds_before != 14) fail($sformatf("%0d seconds passed", sec - seconds_before));
    check_counters("marker every clock");
    win_read(RegDropped, value);
    check32("marker every clock dropped", value, 0);
    read_all("marker every clock");
  endtask

  task automatic test_fifo_full();
    int unsigned lost_before;
    $display("test: events dropped with the fifo full");
    time_step = 0;
    one_event(ES_SAFE, EV_TRIP_CLEAR);
    quiesce();
    march_begin();
    fifo_mode   = 1'b1;
    fifo_occ_m  = 0;
    lost_before = irq_lost_seen;
    for (int i = 0; i < 30; i++) all_sources(1'b0);
    random_events(20, 30, 1'b0);
    fifo_mode = 1'b0;
    march_end();
    time_step = 1;
    quiesce();
    check_counters("fifo full");
    checks++;
    if (irq_lost_seen == lost_before) fail("no event-lost interrupt with the fifo full");
    read_all("fifo full");
  endtask

  // fill past the ring size, trip, let the post-trip window close, then read the frozen ring
  task automatic test_freeze_wrap();
    int unsigned frozen_before;
    int unsigned lost_before;
    int unsigned after_trip;
    $display("test: freeze window with wrap");
    posttrip = 32'($urandom_range(3, 10));
    frozen_before = irq_frozen_seen;
    time_step = 13;
    // With the ring full of unread records every overwrite refetches the read-ahead, and
    // the ring then takes about one record in two clocks. The offer stays below that and
    // still wraps the ring.
    random_events(9000, 48 / NumEventSources, 1'b0);
    after_trip = $urandom_range(2, 3);
    one_event(ES_SAFE, EV_TRIP);
    repeat (after_trip) all_sources(1'b0);
    // a new second right after the trip leaves a marker in the fifo as the ring freezes
    time_step = 999_999;
    all_sources(1'b0);
    time_step = 1;
    random_events(200, 20, 1'b1);
    quiesce();
    checks++;
    if (!frozen_m) fail("model not frozen, post-trip window too long for the test");
    checks++;
    if (irq_frozen_seen != frozen_before + 1) fail("frozen interrupt not raised once");
    check_status("frozen");
    check_counters("frozen");
    // events while frozen are lost and counted
    lost_before = irq_lost_seen;
    random_events(50, 30, 1'b1);
    quiesce();
    checks++;
    if (irq_lost_seen == lost_before) fail("no event-lost interrupt while frozen");
    check_counters("frozen drops");
    for (int i = 0; i < 100; i++) read_record($sformatf("frozen record %0d", i), 0);
    check_status("frozen partly read");
    // unfreeze; later events of the same second need the marker the frozen ring dropped
    win_write(RegCtrl, 32'h1);
    frozen_m = 1'b0;
    armed_m  = 1'b0;
    check_status("unfrozen");
    random_events(100, 10, 1'b0);
    quiesce();
    check_counters("unfrozen");
    read_all("after unfreeze");
  endtask

  task automatic test_posttrip_zero();
    $display("test: freeze at the trip record itself, unfreeze while armed");
    posttrip  = 32'd0;
    time_step = 3;
    random_events(20, 20, 1'b0);
    one_event(ES_SAFE, EV_TRIP);
    random_events(20, 20, 1'b0);
    quiesce();
    check_status("posttrip 0");
    check_counters("posttrip 0");
    win_write(RegCtrl, 32'h1);
    frozen_m = 1'b0;
    armed_m  = 1'b0;
    posttrip = 32'd1000;
    one_event(ES_SAFE, EV_TRIP);
    random_events(20, 20, 1'b0);
    quiesce();
    check_status("armed");
    win_write(RegCtrl, 32'h1);
    frozen_m = 1'b0;
    armed_m  = 1'b0;
    check_status("disarmed");
    read_all("posttrip 0");
  endtask

  task automatic test_discard();
    logic [31:0] value;
    $display("test: discard unread records");
    random_events(300, 10, 1'b0);
    quiesce();
    check_status("before discard");
    win_write(RegCtrl, 32'h2);
    ring_m.delete();
    check_status("after discard");
    read_record("discarded", 0);
    win_read(RegDataHi, value);
    check32("SOE_DATA_HI after empty read", value, 0);
    random_events(50, 10, 1'b0);
    quiesce();
    read_all("after discard");
  endtask

  task automatic test_ecc();
    logic [71:0] raw;
    int unsigned single_at;
    int unsigned double_at;
    int unsigned bit_a;
    int unsigned bit_b;
    $display("test: ECC errors on read-out");
    random_events(200, 10, 1'b0);
    quiesce();
    single_at = $urandom_range(6, 10);
    double_at = $urandom_range(12, 20);
    march_begin();
    march_read(record_addr(single_at), raw);
    bit_a = $urandom_range(71);
    raw[bit_a] = !raw[bit_a];
    march_write(record_addr(single_at), raw);
    march_read(record_addr(double_at), raw);
    bit_a = $urandom_range(71);
    bit_b = (bit_a + $urandom_range(1, 70)) % 72;
    raw[bit_a] = !raw[bit_a];
    raw[bit_b] = !raw[bit_b];
    march_write(record_addr(double_at), raw);
    march_end();
    for (int unsigned i = 0; i <= double_at; i++) begin
      read_record($sformatf("ecc record %0d", i), (i == single_at) ? 1 : (i == double_at) ? 2 : 0);
    end
    check_counters("ecc");
    read_all("ecc rest");
  endtask

  // a march step holds the ring for 12 clocks while records are read back to back, and later
  // records are read while events keep arriving
  task automatic test_read_busy();
    int unsigned step_wait;
    $display("test: read-out during a march step and during events");
    random_events(400, 10, 1'b0);
    quiesce();
    step_wait = longest_wait;
    longest_wait = 0;
    fork
      begin
        @(negedge clk);
        mt_req = 1'b1;
        while (!mt_gnt) @(negedge clk);
        repeat (12) @(negedge clk);
        mt_req = 1'b0;
      end
      begin
        for (int i = 0; i < 7; i++) begin
          logic [31:0] lo;
          logic [63:0] oldest;
          bit err;
          win_access(1'b0, RegDataLo, '0, lo, err);
          oldest = ring_m[0];
          check32($sformatf("busy record %0d", i), lo, oldest[31:0]);
          void'(ring_m.pop_front());
        end
      end
    join
    checks++;
    if (longest_wait == 0) fail("no read-out waited for the ring");
    if (step_wait > longest_wait) longest_wait = step_wait;
    for (int i = 0; i < 60; i++) begin
      for (int s = 0; s < NumEventSources; s++) begin
        if ($urandom_range(99) < 5) begin
          next_valid[s] = 1'b1;
          next_event[s] = random_event(s, 1'b0);
        end
      end
      read_record($sformatf("live record %0d", i), 0);
    end
    quiesce();
    check_status("read busy");
    read_all("read busy");
  endtask

  // one trip, then SOE_STATUS against a fixed value and the model
  task automatic trip_status(logic [NumTripCauses-1:0] causes, logic [31:0] want, string what);
    logic [31:0] value;
    trip_event(causes);
    quiesce();
    win_read(RegStatus, value);
    check32({"SOE_STATUS after ", what}, value, want);
    check_status(what);
  endtask

  // trips of the causes latched by reset are left out until a channel has voted
  task automatic test_reset_trip();
    logic [NumTripCauses-1:0] reset_only;
    logic [NumTripCauses-1:0] no_voter_only;
    logic [NumTripCauses-1:0] ecc_only;
    $display("test: trips of reset causes");
    posttrip = 32'd1000;
    reset_only = '0;
    reset_only[TC_RESET] = 1'b1;
    no_voter_only = '0;
    no_voter_only[TC_NO_VOTER] = 1'b1;
    ecc_only = '0;
    ecc_only[TC_ECC] = 1'b1;
    trip_status(reset_only | no_voter_only, 32'h0, "reset trips");
    trip_status(reset_only | no_voter_only | ecc_only, 32'h0002_0002, "a later cause");
    win_write(RegCtrl, 32'h1);
    armed_m = 1'b0;
    no_voter = 1'b0;
    voted_m  = 1'b1;
    idle(2);
    no_voter = 1'b1;
    trip_status(reset_only, 32'h0002_0000, "a reset trip once voted");
    trip_status(no_voter_only, 32'h0003_0002, "losing every voter");
    win_write(RegCtrl, 32'h1);
    armed_m = 1'b0;
    no_voter = 1'b0;
    read_all("reset trips");
  endtask

  // one event from every source in one clock, read back in source order with the peer link last
  task automatic test_source_order();
    logic [31:0] lo;
    logic [31:0] hi;
    bit err;
    record_t want;
    event_type_e expected[NumEventSources];
    int unsigned count;
    int unsigned taken;
    $display("test: source order with the pairing control last");
    time_step = 1;
    for (int s = 0; s < NumEventSources; s++) begin
      next_valid[s] = 1'b1;
      next_event[s] = random_event(s, 1'b0);
      expected[s] = next_event[s].etype;
    end
    next_clock();
    quiesce();
    count = ring_m.size();
    taken = 0;
    for (int unsigned i = 0; i < count; i++) begin
      want = ring_m.pop_front();
      win_access(1'b0, RegDataLo, '0, lo, err);
      win_read(RegDataHi, hi);
      checks++;
      if (err || {hi, lo} != want) begin
        fail($sformatf("source order record %0d: %h, expected %h", i, {hi, lo}, want));
      end
      if (event_type_e'(hi[31:26]) == EV_SECOND) continue;
      checks++;
      if (taken >= NumEventSources || event_type_e'(hi[31:26]) != expected[taken]) begin
        fail($sformatf("source order record %0d has type %0d", i, hi[31:26]));
      end
      taken++;
    end
    checks++;
    if (taken != NumEventSources || expected[ES_PEER] != EV_PEER ||
        expected[NumEventSources-1] != EV_PAIR) begin
      fail($sformatf("source order: %0d of %0d sources recorded", taken, NumEventSources));
    end
    read_record("source order empty", 0);
  endtask

  task automatic test_window_errors();
    logic [31:0] value;
    bit err;
    $display("test: window errors");
    win_access(1'b1, RegStatus, 32'h1, value, err);
    checks++;
    if (!err) fail("write to SOE_STATUS not refused");
    win_access(1'b1, RegDataLo, 32'h1, value, err);
    checks++;
    if (!err) fail("write to SOE_DATA_LO not refused");
    win_access(1'b0, 7, '0, value, err);
    checks++;
    if (!err) fail("read of unmapped index 7 not refused");
    win_access(1'b0, 63, '0, value, err);
    checks++;
    if (!err) fail("read of unmapped index 63 not refused");
    win_access(1'b0, RegCtrl, '0, value, err);
    checks++;
    if (err || value != 0) fail("SOE_CTRL does not read 0");
    check_status("window errors");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // the registers need a falling edge of reset before the first clock edge
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // the safe state reports the reset trip while the ring is still being cleared
    next_valid[ES_SAFE] = 1'b1;
    next_event[ES_SAFE].etype = EV_TRIP;
    next_event[ES_SAFE].aux = '0;
    next_event[ES_SAFE].data = 32'(1) << TC_RESET;
    while (!init_done) next_clock();
    idle(4);
    check_status("reset");
    check_counters("reset");
    read_record("empty after reset", 0);

    test_reset_trip();
    test_window_errors();
    test_source_order();
    test_order_and_time();
    test_burst();
    test_marker_every_clock();
    test_fifo_full();
    test_discard();
    test_read_busy();
    test_ecc();
    test_posttrip_zero();
    test_freeze_wrap();
    check_counters("end");
    check_status("end");
    checks++;
    if (ecc_uncorr_seen != ecc_uncorr_m) begin
      fail($sformatf("%0d trip pulses for %0d uncorrectable read-outs", ecc_uncorr_seen,
                     ecc_uncorr_m));
    end

    $display("%0d checks, %0d errors, longest window wait %0d clocks", checks, errors,
             longest_wait);
    print_verdict();
    $finish;
  end

endmodule
