`include "ery_assert.svh"

module ery_safe_state
  import ery_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic       [NumTripCauses-1:0] cause_i,
    input  logic                           wdog_kick_i,
    input  logic       [             31:0] wdog_min_i,
    input  logic       [             31:0] wdog_max_i,
    input  logic                           frame_end_i,
    input  logic                           frame_end_tripflag_i,
    input  logic                           trip_frame_accepted_i,
    input  logic                           ack_arm_i,
    input  logic                           ack_confirm_i,
    input  logic       [             31:0] ack_window_i,
    input  logic                           maint_arm_i,
    input  logic                           maint_confirm_i,
    output logic                           tripped_o,
    output logic                           trip_new_o,
    output logic                           out_enable_o,
    output logic                           out_enable_n_o,
    output logic       [NumTripCauses-1:0] trip_latched_o,
    output logic       [NumTripCauses-1:0] trip_present_o,
    output logic                           maintenance_o,
    output logic       [              3:0] ack_status_o,
    output logic                           ack_refused_o,
    output logic                           event_valid_o,
    output event_req_t                     event_o
);

  // acknowledge status bits
  localparam int unsigned AckArmed = 0;
  localparam int unsigned AckRefusedCause = 1;
  localparam int unsigned AckRefusedFrame = 2;
  localparam int unsigned AckRefusedArm = 3;

  localparam logic [NumTripCauses-1:0] ResetCauses = NumTripCauses'(1) << TC_RESET;

  // window watchdog
  logic [31:0] wdog_count_q;
  logic wdog_running_q;
  logic wdog_fired_q;
  logic wdog_early;
  logic wdog_late;
  logic wdog_pulse_q;

  // The count holds the clocks since the last kick, so at a kick it equals the interval.
  assign wdog_early = wdog_kick_i && (wdog_count_q < wdog_min_i);
  assign wdog_late  = (wdog_count_q > wdog_max_i) && !wdog_fired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_count_q   <= '0;
      wdog_running_q <= 1'b0;
      wdog_fired_q   <= 1'b0;
      wdog_pulse_q   <= 1'b0;
    end else begin
      wdog_pulse_q <= wdog_running_q && (wdog_early || wdog_late);
      if (wdog_kick_i) begin
        wdog_running_q <= 1'b1;
        wdog_count_q   <= 32'd1;
        wdog_fired_q   <= 1'b0;
      end else if (wdog_running_q) begin
        if (wdog_count_q != '1) begin
          wdog_count_q <= wdog_count_q + 1'b1;
        end
        if (wdog_late) begin
          wdog_fired_q <= 1'b1;
        end
      end
    end
  end

  // trip latch
  logic [NumTripCauses-1:0] present;
  logic [NumTripCauses-1:0] latched_q;
  logic [NumTripCauses-1:0] latched_d;
  logic any_cause;
  logic new_cause;
  logic release_ack;
  logic tripped_q;
  logic trip_new_q;

  always_comb begin
    present              = cause_i;
    present[TC_WATCHDOG] = cause_i[TC_WATCHDOG] || wdog_pulse_q;
  end

  assign any_cause = present != '0;
  assign new_cause = (present & ~latched_q) != '0;
  assign latched_d = release_ack ? '0 : (latched_q | present);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latched_q  <= ResetCauses;
      tripped_q  <= 1'b1;
      trip_new_q <= 1'b0;
    end else begin
      latched_q  <= latched_d;
      tripped_q  <= latched_d != '0;
      trip_new_q <= (present & ~latched_q) != '0;
    end
  end

  // two-step acknowledge
  logic ack_armed_q;
  logic ack_armed_d;
  logic [31:0] ack_timer_q;
  logic [31:0] ack_timer_d;
  logic [AckRefusedArm:AckRefusedCause] refused_q;
  logic [AckRefusedArm:AckRefusedCause] refused_d;
  logic [AckRefusedArm:AckRefusedCause] refusal;
  logic refuse_ack;
  logic ack_refused_q;

  always_comb begin
    refusal                  = '0;
    refusal[AckRefusedArm]   = !ack_armed_q;
    refusal[AckRefusedCause] = any_cause;
    refusal[AckRefusedFrame] = !trip_frame_accepted_i;
  end

  assign release_ack = ack_confirm_i && (refusal == '0) && tripped_q;
  assign refuse_ack  = ack_confirm_i && (refusal != '0);

  always_comb begin
    ack_armed_d = ack_armed_q;
    ack_timer_d = ack_timer_q;
    refused_d   = refused_q;
    if (ack_arm_i) begin
      ack_armed_d = ack_window_i != '0;
      ack_timer_d = ack_window_i;
      refused_d   = '0;
    end else if (ack_armed_q) begin
      ack_timer_d = ack_timer_q - 1'b1;
      // a level cause already latched leaves the arm, the confirm refuses it
      if (ack_confirm_i || new_cause || ack_timer_q == 32'd1) begin
        ack_armed_d = 1'b0;
      end
    end
    if (ack_confirm_i) begin
      refused_d = refused_d | refusal;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_armed_q   <= 1'b0;
      ack_timer_q   <= '0;
      refused_q     <= '0;
      ack_refused_q <= 1'b0;
    end else begin
      ack_armed_q   <= ack_armed_d;
      ack_timer_q   <= ack_timer_d;
      refused_q     <= refused_d;
      ack_refused_q <= refuse_ack;
    end
  end

  always_comb begin
    ack_status_o                                = '0;
    ack_status_o[AckArmed]                      = ack_armed_q;
    ack_status_o[AckRefusedArm:AckRefusedCause] = refused_q;
  end

  // enable pair
  logic enable_wait_q;
  logic enable_wait_d;
  logic out_enable_q;
  logic out_enable_n_q;
  logic out_enable_d;

  // After a release the outputs stay off until a frame without the trip flag has ended, so
  // the output module never re-energizes from a frame sent before the release.
  always_comb begin
    enable_wait_d = enable_wait_q;
    out_enable_d  = out_enable_q;
    if (any_cause || tripped_q) begin
      enable_wait_d = 1'b0;
      out_enable_d  = 1'b0;
    end
    if (release_ack) begin
      enable_wait_d = 1'b1;
    end else if (enable_wait_q && frame_end_i && !frame_end_tripflag_i && !any_cause) begin
      enable_wait_d = 1'b0;
      out_enable_d  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_wait_q  <= 1'b0;
      out_enable_q   <= 1'b0;
      out_enable_n_q <= 1'b1;
    end else begin
      enable_wait_q  <= enable_wait_d;
      out_enable_q   <= out_enable_d;
      out_enable_n_q <= !out_enable_d;
    end
  end

  // maintenance mode
  logic maint_q;
  logic maint_armed_q;
  logic [31:0] maint_timer_q;
  logic maint_toggle;

  assign maint_toggle = maint_confirm_i && maint_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_q       <= 1'b0;
      maint_armed_q <= 1'b0;
      maint_timer_q <= '0;
    end else begin
      if (maint_toggle) begin
        maint_q <= !maint_q;
      end
      if (maint_arm_i) begin
        maint_armed_q <= ack_window_i != '0;
        maint_timer_q <= ack_window_i;
      end else if (maint_armed_q) begin
        maint_timer_q <= maint_timer_q - 1'b1;
        if (maint_confirm_i || maint_timer_q == 32'd1) begin
          maint_armed_q <= 1'b0;
        end
      end
    end
  end

  // event queue
  logic ev_trip_q;
  logic ev_clear_q;
  logic ev_refuse_q;
  logic [NumTripCauses-1:0] ev_causes_q;
  logic [AckRefusedArm:AckRefusedCause] ev_refusal_q;
  logic ev_trip_d;
  logic ev_clear_d;
  logic ev_refuse_d;
  logic event_valid_q;
  logic event_valid_d;
  event_req_t event_q;
  event_req_t event_d;

  always_comb begin
    ev_trip_d     = ev_trip_q || ((present & ~latched_q) != '0);
    ev_clear_d    = ev_clear_q || release_ack;
    ev_refuse_d   = ev_refuse_q || refuse_ack;
    event_valid_d = 1'b0;
    event_d       = '0;
    if (ev_trip_q) begin
      event_valid_d = 1'b1;
      event_d.etype = EV_TRIP;
      event_d.data  = 32'(ev_causes_q);
      ev_trip_d     = (present & ~latched_q) != '0;
    end else if (ev_clear_q) begin
      event_valid_d = 1'b1;
      event_d.etype = EV_TRIP_CLEAR;
      ev_clear_d    = release_ack;
    end else if (ev_refuse_q) begin
      event_valid_d = 1'b1;
      event_d.etype = EV_ACK_REFUSE;
      event_d.data  = 32'({ev_refusal_q, 1'b0});
      ev_refuse_d   = refuse_ack;
    end
  end

  // The reset trip is reported like any other.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_trip_q     <= 1'b1;
      ev_clear_q    <= 1'b0;
      ev_refuse_q   <= 1'b0;
      ev_causes_q   <= ResetCauses;
      ev_refusal_q  <= '0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      ev_trip_q     <= ev_trip_d;
      ev_clear_q    <= ev_clear_d;
      ev_refuse_q   <= ev_refuse_d;
      event_valid_q <= event_valid_d;
      event_q       <= event_d;
      if ((present & ~latched_q) != '0) begin
        ev_causes_q <= present & ~latched_q;
      end
      if (refuse_ack) begin
        ev_refusal_q <= refused_d;
      end
    end
  end

  assign tripped_o      = tripped_q;
  assign trip_new_o     = trip_new_q;
  assign out_enable_o   = out_enable_q;
  assign out_enable_n_o = out_enable_n_q;
  assign trip_latched_o = latched_q;
  assign trip_present_o = present;
  assign maintenance_o  = maint_q;
  assign ack_refused_o  = ack_refused_q;
  assign event_valid_o  = event_valid_q;
  assign event_o        = event_q;

  `ERY_ASSERT(EnablePair_A, out_enable_o == !out_enable_n_o, clk_i, rst_ni)
  `ERY_ASSERT(CauseDisables_A, cause_i != '0 |-> ##2 !out_enable_o, clk_i, rst_ni)
  `ERY_ASSERT(CauseDisablesNext_A, any_cause |=> !out_enable_o && tripped_o, clk_i, rst_ni)
  `ERY_ASSERT(TrippedDisabled_A, tripped_o |-> !out_enable_o, clk_i, rst_ni)
  `ERY_ASSERT(TrippedMatchesLatch_A, tripped_o == (trip_latched_o != '0), clk_i, rst_ni)
  `ERY_ASSERT(ReleaseNeedsFrame_A, release_ack |-> trip_frame_accepted_i && ack_armed_q, clk_i,
              rst_ni)
  `ERY_ASSERT(OneAckStep_A, !(ack_arm_i && ack_confirm_i), clk_i, rst_ni)
  `ERY_ASSERT(OneMaintStep_A, !(maint_arm_i && maint_confirm_i), clk_i, rst_ni)
  `ERY_ASSERT(NewTripLatched_A, trip_new_o |-> tripped_o, clk_i, rst_ni)
  `ERY_ASSERT(RefusalShown_A, ack_refused_o |-> ack_status_o[AckRefusedArm:AckRefusedCause] != '0,
              clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(OutputsKnown_A, {tripped_o, trip_new_o, out_enable_o, out_enable_n_o,
                                     trip_latched_o, maintenance_o, ack_refused_o, event_valid_o},
                    clk_i, rst_ni)

endmodule
