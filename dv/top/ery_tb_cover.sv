`include "ery_assert.svh"

module ery_tb_cover;

  import ery_pkg::*;

`ifndef ERY_NO_SVA

  logic clk;
  logic rst_n;

  assign clk   = tb_top.clk;
  assign rst_n = tb_top.u_dut.rst_n;

  // modes
  sys_mode_e mode;

  assign mode = tb_top.u_dut.health_a.mode;

  `ERY_COVER(Mode2oo4_C, mode == MODE_2OO4, clk, rst_n)
  `ERY_COVER(Mode2oo3_C, mode == MODE_2OO3, clk, rst_n)
  `ERY_COVER(Mode1oo2_C, mode == MODE_1OO2, clk, rst_n)
  `ERY_COVER(Mode1oo1_C, mode == MODE_1OO1, clk, rst_n)
  `ERY_COVER(ModeNone_C, mode == MODE_NONE, clk, rst_n)

  // channel state transitions, on any channel
  chan_state_e [NumChan-1:0] state;
  chan_state_e [NumChan-1:0] state_q;
  logic [CH_PROBATION:0][CH_PROBATION:0] moved;

  assign state = tb_top.u_dut.health_a.state;

  always_ff @(posedge clk) state_q <= state;

  always_comb begin
    moved = '0;
    for (int c = 0; c < NumChan; c++) begin
      if (state_q[c] != state[c]) begin
        moved[state_q[c]][state[c]] = 1'b1;
      end
    end
  end

  `ERY_COVER(ActiveToSuspect_C, moved[CH_ACTIVE][CH_SUSPECT], clk, rst_n)
  `ERY_COVER(ActiveToIsolated_C, moved[CH_ACTIVE][CH_ISOLATED], clk, rst_n)
  `ERY_COVER(ActiveToProbation_C, moved[CH_ACTIVE][CH_PROBATION], clk, rst_n)
  `ERY_COVER(SuspectToIsolated_C, moved[CH_SUSPECT][CH_ISOLATED], clk, rst_n)
  `ERY_COVER(SuspectToResync_C, moved[CH_SUSPECT][CH_RESYNC], clk, rst_n)
  `ERY_COVER(SuspectToProbation_C, moved[CH_SUSPECT][CH_PROBATION], clk, rst_n)
  `ERY_COVER(IsolatedToResync_C, moved[CH_ISOLATED][CH_RESYNC], clk, rst_n)
  `ERY_COVER(IsolatedToProbation_C, moved[CH_ISOLATED][CH_PROBATION], clk, rst_n)
  `ERY_COVER(ResyncToProbation_C, moved[CH_RESYNC][CH_PROBATION], clk, rst_n)
  `ERY_COVER(ResyncToIsolated_C, moved[CH_RESYNC][CH_ISOLATED], clk, rst_n)
  `ERY_COVER(ProbationToActive_C, moved[CH_PROBATION][CH_ACTIVE], clk, rst_n)
  `ERY_COVER(ProbationToIsolated_C, moved[CH_PROBATION][CH_ISOLATED], clk, rst_n)

  // resync result codes, from the EV_RESYNC record of every ended resync
  logic resync_ended;
  resync_code_e resync_code;

  assign resync_ended = tb_top.u_dut.resync_event_valid &&
      tb_top.u_dut.resync_event.etype == EV_RESYNC;
  assign resync_code = resync_code_e'(tb_top.u_dut.resync_event.data[3:0]);

  `ERY_COVER(ResyncCommit_C, resync_ended && resync_code == RS_COMMIT, clk, rst_n)
  `ERY_COVER(ResyncDonor_C, resync_ended && resync_code == RS_DONOR, clk, rst_n)
  `ERY_COVER(ResyncTimeout_C, resync_ended && resync_code == RS_TIMEOUT, clk, rst_n)
  `ERY_COVER(ResyncChunkCrc_C, resync_ended && resync_code == RS_CHUNK_CRC, clk, rst_n)
  `ERY_COVER(ResyncChunkIndex_C, resync_ended && resync_code == RS_CHUNK_INDEX, clk, rst_n)
  `ERY_COVER(ResyncChunkCredit_C, resync_ended && resync_code == RS_CHUNK_CREDIT, clk, rst_n)
  `ERY_COVER(ResyncPairHash_C, resync_ended && resync_code == RS_PAIR_HASH, clk, rst_n)
  `ERY_COVER(ResyncMismatch_C, resync_ended && resync_code == RS_MISMATCH, clk, rst_n)
  `ERY_COVER(ResyncPairLost_C, resync_ended && resync_code == RS_PAIR_LOST, clk, rst_n)
  `ERY_COVER(ResyncIsolate_C, resync_ended && resync_code == RS_ISOLATE, clk, rst_n)
  `ERY_COVER(ResyncBufferEcc_C, resync_ended && resync_code == RS_BUFFER_ECC, clk, rst_n)

  // trip causes, each newly latched
  logic [NumTripCauses-1:0] cause_new;

  assign cause_new = tb_top.u_dut.u_safe_state.present & ~tb_top.u_dut.u_safe_state.latched_q;

  `ERY_COVER(TripNoVoter_C, cause_new[TC_NO_VOTER], clk, rst_n)
  `ERY_COVER(TripDegraded_C, cause_new[TC_DEGRADED], clk, rst_n)
  `ERY_COVER(TripHashSplit_C, cause_new[TC_HASH_SPLIT], clk, rst_n)
  `ERY_COVER(TripWatchdog_C, cause_new[TC_WATCHDOG], clk, rst_n)
  `ERY_COVER(TripDup_C, cause_new[TC_DUP], clk, rst_n)
  `ERY_COVER(TripEcc_C, cause_new[TC_ECC], clk, rst_n)
  `ERY_COVER(TripCfgCrc_C, cause_new[TC_CFG_CRC], clk, rst_n)
  `ERY_COVER(TripSoftware_C, cause_new[TC_SOFTWARE], clk, rst_n)

  // TC_RESET is latched by the reset itself and never becomes present later
  `ERY_COVER(TripReset_C, tb_top.u_dut.u_safe_state.latched_q[TC_RESET], clk, rst_n)

  // event recorder
  logic ring_write;
  logic ring_last;

  assign ring_write = tb_top.u_dut.u_soe.ring_write;
  assign ring_last  = tb_top.u_dut.u_soe.ring_wr_q == '1;

  `ERY_COVER(RingWrap_C, ring_write && ring_last, clk, rst_n)
  `ERY_COVER(RingOverwrite_C, tb_top.u_dut.u_soe.overwrite, clk, rst_n)
  `ERY_COVER(RingFreeze_C, tb_top.u_dut.u_soe.freeze_now, clk, rst_n)
  `ERY_COVER(RingDropFrozen_C, tb_top.u_dut.u_soe.ring_drop, clk, rst_n)
  `ERY_COVER(IntakeOverflow_C, tb_top.u_dut.u_soe.intake_drop != '0, clk, rst_n)

  // diagnostics jobs
  logic job_start;
  job_type_e job_type;
  job_report_t job_report;

  assign job_start  = tb_top.u_dut.u_diag_sched.start_q;
  assign job_type   = tb_top.u_dut.exec_entry.jtype;
  assign job_report = tb_top.u_dut.job_report;

  `ERY_COVER(JobPulse_C, job_start && job_type == JOB_PULSE, clk, rst_n)
  `ERY_COVER(JobSelftest_C, job_start && job_type == JOB_SELFTEST, clk, rst_n)
  `ERY_COVER(JobMarch_C, job_start && job_type == JOB_MARCH, clk, rst_n)
  `ERY_COVER(JobCfgCrc_C, job_start && job_type == JOB_CFG_CRC, clk, rst_n)
  `ERY_COVER(JobLoopback_C, job_start && job_type == JOB_LOOPBACK, clk, rst_n)
  `ERY_COVER(JobOverrun_C, job_report.valid && job_report.result == JR_OVERRUN, clk, rst_n)

  // safety peer link
  peer_state_e peer_state;
  peer_state_e peer_next;
  logic peer_entry;
  logic peer_invalid;
  peer_reason_e peer_reason;
  logic peer_vote_start;
  logic peer_vote_start_q;
  logic [PeerCrossWords-1:0][31:0] peer_held;
  logic [PeerCrossWords-1:0][31:0] peer_newest;

  assign peer_state      = tb_top.u_dut.u_peer_link.state;
  assign peer_next       = tb_top.u_dut.u_peer_link.state_next;
  assign peer_entry      = tb_top.u_dut.u_peer_link.startup_entry;
  assign peer_invalid    = tb_top.u_dut.u_peer_link.take_invalid;
  assign peer_reason     = tb_top.u_dut.u_peer_link.check_reason;
  assign peer_vote_start = tb_top.u_dut.u_peer_link.vote_start_i;
  assign peer_held       = tb_top.u_dut.u_peer_link.held_q;
  assign peer_newest     = tb_top.u_dut.u_peer_link.newest_q;

  always_ff @(posedge clk) peer_vote_start_q <= peer_vote_start;

  `ERY_COVER(PeerDisabled_C, peer_state == PEER_DISABLED, clk, rst_n)
  `ERY_COVER(PeerStartup_C, peer_state == PEER_STARTUP, clk, rst_n)
  `ERY_COVER(PeerOk_C, peer_state == PEER_OK, clk, rst_n)
  `ERY_COVER(PeerFailed_C, peer_state == PEER_FAILED, clk, rst_n)

  `ERY_COVER(PeerDisabledToStartup_C, peer_state == PEER_DISABLED && peer_next == PEER_STARTUP, clk, rst_n)
  `ERY_COVER(PeerStartupToOk_C, peer_state == PEER_STARTUP && peer_next == PEER_OK, clk, rst_n)
  `ERY_COVER(PeerStartupToFailed_C, peer_state == PEER_STARTUP && peer_next == PEER_FAILED, clk, rst_n)
  `ERY_COVER(PeerOkToFailed_C, peer_state == PEER_OK && peer_next == PEER_FAILED, clk, rst_n)
  `ERY_COVER(PeerFailedToStartup_C, peer_state == PEER_FAILED && peer_next == PEER_STARTUP, clk, rst_n)
  `ERY_COVER(PeerOkToStartup_C, peer_state == PEER_OK && peer_next == PEER_STARTUP, clk, rst_n)
  `ERY_COVER(PeerStartupAgain_C, peer_state == PEER_STARTUP && peer_entry, clk, rst_n)
  `ERY_COVER(PeerStartupToDisabled_C, peer_state == PEER_STARTUP && peer_next == PEER_DISABLED, clk, rst_n)
  `ERY_COVER(PeerOkToDisabled_C, peer_state == PEER_OK && peer_next == PEER_DISABLED, clk, rst_n)
  `ERY_COVER(PeerFailedToDisabled_C, peer_state == PEER_FAILED && peer_next == PEER_DISABLED, clk, rst_n)

  `ERY_COVER(PeerShort_C, peer_invalid && peer_reason == PR_SHORT, clk, rst_n)
  `ERY_COVER(PeerLong_C, peer_invalid && peer_reason == PR_LONG, clk, rst_n)
  `ERY_COVER(PeerCrc_C, peer_invalid && peer_reason == PR_CRC, clk, rst_n)
  `ERY_COVER(PeerType_C, peer_invalid && peer_reason == PR_TYPE, clk, rst_n)
  `ERY_COVER(PeerSequence_C, peer_invalid && peer_reason == PR_SEQUENCE, clk, rst_n)
  `ERY_COVER(PeerExpiry_C, tb_top.u_dut.u_peer_link.expiry, clk, rst_n)

  `ERY_COVER(PeerEchoRestart_C, tb_top.u_dut.u_peer_link.u_state.echo_restart, clk, rst_n)
  `ERY_COVER(PeerRelearn_C, tb_top.u_dut.u_peer_link.take_valid && tb_top.u_dut.u_peer_link.u_state.relearn_q &&
             tb_top.u_dut.u_peer_link.rx_seq != tb_top.u_dut.u_peer_link.seq + 32'd1, clk, rst_n)
  `ERY_COVER(PeerRestartCommand_C, tb_top.u_dut.u_peer_link.u_state.restart_taken, clk, rst_n)
  `ERY_COVER(PeerAutoRestart_C, tb_top.u_dut.u_peer_link.u_state.auto_restart, clk, rst_n)
  `ERY_COVER(PeerTripOnLoss_C, tb_top.u_dut.u_peer_link.trip_o, clk, rst_n)
  `ERY_COVER(PeerTxReplaced_C, tb_top.u_dut.u_peer_link.u_tx.replace, clk, rst_n)

  // a zero of an older telegram still in the held word when the pass samples it
  `ERY_COVER(PeerHeldCatch_C, peer_vote_start && peer_state == PEER_OK &&
             ((peer_newest[0] & ~peer_held[0]) | (peer_newest[1] & ~peer_held[1])) != '0, clk, rst_n)

  // the last beat of a telegram on the vote start clock
  `ERY_COVER(PeerVoteStartEdge_C, peer_vote_start_q && tb_top.u_dut.u_peer_link.take_held, clk, rst_n)

  // TAP states and instructions, followed from the port pins
  typedef enum logic [3:0] {
    TAP_RESET,
    TAP_IDLE,
    TAP_SELECT_DR,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_e;

  logic tck;
  logic tms;
  logic tdi;
  logic tck_rst_n;
  tap_state_e tap_q;
  tap_state_e tap_d;
  logic [TapIrWidth-1:0] ir_shift_q;
  logic [TapIrWidth-1:0] ir_q;

  assign tck = tb_top.tck;
  assign tms = tb_top.tms;
  assign tdi = tb_top.tdi;

  // The TAP keeps its state through a system reset, so the follower is reset by trst_ni alone
  // and leaves reset on the second TCK edge, as the block does. With trst_ni high from
  // power-up the TAP may start in any state, and the points count only once five TMS ones
  // have brought both to Test-Logic-Reset.
  logic trst_n;
  logic [1:0] trst_sync_q;
  int unsigned tms_ones = 0;
  bit in_step = 1'b0;
  logic follow_n;

  assign trst_n = tb_top.trst_n;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      trst_sync_q <= '0;
    end else begin
      trst_sync_q <= {trst_sync_q[0], 1'b1};
    end
  end

  assign tck_rst_n = trst_sync_q[1];

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      in_step = 1'b1;
    end else begin
      tms_ones = tms ? tms_ones + 1 : 0;
      if (tms_ones >= 5) in_step = 1'b1;
    end
  end

  assign follow_n = tck_rst_n && in_step;

  always_comb begin
    unique case (tap_q)
      TAP_RESET:      tap_d = tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       tap_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  tap_d = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: tap_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   tap_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   tap_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   tap_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   tap_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  tap_d = tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  tap_d = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: tap_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   tap_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   tap_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   tap_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   tap_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        tap_d = tms ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tap_q      <= TAP_RESET;
      ir_shift_q <= '0;
      ir_q       <= IR_IDCODE;
    end else begin
      tap_q <= tap_d;
      if (tap_q == TAP_CAPTURE_IR) begin
        ir_shift_q <= TapIrWidth'(1);
      end else if (tap_q == TAP_SHIFT_IR) begin
        ir_shift_q <= {tdi, ir_shift_q[TapIrWidth-1:1]};
      end
      if (tap_q == TAP_UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end else if (tap_q == TAP_RESET) begin
        ir_q <= IR_IDCODE;
      end
    end
  end

  `ERY_COVER(TapReset_C, tap_q == TAP_RESET, tck, follow_n)
  `ERY_COVER(TapIdle_C, tap_q == TAP_IDLE, tck, follow_n)
  `ERY_COVER(TapSelectDr_C, tap_q == TAP_SELECT_DR, tck, follow_n)
  `ERY_COVER(TapCaptureDr_C, tap_q == TAP_CAPTURE_DR, tck, follow_n)
  `ERY_COVER(TapShiftDr_C, tap_q == TAP_SHIFT_DR, tck, follow_n)
  `ERY_COVER(TapExit1Dr_C, tap_q == TAP_EXIT1_DR, tck, follow_n)
  `ERY_COVER(TapPauseDr_C, tap_q == TAP_PAUSE_DR, tck, follow_n)
  `ERY_COVER(TapExit2Dr_C, tap_q == TAP_EXIT2_DR, tck, follow_n)
  `ERY_COVER(TapUpdateDr_C, tap_q == TAP_UPDATE_DR, tck, follow_n)
  `ERY_COVER(TapSelectIr_C, tap_q == TAP_SELECT_IR, tck, follow_n)
  `ERY_COVER(TapCaptureIr_C, tap_q == TAP_CAPTURE_IR, tck, follow_n)
  `ERY_COVER(TapShiftIr_C, tap_q == TAP_SHIFT_IR, tck, follow_n)
  `ERY_COVER(TapExit1Ir_C, tap_q == TAP_EXIT1_IR, tck, follow_n)
  `ERY_COVER(TapPauseIr_C, tap_q == TAP_PAUSE_IR, tck, follow_n)
  `ERY_COVER(TapExit2Ir_C, tap_q == TAP_EXIT2_IR, tck, follow_n)
  `ERY_COVER(TapUpdateIr_C, tap_q == TAP_UPDATE_IR, tck, follow_n)

  // a data register scan under each instruction; every other code selects BYPASS
  logic dr_shift;

  assign dr_shift = tap_q == TAP_SHIFT_DR;

  `ERY_COVER(InstrIdcode_C, dr_shift && ir_q == IR_IDCODE, tck, follow_n)
  `ERY_COVER(InstrGetiv_C, dr_shift && ir_q == IR_GETIV, tck, follow_n)
  `ERY_COVER(InstrDiag_C, dr_shift && ir_q == IR_DIAG, tck, follow_n)
  `ERY_COVER(InstrBypass_C, dr_shift && ir_q == IR_BYPASS, tck, follow_n)
  `ERY_COVER(InstrOther_C, dr_shift && !(ir_q inside {IR_IDCODE, IR_GETIV, IR_DIAG, IR_BYPASS}),
             tck, follow_n)

`endif

endmodule
