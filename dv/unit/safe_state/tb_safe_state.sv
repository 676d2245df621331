module tb_safe_state;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h5AFE_0001;
  localparam longint unsigned WatchdogClocks = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic [NumTripCauses-1:0] cause = '0;
  logic kick = 1'b0;
  logic [31:0] wdog_min = 32'd1;
  logic [31:0] wdog_max = 32'd1000;
  logic frame_end = 1'b0;
  logic frame_end_tripflag = 1'b0;
  logic trip_frame_accepted = 1'b0;
  logic ack_arm = 1'b0;
  logic ack_confirm = 1'b0;
  logic [31:0] ack_window = 32'd25;
  logic maint_arm = 1'b0;
  logic maint_confirm = 1'b0;

  logic tripped;
  logic trip_new;
  logic out_enable;
  logic out_enable_n;
  logic [NumTripCauses-1:0] trip_latched;
  logic [NumTripCauses-1:0] trip_present;
  logic maintenance;
  logic [3:0] ack_status;
  logic ack_refused;
  logic event_valid;
  event_req_t event_out;

  ery_safe_state dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cause_i              (cause),
      .wdog_kick_i          (kick),
      .wdog_min_i           (wdog_min),
      .wdog_max_i           (wdog_max),
      .frame_end_i          (frame_end),
      .frame_end_tripflag_i (frame_end_tripflag),
      .trip_frame_accepted_i(trip_frame_accepted),
      .ack_arm_i            (ack_arm),
      .ack_confirm_i        (ack_confirm),
      .ack_window_i         (ack_window),
      .maint_arm_i          (maint_arm),
      .maint_confirm_i      (maint_confirm),
      .tripped_o            (tripped),
      .trip_new_o           (trip_new),
      .out_enable_o         (out_enable),
      .out_enable_n_o       (out_enable_n),
      .trip_latched_o       (trip_latched),
      .trip_present_o       (trip_present),
      .maintenance_o        (maintenance),
      .ack_status_o         (ack_status),
      .ack_refused_o        (ack_refused),
      .event_valid_o        (event_valid),
      .event_o              (event_out)
  );

  int errors = 0;
  int unsigned seed_value = Seed;
  longint unsigned cycles = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycles, msg);
  endtask

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  // --------------------------------------------------------------------------------------------
  // model, clock by clock

  logic [NumTripCauses-1:0] latched_m;
  bit tripped_m;
  bit trip_new_m;
  bit enable_m;
  bit waiting_m;
  bit wd_running;
  bit wd_fired;
  longint unsigned wd_last_kick;
  bit wd_pulse;
  bit armed_m;
  longint unsigned arm_time;
  longint unsigned arm_window;
  logic [3:1] refused_m;
  bit refuse_m;
  bit maint_m;
  bit maint_armed;
  longint unsigned maint_time;
  longint unsigned maint_window;
  bit ev_trip;
  bit ev_clear;
  bit ev_refuse;
  logic [NumTripCauses-1:0] ev_causes;
  logic [3:1] ev_refusal;
  bit ev_valid_m;
  event_req_t ev_m;
  int releases;
  int refusals[4];
  int repeated_refusals;
  int watchdog_trips;
  int toggles;
  int enables;
  logic maint_before;

  task automatic model_reset();
    latched_m           = '0;
    latched_m[TC_RESET] = 1'b1;
    tripped_m           = 1'b1;
    trip_new_m          = 1'b0;
    enable_m            = 1'b0;
    waiting_m           = 1'b0;
    wd_running          = 1'b0;
    wd_fired            = 1'b0;
    wd_pulse            = 1'b0;
    armed_m             = 1'b0;
    refused_m           = '0;
    refuse_m            = 1'b0;
    maint_m             = 1'b0;
    maint_armed         = 1'b0;
    ev_trip             = 1'b1;
    ev_clear            = 1'b0;
    ev_refuse           = 1'b0;
    ev_causes           = latched_m;
    ev_refusal          = '0;
    ev_valid_m          = 1'b0;
    ev_m                = '0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      logic [NumTripCauses-1:0] present;
      logic [NumTripCauses-1:0] latched_next;
      logic [3:1] refusal;
      bit any;
      bit release_now;
      bit refuse_now;
      bit new_trip;
      longint unsigned interval;

      // registered outputs against the model of the previous clock
      if (tripped != tripped_m || trip_latched != latched_m) begin
        fail($sformatf(
             "tripped %0b latched %03x, expected %0b %03x",
             tripped,
             trip_latched,
             tripped_m,
             latched_m
             ));
      end
      if (trip_new != trip_new_m) begin
        fail($sformatf("trip_new %0b, expected %0b", trip_new, trip_new_m));
      end
      if (out_enable != enable_m) begin
        fail($sformatf("out_enable %0b, expected %0b", out_enable, enable_m));
      end
      if (out_enable_n != !out_enable) begin
        fail("enable pair not complementary");
      end
      if (maintenance != maint_m) begin
        fail($sformatf("maintenance %0b, expected %0b", maintenance, maint_m));
      end
      if (ack_status != {refused_m, armed_m}) begin
        fail($sformatf("ack_status %04b, expected %04b", ack_status, {refused_m, armed_m}));
      end
      if (ack_refused != refuse_m) begin
        fail($sformatf("ack_refused %0b, expected %0b", ack_refused, refuse_m));
      end
      if (event_valid != ev_valid_m || (ev_valid_m && event_out != ev_m)) begin
        fail($sformatf("event %0b %p, expected %0b %p", event_valid, event_out, ev_valid_m, ev_m));
      end

      // window watchdog, the violation shows as a cause one clock after it is seen
      present = cause;
      present[TC_WATCHDOG] = present[TC_WATCHDOG] || wd_pulse;
      if (trip_present != present) begin
        fail($sformatf("trip_present %03x, expected %03x", trip_present, present));
      end
      interval = cycles - wd_last_kick;
      wd_pulse = wd_running && ((kick && interval < longint'(wdog_min)) ||
                                (interval > longint'(wdog_max) && !wd_fired));
      if (wd_pulse) begin
        watchdog_trips++;
      end
      if (kick) begin
        wd_running   = 1'b1;
        wd_fired     = 1'b0;
        wd_last_kick = cycles;
      end else if (wd_running && interval > longint'(wdog_max)) begin
        wd_fired = 1'b1;
      end

      any = present != '0;
      refusal = {!armed_m, !trip_frame_accepted, any};
      release_now = ack_confirm && refusal == '0 && tripped_m;
      refuse_now = ack_confirm && refusal != '0;
      if (release_now) begin
        releases++;
      end
      for (int b = 1; b <= 3; b++) begin
        if (refuse_now && refusal[b]) begin
          refusals[b]++;
        end
      end
      if (refuse_now && !ack_arm && (refused_m | refusal) == refused_m) begin
        repeated_refusals++;
      end
      refuse_m = refuse_now;

      // trip latch
      new_trip = (present & ~latched_m) != '0;
      latched_next = release_now ? '0 : (latched_m | present);

      // events, at most one a clock with trips first
      ev_valid_m = 1'b0;
      ev_m = '0;
      if (ev_trip) begin
        ev_valid_m = 1'b1;
        ev_m.etype = EV_TRIP;
        ev_m.data = 32'(ev_causes);
        ev_trip = 1'b0;
      end else if (ev_clear) begin
        ev_valid_m = 1'b1;
        ev_m.etype = EV_TRIP_CLEAR;
        ev_clear   = 1'b0;
      end else if (ev_refuse) begin
        ev_valid_m = 1'b1;
        ev_m.etype = EV_ACK_REFUSE;
        ev_m.data  = {28'h0, ev_refusal, 1'b0};
        ev_refuse  = 1'b0;
      end
      if (new_trip) begin
        ev_trip   = 1'b1;
        ev_causes = present & ~latched_m;
      end
      if (release_now) begin
        ev_clear = 1'b1;
      end
      if (refuse_now) begin
        ev_refuse  = 1'b1;
        ev_refusal = (ack_arm ? 3'b000 : refused_m) | refusal;
      end

      // enable pair, back on only after a frame without the trip flag has ended
      if (any || tripped_m) begin
        enable_m  = 1'b0;
        waiting_m = 1'b0;
      end
      if (release_now) begin
        waiting_m = 1'b1;
      end else if (waiting_m && frame_end && !frame_end_tripflag && !any) begin
        waiting_m = 1'b0;
        enable_m  = 1'b1;
        enables++;
      end

      // acknowledge steps
      // the window is the one set when the first step was written
      if (ack_arm) begin
        armed_m = ack_window != 0;
        arm_time = cycles;
        arm_window = longint'(ack_window);
        refused_m = '0;
      end else if (armed_m && (ack_confirm || (present & ~latched_m) != '0 ||
                               cycles - arm_time >= arm_window)) begin
        armed_m = 1'b0;
      end
      if (ack_confirm && !ack_arm) begin
        refused_m = refused_m | refusal;
      end

      // maintenance pair
      if (maint_confirm && maint_armed) begin
        maint_m = !maint_m;
        toggles++;
      end
      if (maint_arm) begin
        maint_armed  = ack_window != 0;
        maint_time   = cycles;
        maint_window = longint'(ack_window);
      end else if (maint_armed && (maint_confirm || cycles - maint_time >= maint_window)) begin
        maint_armed = 1'b0;
      end

      trip_new_m = new_trip;
      latched_m  = latched_next;
      tripped_m  = latched_next != '0;
    end
    cycles++;
  end

  // --------------------------------------------------------------------------------------------
  // stimulus

  task automatic clock(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic pulse_cause(int bit_index, int length = 1);
    cause[bit_index] <= 1'b1;
    clock(length);
    cause[bit_index] <= 1'b0;
  endtask

  task automatic arm();
    ack_arm <= 1'b1;
    clock();
    ack_arm <= 1'b0;
  endtask

  task automatic confirm();
    ack_confirm <= 1'b1;
    clock();
    ack_confirm <= 1'b0;
  endtask

  task automatic end_frame(bit flag);
    frame_end <= 1'b1;
    frame_end_tripflag <= flag;
    kick <= 1'b1;
    clock();
    frame_end <= 1'b0;
    kick <= 1'b0;
  endtask

  task automatic kick_after(int interval);
    clock(interval - 1);
    kick <= 1'b1;
    clock();
    kick <= 1'b0;
  endtask

  task automatic toggle_maint(int gap);
    maint_arm <= 1'b1;
    clock();
    maint_arm <= 1'b0;
    clock(gap - 1);
    maint_confirm <= 1'b1;
    clock();
    maint_confirm <= 1'b0;
  endtask

  // any cause but the one that reset alone latches
  function automatic int random_cause();
    int pick;
    pick = int'($urandom_range(NumTripCauses - 2));
    return (pick >= TC_RESET) ? pick + 1 : pick;
  endfunction

  // full release: arm, confirm, then a frame without the trip flag
  task automatic release_all();
    trip_frame_accepted <= 1'b1;
    arm();
    clock(2);
    confirm();
    clock(3);
    end_frame(1'b1);
    clock(2);
    end_frame(1'b0);
    clock(2);
  endtask

  initial begin
    int pick;
    if ($value$plusargs("seed=%d", seed_value)) begin
      seed_value = seed_value ^ Seed;
    end
    void'($urandom(seed_value));
    clock(3);
    rst_n <= 1'b1;
    clock(5);

    // reset trip and every refusal of the confirm
    if (!tripped || out_enable || !trip_latched[TC_RESET]) begin
      fail("not tripped after reset");
    end
    confirm();
    clock(2);
    arm();
    confirm();
    clock(2);
    trip_frame_accepted <= 1'b1;
    arm();
    clock(2);
    cause[TC_NO_VOTER] <= 1'b1;
    confirm();
    cause[TC_NO_VOTER] <= 1'b0;
    clock(2);
    arm();
    cause[TC_DUP] <= 1'b1;
    clock();
    cause[TC_DUP] <= 1'b0;
    confirm();
    clock(2);
    arm();
    clock(int'(ack_window) + 2);
    confirm();
    clock(2);

    // confirm in the last clock of the window, then outputs follow the next clean frame
    arm();
    clock(int'(ack_window) - 1);
    confirm();
    clock(3);
    if (tripped) begin
      fail("confirm at the end of the window refused");
    end
    end_frame(1'b1);
    clock(3);
    if (out_enable) begin
      fail("enabled by a frame with the trip flag");
    end
    end_frame(1'b0);
    clock(2);
    if (!out_enable) begin
      fail("not enabled after the release");
    end

    // every cause, as a one-clock pulse and as a level
    for (int b = 0; b < NumTripCauses; b++) begin
      if (b == TC_RESET) continue;
      pulse_cause(b, 1 + (b % 3) * 4);
      clock(2);
      if (out_enable || !trip_latched[b]) begin
        fail($sformatf("cause %0d did not trip", b));
      end
      release_all();
    end

    // The peer link cause is a level. The arm survives it, and every confirm is refused until
    // it falls.
    cause[TC_PEER] <= 1'b1;
    clock(3);
    if (!tripped || out_enable || !trip_latched[TC_PEER] || !trip_present[TC_PEER]) begin
      fail("peer link cause did not trip");
    end
    trip_frame_accepted <= 1'b1;
    for (int n = 0; n < 3; n++) begin
      arm();
      clock(2 + 5 * n);
      if (!ack_status[0]) begin
        fail("arm dropped by the peer link cause already present");
      end
      confirm();
      clock(2);
      if (!tripped || !trip_latched[TC_PEER] || ack_status[3:1] != 3'b001) begin
        fail("confirm not refused for the present peer link cause");
      end
    end
    cause[TC_PEER] <= 1'b0;
    clock(2);
    if (!tripped || !trip_latched[TC_PEER] || trip_present[TC_PEER]) begin
      fail("peer link cause not held latched after it fell");
    end
    release_all();
    if (tripped || !out_enable || trip_latched != '0) begin
      fail("trip not released after the peer link cause fell");
    end

    // The primary's trip shown to a STANDBY is a level like the peer link cause. A confirm is
    // refused while it is present, and a trip of the primary that starts while armed disarms.
    pulse_cause(TC_SOFTWARE);
    clock(2);
    trip_frame_accepted <= 1'b1;
    arm();
    clock(2);
    cause[TC_PAIR_PRIMARY] <= 1'b1;
    clock(3);
    if (ack_status[0] || !trip_latched[TC_PAIR_PRIMARY] || !trip_present[TC_PAIR_PRIMARY]) begin
      fail("primary trip newly latched did not disarm");
    end
    arm();
    clock(4);
    if (!ack_status[0]) begin
      fail("arm dropped by the primary trip already present");
    end
    confirm();
    clock(2);
    if (!tripped || ack_status[3:1] != 3'b001) begin
      fail("confirm not refused for the present primary trip");
    end

    // A takeover ends the level on the clock that a pair trip pulses. Both stay latched and the
    // hub can then be acknowledged.
    cause[TC_PAIR_PRIMARY] <= 1'b0;
    cause[TC_PAIR] <= 1'b1;
    clock();
    cause[TC_PAIR] <= 1'b0;
    clock(2);
    if (!trip_latched[TC_PAIR_PRIMARY] || !trip_latched[TC_PAIR] || trip_present != '0) begin
      fail("pair causes not held latched after the takeover");
    end
    release_all();
    if (tripped || !out_enable || trip_latched != '0) begin
      fail("trip not released after the takeover");
    end

    // a pair trip while armed disarms, and a new arm then releases it
    pulse_cause(TC_SOFTWARE);
    clock(2);
    trip_frame_accepted <= 1'b1;
    arm();
    clock(2);
    pulse_cause(TC_PAIR);
    clock(2);
    if (ack_status[0] || !trip_latched[TC_PAIR] || trip_present[TC_PAIR]) begin
      fail("pair trip did not disarm or stayed present");
    end
    confirm();
    clock(2);
    if (!tripped || ack_status[3:1] != 3'b100) begin
      fail("confirm after a pair trip not refused for the missing arm");
    end
    release_all();
    if (tripped || trip_latched != '0) begin
      fail("pair trip not released");
    end

    // new causes while tripped, an old one again, and a confirm in the clock of a cause
    pulse_cause(TC_ECC);
    clock(3);
    pulse_cause(TC_ECC);
    pulse_cause(TC_CFG_CRC);
    clock(2);
    trip_frame_accepted <= 1'b1;
    arm();
    clock(3);
    cause[TC_SOFTWARE] <= 1'b1;
    ack_confirm <= 1'b1;
    clock();
    cause[TC_SOFTWARE] <= 1'b0;
    ack_confirm <= 1'b0;
    clock(3);
    if (!tripped) begin
      fail("confirm with a cause in the same clock released");
    end
    release_all();
    for (int b = 0; b < NumTripCauses; b++) begin
      if (b == TC_RESET) continue;
      trip_frame_accepted <= 1'b1;
      arm();
      cause[b] <= 1'b1;
      ack_confirm <= 1'b1;
      clock();
      cause[b] <= 1'b0;
      ack_confirm <= 1'b0;
      clock(2);
      release_all();
    end

    // watchdog: good intervals, both bounds, early and late
    wdog_min <= 32'd30;
    wdog_max <= 32'd60;
    kick_after(40);
    kick_after(40);
    kick_after(int'(wdog_min));
    kick_after(int'(wdog_max));
    clock(3);
    if (tripped) begin
      fail("watchdog tripped inside the window");
    end
    kick_after(int'(wdog_min) - 1 - 3);
    clock(3);
    if (!trip_latched[TC_WATCHDOG]) begin
      fail("early kick missed");
    end
    release_all();
    kick_after(int'(wdog_max) + 1);
    clock(3);
    if (!trip_latched[TC_WATCHDOG]) begin
      fail("late kick missed");
    end
    release_all();
    clock(int'(wdog_max) + 10);
    if (!trip_latched[TC_WATCHDOG]) begin
      fail("missing kick not caught");
    end
    kick_after(20);
    kick_after(45);
    wdog_min <= 32'd1;
    wdog_max <= 32'd1000;
    release_all();

    // maintenance mode
    toggle_maint(5);
    toggle_maint(int'(ack_window));
    toggle_maint(int'(ack_window) + 1);
    maint_confirm <= 1'b1;
    clock();
    maint_confirm <= 1'b0;
    toggle_maint(3);
    clock(2);

    // a zero window arms nothing
    ack_window <= '0;
    clock();
    maint_before = maintenance;
    toggle_maint(1);
    pulse_cause(TC_SOFTWARE);
    clock(2);
    arm();
    confirm();
    clock(2);
    if (maintenance != maint_before || !tripped) begin
      fail("two-step write accepted with a zero window");
    end
    ack_window <= 32'd25;
    clock();
    release_all();

    // random traffic
    wdog_min <= 32'd8;
    wdog_max <= 32'd90;
    for (int i = 0; i < 40000; i++) begin
      pick = int'($urandom_range(999));
      cause <= '0;
      ack_arm <= 1'b0;
      ack_confirm <= 1'b0;
      maint_arm <= 1'b0;
      maint_confirm <= 1'b0;
      kick <= 1'b0;
      frame_end <= 1'b0;
      if (pick < 4) begin
        cause[random_cause()] <= 1'b1;
      end else if (pick < 30) begin
        ack_arm <= 1'b1;
      end else if (pick < 60) begin
        ack_confirm <= 1'b1;
      end else if (pick < 66) begin
        maint_arm <= 1'b1;
      end else if (pick < 72) begin
        maint_confirm <= 1'b1;
      end else if (pick < 100) begin
        frame_end <= 1'b1;
        frame_end_tripflag <= 1'($urandom_range(1));
        kick <= 1'b1;
      end
      if ($urandom_range(199) == 0) begin
        trip_frame_accepted <= !trip_frame_accepted;
      end
      if ($urandom_range(4999) == 0) begin
        ack_window <= 32'($urandom_range(1, 40));
      end
      clock();
    end
    cause <= '0;
    ack_arm <= 1'b0;
    ack_confirm <= 1'b0;
    maint_arm <= 1'b0;
    maint_confirm <= 1'b0;
    kick <= 1'b0;
    frame_end <= 1'b0;
    clock(5);

    // reset while armed and in maintenance
    ack_window <= 32'd25;
    wdog_min   <= 32'd1;
    wdog_max   <= 32'd1000;
    toggle_maint(2);
    arm();
    rst_n <= 1'b0;
    clock(3);
    if (out_enable || !out_enable_n) begin
      fail("enable pair active in reset");
    end
    rst_n <= 1'b1;
    clock(5);
    if (maintenance || ack_status[0] || !tripped) begin
      fail("state kept over reset");
    end
    release_all();
    clock(10);

    if (releases < 20 || refusals[1] < 10 || refusals[2] < 10 || refusals[3] < 10 ||
        repeated_refusals < 5 || watchdog_trips < 5 || toggles < 8 || enables < 15) begin
      fail($sformatf(
           {"coverage short: %0d releases, %0d/%0d/%0d refusals, %0d repeated, ",
            "%0d watchdog, %0d toggles"},
           releases,
           refusals[1],
           refusals[2],
           refusals[3],
           repeated_refusals,
           watchdog_trips,
           toggles
           ));
    end
    $display({"releases %0d, refusals cause %0d frame %0d arm %0d, %0d repeated, ",
              "watchdog %0d, toggles %0d"}, releases, refusals[1], refusals[2], refusals[3],
             repeated_refusals, watchdog_trips, toggles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
