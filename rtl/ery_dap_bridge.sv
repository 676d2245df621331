`include "ery_assert.svh"

module ery_dap_bridge
  import ery_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [WordWidth-1:0] trng_data_i,
    input  logic                       trng_valid_i,
    output logic                       trng_ready_o,
    input  logic                       trng_health_ok_i,
    input  logic                       otp_key_valid_i,
    output logic                       triv_clear_o,
    output logic                       triv_load_o,
    input  logic                       triv_running_i,
    output logic                       ks_flush_o,
    output logic       [  IvWidth-1:0] iv_o,
    output logic                       iv_valid_o,
    input  logic                       trst_ni,
    input  logic                       tck_rst_ni,
    input  logic                       ks_rst_ni,
    input  logic                       stale_i,
    input  logic                       drop_toggle_i,
    input  logic                       acc_req_i,
    input  logic                       acc_we_i,
    input  logic       [         15:0] acc_addr_i,
    input  logic       [WordWidth-1:0] acc_wdata_i,
    output logic                       acc_ack_o,
    output logic                       res_we_o,
    output logic       [         15:0] res_addr_o,
    output logic       [WordWidth-1:0] res_rdata_o,
    output logic                       res_error_o,
    output logic                       dap_req_o,
    output logic                       dap_we_o,
    output logic       [         15:0] dap_addr_o,
    output logic       [WordWidth-1:0] dap_wdata_o,
    input  logic                       dap_gnt_i,
    input  logic                       dap_rvalid_i,
    input  logic       [WordWidth-1:0] dap_rdata_i,
    input  logic                       dap_err_i,
    input  logic       [          1:0] dap_err_reason_i,
    input  win_req_t                   win_req_i,
    output win_rsp_t                   win_rsp_o,
    output logic                       event_valid_o,
    output event_req_t                 event_o
);

  localparam int unsigned TrngWords = 3;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned FlushWait = 3;

  // port window indices
  localparam logic [WindowIndexWidth-1:0] IdxStatus = 'd0;
  localparam logic [WindowIndexWidth-1:0] IdxCount = 'd1;
  localparam logic [WindowIndexWidth-1:0] IdxIv = 'd2;
  localparam logic [WindowIndexWidth-1:0] IdxTrng = 'd3;

  typedef enum logic [2:0] {
    IV_FLUSH,
    IV_DRAW,
    IV_CHECK,
    IV_KEY,
    IV_READY
  } iv_state_e;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_REQ,
    ACC_WAIT,
    ACC_DONE
  } acc_state_e;

  typedef logic [CountWidth-1:0] count_t;

  function automatic count_t saturating_inc(count_t value, logic inc);
    return (inc && value != '1) ? value + 1'b1 : value;
  endfunction

  // TCK side levels
  logic tap_rst_sync_n;
  logic tck_rst_sync_n;
  logic ks_rst_sync_n;
  logic tap_in_reset;
  logic tap_in_reset_q;
  logic tck_in_reset;
  logic tck_in_reset_q;
  logic ks_in_reset;
  logic stale_sync;
  logic drop_sync;
  logic drop_delay_q;
  logic drop_prev_q;
  logic req_sync;

  // TRST is caught on this side, held until the second clock after its release and then
  // synchronized. The reset synchronizer of the TAP is not read, because with TRST tied high
  // and TCK stopped it keeps its power-up state.
  logic trst_caught_n;

  ery_rst_sync u_trst_rst_sync (
      .clk_i (clk_i),
      .rst_ni(trst_ni & rst_ni),
      .rst_no(trst_caught_n)
  );

  // The reset levels enter their synchronizers as they leave the reset synchronizers, with no
  // gate between, and are inverted behind them.
  ery_sync_bit u_trst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trst_caught_n),
      .q_o   (tap_rst_sync_n)
  );

  ery_sync_bit u_tck_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tck_rst_ni),
      .q_o   (tck_rst_sync_n)
  );

  ery_sync_bit u_ks_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ks_rst_ni),
      .q_o   (ks_rst_sync_n)
  );

  assign tap_in_reset = !tap_rst_sync_n;
  assign tck_in_reset = !tck_rst_sync_n;
  assign ks_in_reset  = !ks_rst_sync_n;

  ery_sync_bit u_stale_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (stale_i),
      .q_o   (stale_sync)
  );

  ery_sync_bit u_drop_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (drop_toggle_i),
      .q_o   (drop_sync)
  );

  ery_sync_bit u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (acc_req_i),
      .q_o   (req_sync)
  );

  logic tap_reset_rise;
  logic stale_seen;
  logic drop_seen;
  logic [3:0] drop_armed_q;

  // The drop toggle returns to 0 with a TCK reset. Its path is one clock longer than that of
  // the reset level, so a toggle caused by the reset is never counted as a dropped access.
  // Toggles from before the end of a system reset are not counted either.
  // Every TRST draws a new IV, also one that arrives while a system reset still holds the
  // TCK side in reset.
  assign tap_reset_rise = tap_in_reset && !tap_in_reset_q;
  // The stale flag is read only once the keystream side has left reset, because before its
  // first TCK edge after power-up it need not hold its reset value.
  assign stale_seen = stale_sync && !ks_in_reset;
  assign drop_seen = (drop_delay_q != drop_prev_q) && drop_armed_q[3] && !tck_in_reset &&
      !tck_in_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_in_reset_q <= 1'b1;
      tck_in_reset_q <= 1'b1;
      drop_delay_q   <= 1'b0;
      drop_prev_q    <= 1'b0;
      drop_armed_q   <= '0;
    end else begin
      tap_in_reset_q <= tap_in_reset;
      tck_in_reset_q <= tck_in_reset;
      drop_delay_q   <= drop_sync;
      drop_prev_q    <= drop_delay_q;
      drop_armed_q   <= {drop_armed_q[2:0], 1'b1};
    end
  end

  // IV draw
  iv_state_e iv_state_q;
  iv_state_e iv_state_d;
  logic flush_q;
  logic [1:0] flush_age_q;
  logic [$clog2(TrngWords)-1:0] word_index_q;
  logic [IvWidth-1:0] draw_q;
  logic [IvWidth-1:0] iv_q;
  logic iv_valid_q;
  logic iv_valid;
  logic renew;
  logic flush_done;
  logic trng_take;
  logic iv_repeat;
  logic load;

  assign renew = tap_reset_rise || stale_seen;
  assign flush_done = (flush_age_q == 2'(FlushWait)) && ks_in_reset;
  assign trng_take = (iv_state_q == IV_DRAW) && trng_valid_i;
  // The previous IV has no reset, so the first compare after power-up reads its arbitrary
  // start value. RTL simulation takes an unknown compare as no repeat, the netlist does not.
  always_comb begin
    iv_repeat = 1'b0;
    if (draw_q == iv_q) begin
      iv_repeat = 1'b1;
    end
  end
  assign load = (iv_state_q == IV_KEY) && otp_key_valid_i && !renew;

  always_comb begin
    iv_state_d = iv_state_q;
    unique case (iv_state_q)
      IV_FLUSH: begin
        if (flush_done) begin
          iv_state_d = IV_DRAW;
        end
      end
      IV_DRAW: begin
        if (trng_take && trng_health_ok_i && word_index_q == 2'(TrngWords - 1)) begin
          iv_state_d = IV_CHECK;
        end
      end
      IV_CHECK: begin
        if (iv_repeat) begin
          iv_state_d = IV_DRAW;
        end else begin
          iv_state_d = IV_KEY;
        end
      end
      IV_KEY: begin
        if (otp_key_valid_i) begin
          iv_state_d = IV_READY;
        end
      end
      IV_READY: begin
        if (!otp_key_valid_i) begin
          iv_state_d = IV_FLUSH;
        end
      end
      default: iv_state_d = IV_FLUSH;
    endcase
    if (renew && iv_state_q != IV_FLUSH) begin
      iv_state_d = IV_FLUSH;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iv_state_q   <= IV_FLUSH;
      flush_q      <= 1'b1;
      iv_valid_q   <= 1'b0;
      flush_age_q  <= '0;
      word_index_q <= '0;
    end else begin
      iv_state_q <= iv_state_d;
      flush_q    <= (iv_state_d == IV_FLUSH);
      iv_valid_q <= (iv_state_d == IV_READY);
      if (iv_state_q != IV_FLUSH) begin
        flush_age_q <= '0;
      end else if (flush_age_q != 2'(FlushWait)) begin
        flush_age_q <= flush_age_q + 1'b1;
      end
      if (iv_state_q != IV_DRAW || !trng_health_ok_i) begin
        word_index_q <= '0;
      end else if (trng_take) begin
        word_index_q <= (word_index_q == 2'(TrngWords - 1)) ? '0 : word_index_q + 1'b1;
      end
    end
  end

  // The previous IV is kept through reset on purpose, so a repeat across a reset is seen.
  always_ff @(posedge clk_i) begin
    if (trng_take && trng_health_ok_i) begin
      unique case (word_index_q)
        2'd0: draw_q[31:0] <= trng_data_i;
        2'd1: draw_q[63:32] <= trng_data_i;
        default: draw_q[IvWidth-1:64] <= trng_data_i[IvWidth-65:0];
      endcase
    end
    if (iv_state_q == IV_CHECK && !iv_repeat && !renew) begin
      iv_q <= draw_q;
    end
  end

  assign trng_ready_o = (iv_state_q == IV_DRAW);
  assign triv_load_o  = load;
  assign triv_clear_o = (iv_state_q != IV_READY || !otp_key_valid_i) && !load;
  assign ks_flush_o   = flush_q;
  assign iv_o         = iv_q;
  assign iv_valid     = iv_valid_q && otp_key_valid_i;

  // The TCK side takes the valid flag from a flop, so it stays high for the clock on which
  // the key is withdrawn. The flush that follows on the next edge clears that side anyway.
  assign iv_valid_o   = iv_valid_q;

  // access on the register file
  acc_state_e acc_state_q;
  logic acc_ack_q;
  logic dap_we_q;
  logic [15:0] dap_addr_q;
  logic [WordWidth-1:0] dap_wdata_q;
  logic res_we_q;
  logic [15:0] res_addr_q;
  logic [WordWidth-1:0] res_rdata_q;
  logic res_error_q;
  logic result;
  logic refused;
  logic event_valid_q;
  event_req_t event_q;

  assign result  = (acc_state_q == ACC_WAIT) && dap_rvalid_i;
  assign refused = result && dap_err_i && dap_we_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_state_q   <= ACC_IDLE;
      acc_ack_q     <= 1'b0;
      dap_we_q      <= 1'b0;
      dap_addr_q    <= '0;
      dap_wdata_q   <= '0;
      res_we_q      <= 1'b0;
      res_addr_q    <= '0;
      res_rdata_q   <= '0;
      res_error_q   <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
    end else begin
      event_valid_q <= refused;
      if (refused) begin
        event_q.etype <= EV_PORT_REFUSE;
        event_q.aux   <= 6'(dap_err_reason_i);
        event_q.data  <= 32'(dap_addr_q);
      end

      unique case (acc_state_q)
        // The request is taken only while the TCK side is seen out of reset. Both levels pass
        // through synchronizers of the same depth, so a request that rose well before a TCK
        // reset is taken and one cleared by it is not.
        ACC_IDLE: begin
          if (req_sync && !tck_in_reset) begin
            acc_state_q <= ACC_REQ;
            acc_ack_q   <= 1'b1;
            dap_we_q    <= acc_we_i;
            dap_addr_q  <= acc_addr_i;
            dap_wdata_q <= acc_wdata_i;
          end
        end
        ACC_REQ: begin
          if (dap_gnt_i) begin
            acc_state_q <= ACC_WAIT;
          end
        end
        ACC_WAIT: begin
          if (dap_rvalid_i) begin
            acc_state_q <= ACC_DONE;
            res_we_q    <= dap_we_q;
            res_addr_q  <= dap_addr_q;
            res_rdata_q <= dap_rdata_i;
            res_error_q <= dap_err_i;
          end
        end
        ACC_DONE: begin
          if (!req_sync || tck_in_reset) begin
            acc_state_q <= ACC_IDLE;
            acc_ack_q   <= 1'b0;
          end
        end
        default: begin
          acc_state_q <= ACC_IDLE;
          acc_ack_q   <= 1'b0;
        end
      endcase
    end
  end

  // The acknowledge covers the whole access, so the TCK side sees it pending while the
  // result registers can change. It is a flop of its own and not decoded from the state,
  // because the grant changes both state bits on one edge and a decode could glitch.
  assign acc_ack_o     = acc_ack_q;
  assign dap_req_o     = (acc_state_q == ACC_REQ);
  assign dap_we_o      = dap_we_q;
  assign dap_addr_o    = dap_addr_q;
  assign dap_wdata_o   = dap_wdata_q;
  assign res_we_o      = res_we_q;
  assign res_addr_o    = res_addr_q;
  assign res_rdata_o   = res_rdata_q;
  assign res_error_o   = res_error_q;

  assign event_valid_o = event_valid_q;
  assign event_o       = event_q;

  // counters
  count_t accesses_q;
  count_t refused_q;
  count_t invalid_q;
  count_t drawn_q;
  count_t discarded_q;
  count_t repeated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accesses_q  <= '0;
      refused_q   <= '0;
      invalid_q   <= '0;
      drawn_q     <= '0;
      discarded_q <= '0;
      repeated_q  <= '0;
    end else begin
      accesses_q  <= saturating_inc(accesses_q, result);
      refused_q   <= saturating_inc(refused_q, refused);
      invalid_q   <= saturating_inc(invalid_q, drop_seen);
      drawn_q     <= saturating_inc(drawn_q, iv_state_q == IV_CHECK && !iv_repeat && !renew);
      discarded_q <= saturating_inc(discarded_q, trng_take && !trng_health_ok_i);
      repeated_q  <= saturating_inc(repeated_q, iv_state_q == IV_CHECK && iv_repeat && !renew);
    end
  end

  // port window
  logic flowing;
  logic mapped;
  logic [WordWidth-1:0] window_word;

  assign flowing = (iv_state_q == IV_READY) && triv_running_i;

  always_comb begin
    mapped = 1'b1;
    unique case (win_req_i.index)
      IdxStatus:
      window_word = WordWidth'({
        tck_in_reset, flowing, trng_health_ok_i, otp_key_valid_i, iv_valid
      });
      IdxCount: window_word = {refused_q, accesses_q};
      IdxIv: window_word = {drawn_q, invalid_q};
      IdxTrng: window_word = {repeated_q, discarded_q};
      default: begin
        mapped = 1'b0;
        window_word = '0;
      end
    endcase
  end

  assign win_rsp_o.ready = win_req_i.valid;
  assign win_rsp_o.err   = win_req_i.valid && (!mapped || win_req_i.write);
  assign win_rsp_o.rdata = (mapped && !win_req_i.write) ? window_word : '0;

  logic unused_win;
  assign unused_win = ^{win_req_i.wdata, win_req_i.strb, win_req_i.safety_ok, win_req_i.port,
                        trng_data_i[WordWidth-1:IvWidth-64]};

  `ERY_ASSERT_INIT(IvFromThreeWords_A, IvWidth > 64 && IvWidth <= 96)

  `ERY_ASSERT_KNOWN(StateKnown_A, {iv_state_q, acc_state_q, flush_q}, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(TrngValidKnown_A, trng_valid_i, clk_i, rst_ni)
  `ERY_ASSERT(TrngReadyOnlyDrawing_A, trng_ready_o |-> iv_state_q == IV_DRAW, clk_i, rst_ni)
  `ERY_ASSERT(IvValidNeedsKey_A, iv_valid |-> otp_key_valid_i, clk_i, rst_ni)
  `ERY_ASSERT(IvValidRegistered_A, iv_valid_o == (iv_state_q == IV_READY), clk_i, rst_ni)
  `ERY_ASSERT(IvStableWhileValid_A, iv_valid_o |=> $stable(iv_q), clk_i, rst_ni)
  `ERY_ASSERT(IvChangeHidden_A, !$stable(iv_q) |-> $past(!iv_valid_o), clk_i, rst_ni)
  `ERY_ASSERT(LoadNotFlushing_A, triv_load_o |-> !ks_flush_o, clk_i, rst_ni)
  `ERY_ASSERT(AckWholeAccess_A, acc_ack_o == (acc_state_q != ACC_IDLE), clk_i, rst_ni)
  `ERY_ASSERT(DapHeld_A, dap_req_o && !dap_gnt_i |=> dap_req_o, clk_i, rst_ni)
  `ERY_ASSERT(DapStable_A, dap_req_o |=> $stable({dap_we_o, dap_addr_o, dap_wdata_o}), clk_i,
              rst_ni)
  `ERY_ASSERT(DapOnlyRequested_A, $rose(dap_req_o) |-> $past(req_sync), clk_i, rst_ni)
  `ERY_ASSERT(NoAccessInTckReset_A,
              acc_state_q == ACC_IDLE && tck_in_reset |=> acc_state_q == ACC_IDLE, clk_i, rst_ni)
  `ERY_ASSERT(IdleAfterTckReset_A,
              acc_state_q == ACC_DONE && tck_in_reset |=> acc_state_q == ACC_IDLE, clk_i, rst_ni)
  `ERY_ASSERT(NoStrayResult_A, dap_rvalid_i |-> acc_state_q == ACC_WAIT, clk_i, rst_ni)
  `ERY_ASSERT(WindowImmediate_A, win_req_i.valid |-> win_rsp_o.ready, clk_i, rst_ni)
  `ERY_ASSERT(EventOnePulse_A, event_valid_o |=> !event_valid_o, clk_i, rst_ni)
  `ERY_COVER(RepeatedIv_C, iv_state_q == IV_CHECK && iv_repeat, clk_i, rst_ni)
  `ERY_COVER(UnhealthyWord_C, trng_take && !trng_health_ok_i, clk_i, rst_ni)

endmodule
