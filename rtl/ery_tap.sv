`include "ery_assert.svh"

module ery_tap
  import ery_pkg::*;
(
    input  logic                        tck_i,
    input  logic                        trst_ni,
    input  logic                        sys_rst_ni,
    input  logic                        tms_i,
    input  logic                        tdi_i,
    output logic                        tdo_o,
    output logic                        tdo_oe_o,
    input  logic                        ks_flush_i,
    output logic                        tck_rst_no,
    output logic                        ks_rst_no,
    input  logic [         IvWidth-1:0] iv_i,
    input  logic                        iv_valid_i,
    input  logic                        ks_valid_i,
    output logic                        ks_ready_o,
    input  logic [TrivBitsPerClock-1:0] ks_data_i,
    input  logic                        ks_first_i,
    output logic                        stale_o,
    output logic                        acc_req_o,
    output logic                        acc_we_o,
    output logic [                15:0] acc_addr_o,
    output logic [       WordWidth-1:0] acc_wdata_o,
    input  logic                        acc_ack_i,
    input  logic                        res_we_i,
    input  logic [                15:0] res_addr_i,
    input  logic [       WordWidth-1:0] res_rdata_i,
    input  logic                        res_error_i,
    output logic                        drop_toggle_o
);

  localparam int unsigned IdcodeWidth = 32;
  localparam int unsigned GetivWidth = IvWidth + 1;
  localparam int unsigned PairsPerWord = TrivBitsPerClock / 2;
  localparam int unsigned PairCountWidth = $clog2(PairsPerWord + 1);
  localparam int unsigned KeyedCountWidth = $clog2(DiagDrWidth + 2);
  localparam logic [7:0] MarkIn = 8'hA5;
  localparam logic [7:0] MarkOut = 8'h5A;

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

  // keystream session on the TCK side
  typedef enum logic [1:0] {
    KS_WAIT,
    KS_ACTIVE,
    KS_DEAD,
    KS_STALE
  } ks_state_e;

  // resets
  logic tap_rst_n;
  logic tck_rst_n;
  logic tck_rst_in_n;
  logic ks_rst_n;
  logic ks_rst_in_n;

  ery_rst_sync u_tap_rst_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .rst_no(tap_rst_n)
  );

  // The session and handshake reset takes both reset pins with no flop in between, so the
  // power-up assertion of rst_ni clears its synchronizer whatever its start state and
  // without a TCK edge. Every reset derived from it below is then held asserted through
  // the first two TCK edges, which clear their own synchronizers.
  assign tck_rst_in_n = trst_ni & sys_rst_ni;

  ery_rst_sync u_tck_rst_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_in_n),
      .rst_no(tck_rst_n)
  );

  // The keystream side is also cleared asynchronously by the clk_i side at every IV change,
  // so no keystream of the old IV can be used once the flush has been asserted.
  assign ks_rst_in_n = tck_rst_n & ~ks_flush_i;

  ery_rst_sync u_ks_rst_sync (
      .clk_i (tck_i),
      .rst_ni(ks_rst_in_n),
      .rst_no(ks_rst_n)
  );

  assign tck_rst_no = tck_rst_n;
  assign ks_rst_no  = ks_rst_n;

  // controller
  tap_state_e tap_q;
  tap_state_e tap_d;

  always_comb begin
    tap_d = TAP_RESET;
    if (tms_i) begin
      unique case (tap_q)
        TAP_RESET, TAP_SELECT_IR: tap_d = TAP_RESET;
        TAP_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR: tap_d = TAP_SELECT_DR;
        TAP_SELECT_DR: tap_d = TAP_SELECT_IR;
        TAP_CAPTURE_DR, TAP_SHIFT_DR: tap_d = TAP_EXIT1_DR;
        TAP_EXIT1_DR, TAP_EXIT2_DR: tap_d = TAP_UPDATE_DR;
        TAP_PAUSE_DR: tap_d = TAP_EXIT2_DR;
        TAP_CAPTURE_IR, TAP_SHIFT_IR: tap_d = TAP_EXIT1_IR;
        TAP_EXIT1_IR, TAP_EXIT2_IR: tap_d = TAP_UPDATE_IR;
        TAP_PAUSE_IR: tap_d = TAP_EXIT2_IR;
        default: tap_d = TAP_RESET;
      endcase
    end else begin
      unique case (tap_q)
        TAP_RESET, TAP_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR: tap_d = TAP_IDLE;
        TAP_SELECT_DR: tap_d = TAP_CAPTURE_DR;
        TAP_CAPTURE_DR, TAP_SHIFT_DR, TAP_EXIT2_DR: tap_d = TAP_SHIFT_DR;
        TAP_EXIT1_DR, TAP_PAUSE_DR: tap_d = TAP_PAUSE_DR;
        TAP_SELECT_IR: tap_d = TAP_CAPTURE_IR;
        TAP_CAPTURE_IR, TAP_SHIFT_IR, TAP_EXIT2_IR: tap_d = TAP_SHIFT_IR;
        TAP_EXIT1_IR, TAP_PAUSE_IR: tap_d = TAP_PAUSE_IR;
        default: tap_d = TAP_RESET;
      endcase
    end
  end

  always_ff @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tap_q <= TAP_RESET;
    end else begin
      tap_q <= tap_d;
    end
  end

  logic reset_entry;
  logic capture_dr;
  logic shift_dr;
  logic update_dr;

  assign reset_entry = (tap_d == TAP_RESET) && (tap_q != TAP_RESET);
  assign capture_dr  = (tap_q == TAP_CAPTURE_DR);
  assign shift_dr    = (tap_q == TAP_SHIFT_DR);
  assign update_dr   = (tap_q == TAP_UPDATE_DR);

  // instruction register
  logic [TapIrWidth-1:0] ir_shift_q;
  logic [TapIrWidth-1:0] ir_q;
  logic sel_idcode;
  logic sel_getiv;
  logic sel_diag;

  always_ff @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ir_shift_q <= '0;
      ir_q       <= IR_IDCODE;
    end else begin
      unique case (tap_q)
        TAP_RESET:      ir_q <= IR_IDCODE;
        TAP_CAPTURE_IR: ir_shift_q <= TapIrWidth'(1);
        TAP_SHIFT_IR:   ir_shift_q <= {tdi_i, ir_shift_q[TapIrWidth-1:1]};
        TAP_UPDATE_IR:  ir_q <= ir_shift_q;
        default:        ;
      endcase
    end
  end

  assign sel_idcode = (ir_q == IR_IDCODE);
  assign sel_getiv  = (ir_q == IR_GETIV);
  assign sel_diag   = (ir_q == IR_DIAG);

  // keystream session
  ks_state_e ks_state_q;
  logic [TrivBitsPerClock-1:0] ks_word_q;
  logic [PairCountWidth-1:0] ks_left_q;
  logic iv_valid_sync;
  logic iv_shown;
  logic iv_seen_q;
  logic diag_shift;
  logic keyed;
  logic key_use;
  logic starve;
  logic pop_wait;
  logic pop_active;
  logic pop;

  ery_sync_bit u_iv_valid_sync (
      .clk_i (tck_i),
      .rst_ni(ks_rst_n),
      .d_i   (iv_valid_i),
      .q_o   (iv_valid_sync)
  );

  assign iv_shown = iv_valid_sync && (ks_state_q != KS_STALE);
  assign diag_shift = shift_dr && sel_diag;
  assign keyed = (ks_state_q == KS_ACTIVE) && (ks_left_q != '0);
  assign key_use = diag_shift && keyed;
  assign starve = diag_shift && !keyed;

  // Words of an old IV are discarded while waiting. The first word of the new IV is taken only
  // once GETIV has shown the IV, and never on the clock of a DIAG shift, so shift 0 of the
  // session is the first DIAG shift the tester makes after reading the IV.
  assign pop_wait = (ks_state_q == KS_WAIT) && !diag_shift && ks_valid_i &&
      (iv_seen_q || !ks_first_i);
  assign pop_active = (ks_state_q == KS_ACTIVE) && !starve &&
      ((ks_left_q == '0) || (key_use && (ks_left_q == PairCountWidth'(1))));
  assign ks_ready_o = (pop_wait || pop_active) && !reset_entry;
  assign pop = ks_ready_o && ks_valid_i;

  always_ff @(posedge tck_i or negedge ks_rst_n) begin
    if (!ks_rst_n) begin
      ks_state_q <= KS_WAIT;
      ks_word_q  <= '0;
      ks_left_q  <= '0;
    end else if (reset_entry) begin
      ks_state_q <= KS_STALE;
      ks_word_q  <= '0;
      ks_left_q  <= '0;
    end else begin
      unique case (ks_state_q)
        KS_WAIT: begin
          if (starve && iv_seen_q) begin
            ks_state_q <= KS_DEAD;
          end else if (pop && ks_first_i) begin
            ks_state_q <= KS_ACTIVE;
            ks_word_q  <= ks_data_i;
            ks_left_q  <= PairCountWidth'(PairsPerWord);
          end
        end
        KS_ACTIVE: begin
          if (starve) begin
            ks_state_q <= KS_DEAD;
            ks_word_q  <= '0;
          end else if (pop) begin
            ks_word_q <= ks_data_i;
            ks_left_q <= PairCountWidth'(PairsPerWord);
          end else if (key_use) begin
            ks_word_q <= ks_word_q >> 2;
            ks_left_q <= ks_left_q - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // iv shown by GETIV
  always_ff @(posedge tck_i or negedge ks_rst_n) begin
    if (!ks_rst_n) begin
      iv_seen_q <= 1'b0;
    end else if (capture_dr && sel_getiv && iv_shown) begin
      iv_seen_q <= 1'b1;
    end
  end

  // The stale flag for the clk_i side is a flop of its own, because a decode of the state
  // could glitch on the step from KS_ACTIVE to KS_DEAD, where both bits change.
  logic stale_q;

  always_ff @(posedge tck_i or negedge ks_rst_n) begin
    if (!ks_rst_n) begin
      stale_q <= 1'b0;
    end else if (reset_entry) begin
      stale_q <= 1'b1;
    end
  end

  assign stale_o = stale_q;

  // access handshake towards clk_i
  logic ack_sync;
  logic pending;
  logic req_q;
  logic last_invalid_q;

  ery_sync_bit #(
      .ResetValue(1'b1)
  ) u_ack_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_n),
      .d_i   (acc_ack_i),
      .q_o   (ack_sync)
  );

  assign pending = req_q || ack_sync;

  // DIAG register
  logic [DiagDrWidth-1:0] diag_q;
  logic [DiagDrWidth-1:0] diag_capture;
  logic [KeyedCountWidth-1:0] keyed_count_q;
  logic scan_bad_q;
  logic access_ok;
  logic update_diag;
  logic pass_on;
  diag_status_e status;

  always_comb begin
    if (pending) begin
      status = DS_PENDING;
    end else if (last_invalid_q) begin
      status = DS_INVALID;
    end else if (res_error_i) begin
      status = DS_ERROR;
    end else begin
      status = DS_DONE;
    end
  end

  // The result registers belong to clk_i and are read only while no access is pending,
  // because they change only during an access.
  assign diag_capture = {
    MarkOut, 5'b0, status, pending ? {1'b0, 16'b0, 32'b0} : {res_we_i, res_addr_i, res_rdata_i}
  };

  assign access_ok = (keyed_count_q == KeyedCountWidth'(DiagDrWidth)) && !scan_bad_q &&
      (diag_q[63:56] == MarkIn) && (diag_q[55:49] == '0);
  assign update_diag = update_dr && sel_diag;
  assign pass_on = update_diag && access_ok && !pending;

  always_ff @(posedge tck_i or negedge ks_rst_n) begin
    if (!ks_rst_n) begin
      diag_q         <= '0;
      keyed_count_q  <= '0;
      scan_bad_q     <= 1'b0;
      last_invalid_q <= 1'b0;
    end else begin
      if (capture_dr && sel_diag) begin
        diag_q        <= diag_capture;
        keyed_count_q <= '0;
        scan_bad_q    <= 1'b0;
      end else if (diag_shift) begin
        diag_q <= {keyed && (tdi_i ^ ks_word_q[0]), diag_q[DiagDrWidth-1:1]};
        if (!keyed) begin
          scan_bad_q <= 1'b1;
        end else if (keyed_count_q != '1) begin
          keyed_count_q <= keyed_count_q + 1'b1;
        end
      end

      // a scan dropped because an access is pending leaves that access's status to be read
      if (update_diag && !pending) begin
        last_invalid_q <= !access_ok;
      end
    end
  end

  // access request, cleared by the TCK-side reset and never by a keystream flush
  always_ff @(posedge tck_i or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      req_q <= 1'b0;
    end else if (pass_on) begin
      req_q <= 1'b1;
    end else if (ack_sync) begin
      req_q <= 1'b0;
    end
  end

  // Access fields are data with no reset, held from the update until the next access is
  // passed on. The clk_i side may still be taking them when a TCK-side reset arrives.
  logic acc_we_q;
  logic [15:0] acc_addr_q;
  logic [WordWidth-1:0] acc_wdata_q;

  always_ff @(posedge tck_i) begin
    if (pass_on) begin
      acc_we_q    <= diag_q[48];
      acc_addr_q  <= diag_q[47:32];
      acc_wdata_q <= diag_q[31:0];
    end
  end

  assign acc_req_o   = req_q;
  assign acc_we_o    = acc_we_q;
  assign acc_addr_o  = acc_addr_q;
  assign acc_wdata_o = acc_wdata_q;

  // dropped updates, counted on the clk_i side
  logic drop_toggle_q;

  always_ff @(posedge tck_i or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      drop_toggle_q <= 1'b0;
    end else if (update_diag && !pass_on) begin
      drop_toggle_q <= !drop_toggle_q;
    end
  end

  assign drop_toggle_o = drop_toggle_q;

  // IDCODE, GETIV and BYPASS share one register
  logic [GetivWidth-1:0] dr_q;

  always_ff @(posedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      dr_q <= '0;
    end else if (capture_dr) begin
      if (sel_idcode) begin
        dr_q <= GetivWidth'(TapIdcode);
      end else if (sel_getiv) begin
        dr_q <= {iv_shown, iv_shown ? iv_i : '0};
      end else begin
        dr_q <= '0;
      end
    end else if (shift_dr) begin
      if (sel_idcode) begin
        dr_q <= GetivWidth'({tdi_i, dr_q[IdcodeWidth-1:1]});
      end else if (sel_getiv) begin
        dr_q <= {tdi_i, dr_q[GetivWidth-1:1]};
      end else begin
        dr_q <= GetivWidth'(tdi_i);
      end
    end
  end

  // TDO on the falling edge
  logic tdo_q;
  logic tdo_oe_q;
  logic tdo_diag_sel_q;
  logic tdo_diag_q;

  always_ff @(negedge tck_i or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo_q          <= 1'b0;
      tdo_oe_q       <= 1'b0;
      tdo_diag_sel_q <= 1'b0;
    end else begin
      tdo_oe_q       <= (tap_q == TAP_SHIFT_IR) || shift_dr;
      tdo_diag_sel_q <= shift_dr && sel_diag;
      if (tap_q == TAP_SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (shift_dr) begin
        tdo_q <= dr_q[0];
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  // The enciphered bit is cleared with the keystream side, so a flush or a system reset
  // between two shifts turns TDO to 0 at once.
  always_ff @(negedge tck_i or negedge ks_rst_n) begin
    if (!ks_rst_n) begin
      tdo_diag_q <= 1'b0;
    end else begin
      tdo_diag_q <= keyed && (diag_q[0] ^ ks_word_q[1]);
    end
  end

  assign tdo_o    = tdo_diag_sel_q ? tdo_diag_q : tdo_q;
  assign tdo_oe_o = tdo_oe_q;

  // pair accounting: every word taken in a session yields exactly four pairs
`ifndef ERY_NO_SVA
  int unsigned words_taken_q;
  int unsigned pairs_used_q;

  always_ff @(posedge tck_i or negedge ks_rst_n) begin
    if (!ks_rst_n) begin
      words_taken_q <= 0;
      pairs_used_q  <= 0;
    end else if (reset_entry || (ks_state_q != KS_ACTIVE && ks_state_q != KS_WAIT)) begin
      words_taken_q <= 0;
      pairs_used_q  <= 0;
    end else begin
      if (pop && (ks_state_q == KS_ACTIVE || ks_first_i)) begin
        words_taken_q <= words_taken_q + 1;
      end
      if (key_use) begin
        pairs_used_q <= pairs_used_q + 1;
      end
    end
  end

  `ERY_ASSERT(
      PairAccounting_A,
      ks_state_q == KS_ACTIVE |-> pairs_used_q + 32'(ks_left_q) == PairsPerWord * words_taken_q,
      tck_i, ks_rst_n)
`endif

  // With TRST tied high the TAP reset is unknown until TCK has run twice, and so is the state.
  `ERY_ASSERT(TapStateKnown_A, tap_rst_n === 1'b1 |-> !$isunknown({tap_q, ir_q}), tck_i, tap_rst_n)
  `ERY_ASSERT(TmsKnown_A, tap_rst_n === 1'b1 |-> !$isunknown(tms_i), tck_i, tap_rst_n)
  `ERY_ASSERT(KeyedOnlyInSession_A, key_use |-> ks_state_q == KS_ACTIVE && ks_left_q != '0, tck_i,
              ks_rst_n)
  `ERY_ASSERT(StaleFlagRegistered_A, stale_q == (ks_state_q == KS_STALE), tck_i, ks_rst_n)
  `ERY_ASSERT(PopOnlyLive_A, pop |-> ks_state_q inside {KS_WAIT, KS_ACTIVE}, tck_i, ks_rst_n)
  `ERY_ASSERT(NoMarkInSession_A, pop && ks_state_q == KS_ACTIVE |-> !ks_first_i, tck_i, ks_rst_n)
  `ERY_ASSERT(WordKnown_A, ks_valid_i |-> !$isunknown({ks_data_i, ks_first_i}), tck_i, ks_rst_n)
  `ERY_ASSERT(ReqHeld_A, req_q && !ack_sync |=> req_q, tck_i, tck_rst_n)
  `ERY_ASSERT(ReqFieldsStable_A, req_q |=> $stable({acc_we_q, acc_addr_q, acc_wdata_q}), tck_i,
              tck_rst_n)
  `ERY_ASSERT(ReqOnlyWhenIdle_A, $rose(req_q) |-> $past(!ack_sync), tck_i, tck_rst_n)
  `ERY_ASSERT(FieldsHeldWhilePending_A, pending |=> $stable({acc_we_q, acc_addr_q, acc_wdata_q}),
              tck_i, tck_rst_n)
  // an entry to Test-Logic-Reset on the edge that releases the keystream side finds no session
  `ERY_ASSERT(NoSessionAfterTapReset_A, tap_q == TAP_RESET && $past(tap_q != TAP_RESET && ks_rst_n)
                                        |-> ks_state_q == KS_STALE, tck_i, ks_rst_n)
  `ERY_COVER(Underrun_C, ks_state_q == KS_ACTIVE && starve, tck_i, ks_rst_n)
  `ERY_COVER(UpdateWhilePending_C, update_diag && access_ok && pending, tck_i, ks_rst_n)

endmodule
