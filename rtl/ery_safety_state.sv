`include "ery_assert.svh"

module ery_safety_state
  import ery_pkg::*;
#(
    parameter int unsigned WdogWidth = PeerWdogWidth,
    // Keep the link up through invalid telegrams and sequence gaps, which are only counted,
    // so that it fails on a watchdog expiry alone.
    parameter bit          Tolerant  = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic         [31:0]          tx_id_i,
    input  logic         [31:0]          rx_id_i,
    input  logic                         auto_restart_i,
    input  logic                         restart_point_i,
    input  logic                         restart_i,
    input  logic         [7:0]           startup_count_i,
    input  logic         [WdogWidth-1:0] wdog_i,
    input  logic                         us_tick_i,
    input  logic                         rx_done_i,
    input  peer_reason_e                 rx_reason_i,
    input  logic         [31:0]          rx_seq_i,
    input  logic         [31:0]          rx_echo_i,
    input  logic         [7:0]           rx_epoch_i,
    input  logic                         tx_load_i,
    input  logic         [31:0]          tx_load_seq_i,
    input  logic                         mirror_load_i,
    input  peer_mirror_t                 mirror_i,
    output peer_state_e                  state_o,
    output peer_state_e                  state_next_o,
    output logic                         enable_event_o,
    output logic                         disable_event_o,
    output logic                         startup_entry_o,
    output logic                         relink_o,
    output logic                         take_valid_o,
    output logic                         take_invalid_o,
    output logic                         take_acting_o,
    output logic                         gap_o,
    output peer_reason_e                 reason_o,
    output logic                         expiry_o,
    output peer_reason_e                 fault_reason_o,
    output logic         [31:0]          seq_o,
    output logic         [31:0]          echo_o,
    output logic         [7:0]           run_o,
    output logic                         refused_o,
    output peer_reason_e                 last_reason_o,
    output logic                         mark_valid_o,
    output logic         [31:0]          mark_seq_o,
    output logic         [WdogWidth-1:0] wdog_count_o
);

  peer_state_e state_q, state_d;

  // configuration events

  logic        enabled_q;
  logic [31:0] tx_id_q;
  logic [31:0] rx_id_q;
  logic        enable_event;
  logic        disable_event;
  logic        id_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      tx_id_q   <= '0;
      rx_id_q   <= '0;
    end else begin
      enabled_q <= enable_i;
      tx_id_q   <= tx_id_i;
      rx_id_q   <= rx_id_i;
    end
  end

  assign enable_event  = enable_i && !enabled_q;
  assign disable_event = !enable_i && enabled_q;
  assign id_event      = enable_i && enabled_q && (tx_id_i != tx_id_q || rx_id_i != rx_id_q);

  // restart

  logic restart_taken;
  logic restart_refused;
  logic auto_restart;
  logic startup_entry;
  logic relink;

  assign restart_taken   = restart_i && state_q == PEER_FAILED;
  assign restart_refused = restart_i && state_q != PEER_FAILED;
  assign auto_restart    = restart_point_i && auto_restart_i && state_q == PEER_FAILED;
  assign startup_entry   = !disable_event &&
      (enable_event || id_event || restart_taken || auto_restart);

  // telegrams that started before relink are dropped without a count
  assign relink = enable_event || disable_event || startup_entry;

  // mirror load, which a configuration event or restart on the same clock overrides

  logic        load;
  peer_state_e load_state;
  logic        unused_mirror;

  assign load       = mirror_load_i && enabled_q && !disable_event && !startup_entry;
  assign load_state = peer_state_e'(mirror_i.state == PEER_DISABLED ? PEER_STARTUP :
                                    mirror_i.state);

  assign unused_mirror = ^{mirror_i.held, mirror_i.next_seq};

  // sender epoch

  // A link without an epoch ties rx_epoch_i to 0, so every telegram is of the same epoch
  // and the checks below are those of the sequence alone.
  logic       relearn_q;
  logic [7:0] epoch_q;
  logic [7:0] epoch_step;
  logic       epoch_higher;
  logic       stale;
  logic       offered;

  assign epoch_step   = rx_epoch_i - epoch_q;
  assign epoch_higher = epoch_step != '0 && !epoch_step[7];
  assign offered      = rx_done_i && !relink && state_q != PEER_DISABLED;
  assign stale        = rx_reason_i == PR_NONE && !relearn_q && epoch_step[7];

  // sequence check

  logic [31:0]  seq_q;
  peer_reason_e check_reason;
  logic         seq_gap;
  logic         decided;
  logic         take_gap;
  logic         take_valid;
  logic         take_invalid;

  assign seq_gap = !relearn_q && !epoch_higher && rx_seq_i != seq_q + 32'd1;

  always_comb begin
    if (rx_reason_i != PR_NONE) begin
      check_reason = rx_reason_i;
    end else if (seq_gap) begin
      check_reason = PR_SEQUENCE;
    end else begin
      check_reason = PR_NONE;
    end
  end

  // a tolerant link takes the telegram after a gap and relearns its sequence from it
  assign decided      = offered && !stale;
  assign take_gap     = Tolerant && decided && rx_reason_i == PR_NONE && seq_gap;
  assign take_valid   = decided && (check_reason == PR_NONE || take_gap);
  assign take_invalid = decided && check_reason != PR_NONE && !take_gap;

  // round-trip watchdog

  logic [WdogWidth-1:0] wdog_count_q;
  logic                 mark_valid_q;
  logic [31:0]          mark_seq_q;
  logic                 echo_seen_q;
  logic                 expiry;
  logic                 echo_restart;
  logic                 wdog_restart;

  assign expiry = state_q != PEER_DISABLED && !disable_event && !startup_entry && !load &&
      us_tick_i && {1'b0, wdog_count_q} + 1'b1 >= {1'b0, wdog_i};
  assign echo_restart = take_valid && mark_valid_q && rx_echo_i - mark_seq_q < 32'h8000_0000;
  assign wdog_restart = startup_entry || expiry || echo_restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_count_q <= '0;
      mark_valid_q <= 1'b0;
      mark_seq_q   <= '0;
      echo_seen_q  <= 1'b0;
    end else begin
      if (disable_event || (state_q == PEER_DISABLED && !startup_entry)) begin
        wdog_count_q <= '0;
        mark_valid_q <= 1'b0;
      end else if (load) begin
        wdog_count_q <= WdogWidth'(mirror_i.rt_count);
        mark_valid_q <= mirror_i.marked;
        mark_seq_q   <= mirror_i.mark_seq;
      end else if (wdog_restart) begin
        wdog_count_q <= '0;
        mark_valid_q <= tx_load_i;
        if (tx_load_i) mark_seq_q <= tx_load_seq_i;
      end else begin
        if (us_tick_i) wdog_count_q <= wdog_count_q + 1'b1;
        if (!mark_valid_q && tx_load_i) begin
          mark_valid_q <= 1'b1;
          mark_seq_q   <= tx_load_seq_i;
        end
      end
      if (startup_entry || load) begin
        echo_seen_q <= 1'b0;
      end else if (echo_restart) begin
        echo_seen_q <= 1'b1;
      end
    end
  end

  // link state

  logic [7:0]   run_q;
  logic [7:0]   run_next;
  logic         to_ok;
  logic         fault;
  peer_reason_e fault_reason;

  // on a tolerant link a gap starts the count of consecutive telegrams again
  assign run_next     = take_gap ? 8'd1 : (run_q != '1) ? run_q + 8'd1 : run_q;
  assign fault        = expiry || (take_invalid && !Tolerant);
  assign fault_reason = peer_reason_e'(expiry ? PR_WATCHDOG : check_reason);
  assign to_ok = take_valid && run_next >= startup_count_i && (echo_seen_q || echo_restart);

  always_comb begin
    state_d = state_q;
    if (disable_event) begin
      state_d = PEER_DISABLED;
    end else if (startup_entry) begin
      state_d = PEER_STARTUP;
    end else if (load) begin
      state_d = load_state;
    end else if (state_q == PEER_STARTUP || state_q == PEER_OK) begin
      if (fault) begin
        state_d = PEER_FAILED;
      end else if (state_q == PEER_STARTUP && to_ok) begin
        state_d = PEER_OK;
      end
    end
  end

  logic         refused_q;
  peer_reason_e last_reason_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PEER_DISABLED;
      relearn_q     <= 1'b1;
      seq_q         <= '0;
      epoch_q       <= '0;
      run_q         <= '0;
      refused_q     <= 1'b0;
      last_reason_q <= PR_NONE;
    end else begin
      state_q <= state_d;
      if (state_d == PEER_STARTUP && state_q != PEER_STARTUP ||
          state_d == PEER_FAILED && state_q != PEER_FAILED) begin
        relearn_q <= 1'b1;
      end else if (take_valid && state_q != PEER_FAILED) begin
        relearn_q <= 1'b0;
      end
      if (enable_event) begin
        seq_q   <= '0;
        epoch_q <= '0;
      end else if (take_valid) begin
        seq_q   <= rx_seq_i;
        epoch_q <= rx_epoch_i;
      end
      if (startup_entry || disable_event || (Tolerant && take_invalid)) begin
        run_q <= '0;
      end else if (take_valid && state_q != PEER_FAILED) begin
        run_q <= run_next;
      end
      if (restart_taken) begin
        refused_q <= 1'b0;
      end else if (restart_refused) begin
        refused_q <= 1'b1;
      end
      if (fault) begin
        last_reason_q <= fault_reason;
      end
    end
  end

  assign state_o         = state_q;
  assign state_next_o    = state_d;
  assign enable_event_o  = enable_event;
  assign disable_event_o = disable_event;
  assign startup_entry_o = startup_entry;
  assign relink_o        = relink;
  assign take_valid_o    = take_valid;
  assign take_invalid_o  = take_invalid;
  assign take_acting_o   = take_valid && (state_q == PEER_OK || state_d == PEER_OK);
  assign gap_o           = take_gap;
  assign reason_o        = check_reason;
  assign expiry_o        = expiry;
  assign fault_reason_o  = fault_reason;
  assign seq_o           = seq_q;
  assign echo_o          = enable_event ? '0 : seq_q;
  assign run_o           = run_q;
  assign refused_o       = refused_q;
  assign last_reason_o   = last_reason_q;
  assign mark_valid_o    = mark_valid_q;
  assign mark_seq_o      = mark_seq_q;
  assign wdog_count_o    = wdog_count_q;

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {rx_done_i, restart_i, restart_point_i, us_tick_i, tx_load_i},
                    clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(StateKnown_A, state_q, clk_i, rst_ni)
  `ERY_ASSERT(StateDisabledWhenOff_A, (state_q == PEER_DISABLED) == !enabled_q, clk_i, rst_ni)
  `ERY_ASSERT(OkNeedsEcho_A, state_q == PEER_STARTUP && state_d == PEER_OK && !load |->
                             echo_seen_q || echo_restart, clk_i, rst_ni)
  `ERY_ASSERT(OkOnlyFromStartup_A, state_d == PEER_OK && !load |->
                                   state_q inside {PEER_STARTUP, PEER_OK}, clk_i, rst_ni)
  `ERY_ASSERT(ActingIsValid_A, take_acting_o |-> take_valid, clk_i, rst_ni)
  `ERY_ASSERT(StaleNotDecided_A, offered && stale |-> !take_valid && !take_invalid, clk_i, rst_ni)
  `ERY_ASSERT(EpochOnlyRises_A, take_valid && !relearn_q |-> !epoch_step[7], clk_i, rst_ni)
  `ERY_ASSERT(LoadSetsState_A, load |=> state_q == $past(load_state), clk_i, rst_ni)
  `ERY_COVER(EchoRestart_C, echo_restart, clk_i, rst_ni)
  `ERY_COVER(Expiry_C, expiry, clk_i, rst_ni)
  `ERY_COVER(Load_C, load, clk_i, rst_ni)
  `ERY_COVER(EpochRelearn_C, take_valid && !relearn_q && epoch_higher, clk_i, rst_ni)
  `ERY_COVER(EpochDrop_C, offered && stale, clk_i, rst_ni)

  if (Tolerant) begin : gen_tolerant_checks
    `ERY_ASSERT(FailsOnExpiryOnly_A,
               state_d == PEER_FAILED && state_q != PEER_FAILED && !load |-> expiry, clk_i, rst_ni)
    `ERY_ASSERT(GapTaken_A, take_gap |-> take_valid && !take_invalid, clk_i, rst_ni)
    `ERY_COVER(GapTaken_C, take_gap && state_q == PEER_OK, clk_i, rst_ni)
  end

endmodule
