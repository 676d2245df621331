module ery_peer_link_props
  import ery_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  s_tvalid_i,
    input logic                  s_tready_o,
    input logic [WordWidth-1:0]  s_tdata_i,
    input logic                  s_tlast_i,
    input logic                  vote_start_i,
    input logic [GroupWidth-1:0] vote_group_i,
    input logic [WordWidth-1:0]  vote_peer_trip_o,
    input peer_cfg_t             cfg_i,
    input peer_state_e           state_q,
    input logic                  take_held,
    input logic                  startup_entry,
    input logic                  disable_event,
    input logic                                rx_sync_q,
    input logic [2:0]                          rx_count_q,
    input logic [PeerTelegramWords-2:0][31:0]  rx_words_q,
    input logic                                rx_done_q,
    input logic                                rx_short_q,
    input logic [PeerCrossWords-1:0][31:0]     held_q,
    input logic [PeerCrossWords-1:0]           effect_q,
    input logic [PeerCrossWords-1:0][GroupWidth-1:0] target_q,
    input logic [PeerCrossWords-1:0][31:0]     applied_q,
    input logic                                mirror_load,
    input peer_mirror_t                        mirror,
    input logic                                override_valid,
    input logic [PeerCrossWords-1:0][31:0]     override
);

  // cross-trip words of the telegram on the stream, from the beats
  logic [2:0]                      beat_q;
  logic [PeerCrossWords-1:0][31:0] word_q;
  logic                            last_q;
  logic                            beat;

  assign beat = s_tvalid_i && s_tready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      word_q <= '0;
      last_q <= 1'b0;
    end else begin
      last_q <= beat && s_tlast_i;
      if (beat) begin
        if (beat_q == 3'd3) word_q[0] <= s_tdata_i;
        if (beat_q == 3'd4) word_q[1] <= s_tdata_i;
        if (s_tlast_i) beat_q <= '0;
        else if (beat_q != 3'd7) beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Zero bits of valid telegrams taken since the latest sampling vote start. A load replaces the
  // held words, so its zero bits are pending in place of all taken before or with it. A vote
  // start with the override neither samples nor restarts them.
  logic [PeerCrossWords-1:0][31:0] pending_q;
  logic [PeerCrossWords-1:0][31:0] zero_new;
  logic                            load;
  logic                            sample;

  assign load   = mirror_load && state_q != PEER_DISABLED && !disable_event && !startup_entry;
  assign sample = vote_start_i && !override_valid;

  for (genvar k = 0; k < PeerCrossWords; k++) begin : g_zero
    assign zero_new[k] = (last_q && take_held) ? ~word_q[k] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (startup_entry || disable_event) begin
      pending_q <= '0;
    end else if (load) begin
      for (int k = 0; k < PeerCrossWords; k++) begin
        pending_q[k] <= ~mirror.held[k];
      end
    end else begin
      for (int k = 0; k < PeerCrossWords; k++) begin
        pending_q[k] <= (sample ? '0 : pending_q[k]) | zero_new[k];
      end
    end
  end

  // the map, the state and the override taken at the latest vote start
  logic                                      sampled_q;
  logic                                      override_q;
  logic [PeerCrossWords-1:0][31:0]           override_word_q;
  logic                                      ok_q;
  logic                                      disabled_q;
  logic [PeerCrossWords-1:0]                 enable_q;
  logic [PeerCrossWords-1:0]                 action_q;
  logic [PeerCrossWords-1:0][GroupWidth-1:0] group_q;
  logic [PeerCrossWords-1:0][31:0]           zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q  <= 1'b0;
      override_q <= 1'b0;
      override_word_q <= '0;
      ok_q       <= 1'b0;
      disabled_q <= 1'b1;
      enable_q   <= '0;
      action_q   <= '0;
      group_q    <= '0;
      zero_q     <= '0;
    end else if (vote_start_i) begin
      sampled_q  <= 1'b1;
      override_q <= override_valid;
      override_word_q <= override;
      ok_q       <= state_q == PEER_OK;
      disabled_q <= state_q == PEER_DISABLED;
      zero_q     <= pending_q;
      for (int k = 0; k < PeerCrossWords; k++) begin
        enable_q[k] <= cfg_i.map[k].enable;
        action_q[k] <= cfg_i.map[k].action;
        group_q[k]  <= cfg_i.map[k].group;
      end
    end
  end

  // A zero taken two or more clocks before an OK vote start de-energizes its output. A pass
  // started with the override applies the override words in every state.
  logic [PeerCrossWords-1:0] zero_reached;
  logic [31:0]               action_word;
  logic [31:0]               override_trip;
  logic                      action_taken;

  always_comb begin
    action_word   = '0;
    override_trip = '0;
    for (int k = 0; k < PeerCrossWords; k++) begin
      zero_reached[k] = !(sampled_q && !override_q && ok_q && enable_q[k] &&
          group_q[k] == vote_group_i) || (vote_peer_trip_o & zero_q[k]) == zero_q[k];
      if (enable_q[k] && action_q[k] && group_q[k] == vote_group_i) action_word = '1;
      if (!disabled_q && enable_q[k] && group_q[k] == vote_group_i) begin
        override_trip = override_trip | ~override_word_q[k];
      end
    end
    if (override_q) begin
      action_taken = vote_peer_trip_o == override_trip;
    end else begin
      action_taken = !sampled_q || ok_q ||
          vote_peer_trip_o == (disabled_q ? '0 : action_word);
    end
  end

  // Helper invariants, proved with the rest, that make the two properties inductive: the
  // framing of the unit against the beats, the pending zeros against the held words, and the
  // registers of the unit against the sample above.
  logic framing;
  logic words_kept;
  logic zeros_held;
  logic sample_kept;

  assign framing = !rx_sync_q ? rx_count_q == '0 :
      (rx_count_q < 3'd6 ? beat_q == rx_count_q : rx_count_q == 3'd6 && beat_q >= 3'd6);
  assign words_kept =
      (!(rx_sync_q && rx_count_q >= 3'd4) || word_q[0] == rx_words_q[3]) &&
      (!(rx_sync_q && rx_count_q >= 3'd5) || word_q[1] == rx_words_q[4]) &&
      (!(rx_done_q && !rx_short_q) || word_q == {rx_words_q[4], rx_words_q[3]});

  always_comb begin
    zeros_held  = 1'b1;
    sample_kept = sampled_q || effect_q == '0;
    for (int k = 0; k < PeerCrossWords; k++) begin
      zeros_held = zeros_held && (pending_q[k] & held_q[k]) == '0;
      if (sampled_q) begin
        sample_kept = sample_kept && effect_q[k] == (!disabled_q && enable_q[k]) &&
            target_q[k] == group_q[k];
        if (override_q) begin
          sample_kept = sample_kept && applied_q[k] == override_word_q[k];
        end
        if (effect_q[k] && !ok_q && !override_q) begin
          sample_kept = sample_kept && applied_q[k] == (action_q[k] ? '0 : '1);
        end
        if (effect_q[k] && ok_q && !override_q) begin
          sample_kept = sample_kept && (applied_q[k] & zero_q[k]) == '0;
        end
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
`ifndef PEER_SEQ_PROOF
    if (rst_ni) begin
      PeerZeroReached : assert (&zero_reached);
      ActionWhileNotOk : assert (action_taken);
      Framing : assert (framing);
      WordsKept : assert (words_kept);
      ZerosHeld : assert (zeros_held);
      SampleKept : assert (sample_kept);
      ZeroApplied : cover (sampled_q && !override_q && ok_q && enable_q[0] && group_q[0] == vote_group_i &&
                           zero_q[0] != '0 && vote_peer_trip_o != '0);
      ActionApplied : cover (sampled_q && !override_q && !ok_q && !disabled_q && enable_q[0] && action_q[0] &&
                             group_q[0] == vote_group_i);
    end
`endif
  end
`else
  PeerZeroReached_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &zero_reached)
  else $error("%m: PeerZeroReached_A failed");

  ActionWhileNotOk_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) action_taken)
  else $error("%m: ActionWhileNotOk_A failed");

  Invariants_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   framing && words_kept && zeros_held && sample_kept)
  else $error("%m: Invariants_A failed");
`endif

endmodule

bind ery_peer_link ery_peer_link_props u_peer_link_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_tvalid_i      (s_tvalid_i),
    .s_tready_o      (s_tready_o),
    .s_tdata_i       (s_tdata_i),
    .s_tlast_i       (s_tlast_i),
    .vote_start_i    (vote_start_i),
    .vote_group_i    (vote_group_i),
    .vote_peer_trip_o(vote_peer_trip_o),
    .cfg_i           (cfg_i),
    .state_q         (state),
    .take_held       (take_held),
    .startup_entry   (startup_entry),
    .disable_event   (disable_event),
    .rx_sync_q       (u_rx.sync_q),
    .rx_count_q      (u_rx.count_q),
    .rx_words_q      (u_rx.words_q),
    .rx_done_q       (u_rx.done_q),
    .rx_short_q      (u_rx.short_q),
    .held_q          (held_q),
    .effect_q        (effect_q),
    .target_q        (target_q),
    .applied_q       (applied_q),
    .mirror_load     (mirror_load_i),
    .mirror          (mirror_i),
    .override_valid  (applied_override_valid_i),
    .override        (applied_override_i)
);

// Numbers of the telegrams sent and the mark of the round-trip watchdog, followed from the
// sending stream: a telegram starts when its first beat is first offered, and its number counts
// the starts since the latest enable, modulo 2^32.
module ery_peer_seq_props
  import ery_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 m_tvalid_o,
    input logic                 m_tready_i,
    input logic [WordWidth-1:0] m_tdata_o,
    input logic                 m_tlast_o,
    input logic                 enable,
    input peer_state_e          state_q,
    input logic                 startup_entry,
    input logic                 disable_event,
    input logic                 expiry,
    input logic                 take_valid,
    input logic [31:0]          rx_echo,
    input logic                 echo_restart,
    input logic                 mark_valid_q,
    input logic [31:0]          mark_seq_q,
    input logic [31:0]          tx_seq_q,
    input logic                 mirror_load,
    input peer_mirror_t         mirror
);

  // a mirror load that the link state takes
  logic load;
  logic load_q;

  assign load = mirror_load && state_q != PEER_DISABLED && !disable_event && !startup_entry;

  // starts and beats on the stream
  logic        enabled_q;
  logic        enable_event;
  logic        sending_q;
  logic [2:0]  beat_q;
  logic        start;
  logic [31:0] next_q;
  logic [31:0] number_q;
  logic [31:0] number;

  assign enable_event = enable && !enabled_q;
  assign start        = m_tvalid_o && !sending_q;
  assign number       = start ? next_q : number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      sending_q <= 1'b0;
      beat_q    <= '0;
      next_q    <= '0;
      number_q  <= '0;
    end else begin
      enabled_q <= enable;
      sending_q <= m_tvalid_o && !(m_tready_i && m_tlast_o);
      if (m_tvalid_o && m_tready_i) beat_q <= m_tlast_o ? 3'd0 : beat_q + 3'd1;
      if (start) number_q <= next_q;
      if (enable_event) next_q <= 32'd0;
      else if (load) next_q <= mirror.next_seq;
      else next_q <= next_q + 32'(start);
    end
  end

  // The number of the telegram before, while no enable came between. A load from its start on
  // sets the number of the next one, so it leaves no telegram before.
  logic        previous_valid_q;
  logic [31:0] previous_q;
  logic        loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_q       <= '0;
      loaded_q         <= 1'b0;
    end else begin
      if (load) loaded_q <= 1'b1;
      else if (start) loaded_q <= 1'b0;

      if (enable_event || load) begin
        previous_valid_q <= 1'b0;
      end else if (m_tvalid_o && m_tready_i && beat_q == 3'd1) begin
        previous_valid_q <= !loaded_q;
        previous_q       <= m_tdata_o;
      end
    end
  end

  // The first telegram that starts after a restart is the mark. One that starts on the restart
  // clock itself is not, and the mark counts from its own start clock. A load replaces the mark
  // and its flag, so the telegram that starts on the clock after it is not the mark either.
  logic        restart;
  logic        mark_valid_own_q;
  logic [31:0] mark_own_q;
  logic        mark_valid;
  logic [31:0] mark;
  logic        echo_reached;

  assign mark_valid   = mark_valid_own_q || (start && !load_q);
  assign mark         = mark_valid_own_q ? mark_own_q : next_q;
  assign echo_reached = take_valid && mark_valid && rx_echo - mark < 32'h8000_0000;
  assign restart      = startup_entry || expiry || echo_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_own_q <= 1'b0;
      mark_own_q       <= '0;
      load_q           <= 1'b0;
    end else begin
      load_q <= load;
      if (disable_event || (state_q == PEER_DISABLED && !startup_entry)) begin
        mark_valid_own_q <= 1'b0;
      end else if (load) begin
        mark_valid_own_q <= mirror.marked;
        mark_own_q       <= mirror.mark_seq;
      end else if (restart) begin
        mark_valid_own_q <= 1'b0;
      end else if (start && !mark_valid_own_q && !load_q) begin
        mark_valid_own_q <= 1'b1;
        mark_own_q       <= next_q;
      end
    end
  end

  logic numbered;
  logic wrapped;
  logic mark_right;
  logic counter_kept;

  assign numbered = !(m_tvalid_o && beat_q == 3'd1) || m_tdata_o == number;
  assign wrapped = !(m_tvalid_o && beat_q == 3'd1 && previous_valid_q && previous_q == 32'hFFFF_FFFF) ||
      m_tdata_o == 32'd0;
  assign mark_right = echo_restart == echo_reached;
  assign counter_kept = tx_seq_q == next_q + 32'(start) && mark_valid_q == mark_valid &&
      (!mark_valid_q || mark_seq_q == mark);

`ifdef FORMAL
`ifdef PEER_SEQ_PROOF
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      SequenceNumbered : assert (numbered);
      SequenceWrapsToZero : assert (wrapped);
      MarkComparedModulo : assert (mark_right);
      CounterKept : assert (counter_kept);
    end
  end
`endif
`else
  SequenceNumbered_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) numbered)
  else $error("%m: SequenceNumbered_A failed");

  SequenceWrapsToZero_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wrapped)
  else $error("%m: SequenceWrapsToZero_A failed");

  MarkComparedModulo_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_right)
  else $error("%m: MarkComparedModulo_A failed");

  CounterKept_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_kept)
  else $error("%m: CounterKept_A failed");
`endif

endmodule

bind ery_peer_link ery_peer_seq_props u_peer_seq_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .m_tvalid_o   (m_tvalid_o),
    .m_tready_i   (m_tready_i),
    .m_tdata_o    (m_tdata_o),
    .m_tlast_o    (m_tlast_o),
    .enable       (cfg_i.enable),
    .state_q      (state),
    .startup_entry(startup_entry),
    .disable_event(disable_event),
    .expiry       (expiry),
    .take_valid   (take_valid),
    .rx_echo      (rx_echo),
    .echo_restart (u_state.echo_restart),
    .mark_valid_q (mark_valid),
    .mark_seq_q   (mark_seq),
    .tx_seq_q     (tx_seq),
    .mirror_load  (mirror_load_i),
    .mirror       (mirror_i)
);
