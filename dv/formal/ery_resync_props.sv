module ery_resync_props
  import ery_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      decide_i,
    input logic                      decide_done_i,
    input logic                      leave_primary_i,
    input health_out_t               health_i,
    input logic        [NumChan-1:0] cmd_valid_o,
    input logic        [NumChan-1:0] cmd_ready_i,
    input cmd_hdr_t    [NumChan-1:0] cmd_hdr_o,
    input logic        [NumChan-1:0] cmd_last_o,
    input logic        [NumChan-1:0] cmd_sent_i,
    input logic                      sweep_valid_i,
    input win_req_t                  win_req_i
);

  localparam int unsigned NumSlots = 2;

  logic [NumChan-1:0]       beat;
  logic [NumChan-1:0]       frame_end;
  logic [NumChan-1:0][15:0] beats_q;
  logic [NumChan-1:0]       unsent_q;
  logic [NumChan-1:0]       whole;
  logic [NumChan-1:0]       busy_q;
  logic [NumChan-1:0]       first;
  logic [NumChan-1:0]       stale_q;
  logic [NumChan-1:0]       stale;
  logic                     request;
  logic                     credit;
  logic                     forward;
  logic                     opening;
  logic                     closing;
  logic                     fresh_start;
  logic                     asking;
  logic [        7:0]       credits_q;
  logic [        7:0]       forwarded_q;
  logic                     open_q;
  logic                     feed_q;
  logic                     asked_q;
  logic                     refilled_q;
  logic                     left_open_q;
  logic                     credits_ok;
  logic                     order_ok;
  logic                     stop_ok;

  // frames leaving on the command ports
  for (genvar c = 0; c < NumChan; c++) begin : g_port
    assign beat[c] = cmd_valid_o[c] && cmd_ready_i[c];
    assign frame_end[c] = beat[c] && cmd_last_o[c];
    assign whole[c] = !frame_end[c] || (beats_q[c] + 16'd1 == cmd_hdr_o[c].word2.length);
    assign first[c] = cmd_valid_o[c] && !busy_q[c];
    assign stale[c] = stale_q[c] || (leave_primary_i && (busy_q[c] || cmd_valid_o[c]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beats_q[c]  <= '0;
        unsent_q[c] <= 1'b0;
        busy_q[c]   <= 1'b0;
        stale_q[c]  <= 1'b0;
      end else begin
        if (frame_end[c]) begin
          beats_q[c] <= '0;
        end else if (beat[c]) begin
          beats_q[c] <= beats_q[c] + 1'b1;
        end
        if (frame_end[c]) begin
          unsent_q[c] <= 1'b1;
        end else if (cmd_sent_i[c]) begin
          unsent_q[c] <= 1'b0;
        end
        busy_q[c]  <= (busy_q[c] || cmd_valid_o[c]) && !frame_end[c];
        stale_q[c] <= stale[c] && !frame_end[c];
      end
    end
  end

  always_comb begin
    request     = 1'b0;
    credit      = 1'b0;
    forward     = 1'b0;
    opening     = 1'b0;
    closing     = 1'b0;
    fresh_start = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      if (frame_end[c]) begin
        request = request || cmd_hdr_o[c].ftype == FT_SNAP_REQ;
        credit  = credit || cmd_hdr_o[c].ftype == FT_CREDIT;
        forward = forward || cmd_hdr_o[c].ftype == FT_STATE_FWD;
        opening = opening || cmd_hdr_o[c].ftype == FT_START;
        closing = closing || cmd_hdr_o[c].ftype inside {FT_COMMIT, FT_ABORT};
        fresh_start = fresh_start || (cmd_hdr_o[c].ftype == FT_START && !stale[c]);
      end
    end
  end

  // A leave of PRIMARY stops the transfer it ends. A frame offered up to the clock of the leave
  // goes out whole, but no further chunk, credit, FT_START or snapshot request of that transfer
  // is offered. The queue is cleared at the leave, so a new transfer needs a decision after it.
  always_comb begin
    stop_ok = 1'b1;
    asking  = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      asking = asking || (first[c] && cmd_hdr_o[c].ftype == FT_SNAP_REQ);
      if (first[c]) begin
        unique case (cmd_hdr_o[c].ftype)
          FT_STATE_FWD: stop_ok = stop_ok && feed_q;
          FT_CREDIT: stop_ok = stop_ok && asked_q;
          FT_START, FT_SNAP_REQ: stop_ok = stop_ok && refilled_q;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q   <= '0;
      forwarded_q <= '0;
      open_q      <= 1'b0;
      feed_q      <= 1'b0;
      asked_q     <= 1'b0;
      refilled_q  <= 1'b1;
      left_open_q <= 1'b0;
    end else begin
      // credits granted and chunks forwarded since the snapshot request
      if (request) begin
        credits_q   <= '0;
        forwarded_q <= '0;
      end else begin
        credits_q   <= credits_q + 8'(credit);
        forwarded_q <= forwarded_q + 8'(forward);
      end

      if (opening) begin
        open_q <= 1'b1;
      end else if (closing) begin
        open_q <= 1'b0;
      end

      if (leave_primary_i || closing) begin
        feed_q <= 1'b0;
      end else if (fresh_start) begin
        feed_q <= 1'b1;
      end

      if (leave_primary_i) begin
        asked_q <= 1'b0;
      end else if (asking) begin
        asked_q <= 1'b1;
      end

      if (leave_primary_i) begin
        refilled_q <= 1'b0;
      end else if (decide_done_i) begin
        refilled_q <= 1'b1;
      end

      if (leave_primary_i && (open_q || opening)) begin
        left_open_q <= 1'b1;
      end else if (closing) begin
        left_open_q <= 1'b0;
      end
    end
  end

  assign credits_ok = forwarded_q <= credits_q && credits_q - forwarded_q <= 8'(NumSlots);

  // on the rejoining link FT_START opens, chunks follow, and one marker closes
  assign order_ok   = !(opening && open_q) && !((closing || forward) && !open_q);

`ifdef FORMAL
  logic started_q = 1'b0;
  logic [2:0] deciding_q = '0;
  health_out_t health_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    deciding_q <= {deciding_q[1:0], decide_i};
    health_q   <= health_i;
  end

  // health copy A: result three clocks after the sample, valid states, voting as the states
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end

    // The hash words only feed the snapshot check, which is free here, and the register
    // window only reads, so both stay idle to keep the unrolling small.
    assume (!sweep_valid_i);
    assume (!win_req_i.valid);

    assume (decide_done_i == deciding_q[2]);
    if (decide_i) begin
      assume (deciding_q == '0);
    end
    if (started_q && !decide_done_i) begin
      assume (health_i == health_q);
    end
    for (int c = 0; c < NumChan; c++) begin
      assume (health_i.state[c] inside {CH_ACTIVE, CH_SUSPECT, CH_ISOLATED, CH_RESYNC,
                                        CH_PROBATION});
      assume (health_i.voting[c] == (health_i.state[c] inside {CH_ACTIVE, CH_SUSPECT}));
      assume (!cmd_sent_i[c] || unsent_q[c]);
    end
    if (rst_ni) begin
      ForwardWhole : assert (whole == '1);
      CreditsFitBuffer : assert (credits_ok);
      EndsOnce : assert (order_ok);
      StopsAtLeave : assert (stop_ok);
      ChunkForwarded : cover (forward);
      ResyncClosed : cover (closing && forwarded_q != '0);
      LeaveClosed : cover (closing && left_open_q);
    end
  end
`else
  ForwardWhole_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) whole == '1)
  else $error("%m: ForwardWhole_A failed");

  CreditsFitBuffer_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_ok)
  else $error("%m: CreditsFitBuffer_A failed");

  EndsOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok)
  else $error("%m: EndsOnce_A failed");

  StopsAtLeave_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_ok)
  else $error("%m: StopsAtLeave_A failed");
`endif

endmodule

bind ery_resync ery_resync_props u_resync_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .decide_i       (decide_i),
    .decide_done_i  (decide_done_i),
    .leave_primary_i(leave_primary_i),
    .health_i       (health_i),
    .cmd_valid_o    (cmd_valid_o),
    .cmd_ready_i    (cmd_ready_i),
    .cmd_hdr_o      (cmd_hdr_o),
    .cmd_last_o     (cmd_last_o),
    .cmd_sent_i     (cmd_sent_i),
    .sweep_valid_i  (sweep_valid_i),
    .win_req_i      (win_req_i)
);
