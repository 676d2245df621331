module tb_pair_smoke;
  import ery_pkg::*;

  localparam int unsigned Period = 3000;
  localparam int unsigned EvalAt = 600;
  localparam int unsigned AgreedClocks = 60;
  localparam int unsigned BoundaryAfterVote = 40;
  localparam int unsigned ReadbackAfterVote = 200;
  localparam int unsigned WdogUs = (3 * Period + 4096) / 64 + 1;
  localparam int unsigned WatchdogClocks = 400 * Period;

  logic clk;
  logic rst_n;
  logic [1:0] cut;
  int unsigned seed;
  logic [31:0] phase;
  logic [1:0] tripped;
  logic [1:0] trip_new;

  initial clk = 1'b0;
  always #5 clk = !clk;

  `include "tb_checks.svh"

  always @(posedge clk) clocks <= clocks + 1;

  pair_cfg_t cfg;
  logic      us_tick;
  int        us_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_count <= 0;
      us_tick  <= 1'b0;
    end else begin
      us_count <= (us_count == 63) ? 0 : us_count + 1;
      us_tick  <= us_count == 63;
    end
  end

  // pair link streams, cut per direction
  logic [1:0]        tvalid;
  logic [1:0]        tready;
  logic [1:0][31:0]  tdata;
  logic [1:0]        tlast;
  logic [1:0]        rx_ready;

  // hub signals
  pair_role_e [1:0]                role;
  logic [1:0][PairEpochWidth-1:0]  epoch;
  pair_role_e [1:0]                out_role;
  logic [1:0]                      vote_wait;
  logic [1:0]                      vote_go;
  logic [1:0]                      adjust_valid;
  logic signed [1:0][PairAdjustWidth-1:0] adjust;
  logic [1:0]                      load_valid;
  logic [1:0][31:0]                load_cycle;
  logic [1:0]                      trip_pair;
  logic [1:0]                      trip_primary;
  win_req_t                        win_req[2];
  win_rsp_t                        win_rsp[2];
  logic [1:0]                      event_valid;
  event_req_t [1:0]                event_rec;

  // sequencer model of each hub
  logic [1:0]       tick;
  logic [1:0][31:0] cycle;
  logic [1:0][31:0] since;
  logic [1:0]       eval_start;
  logic [1:0][31:0] eval_cycle;
  logic [1:0]       vote_ready;
  logic [1:0]       vote_start;
  logic [1:0]       boundary;
  logic [1:0]       readback;
  logic [1:0][31:0] readback_cycle;
  health_result_t [1:0] health;

  // configuration banks: a commit matches when the bench sets it, and the boundary swaps or
  // rejects it as the unit says
  logic [1:0][NumCfgBanks-1:0][31:0] bank_active;
  logic [1:0][NumCfgBanks-1:0][31:0] bank_pending;
  logic [1:0][NumCfgBanks-1:0]       bank_matched;
  logic [1:0][NumCfgBanks-1:0]       swap_allow;
  logic [1:0][NumCfgBanks-1:0]       swap_reject;
  logic [1:0][NumCfgBanks-1:0]       commit;
  logic [1:0][NumCfgBanks-1:0][31:0] commit_crc;
  int                                swaps[2];
  int                                rejects[2];
  logic [1:0][NumAnalog-1:0] analog;

  for (genvar h = 0; h < 2; h++) begin : g_hub
    int unsigned interval;
    int unsigned next_interval;
    logic        load_pending;
    logic [31:0] load_number;
    int unsigned agreed;
    int unsigned after_vote;
    logic        waiting;
    logic        voted;
    logic        go_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since[h]      <= (h == 1) ? phase : '0;
        cycle[h]      <= '0;
        tick[h]       <= 1'b0;
        interval      <= Period;
        load_pending  <= 1'b0;
        load_number   <= '0;
        eval_start[h] <= 1'b0;
        eval_cycle[h] <= '0;
        agreed        <= 0;
        waiting       <= 1'b0;
        voted         <= 1'b0;
        go_q          <= 1'b0;
        vote_start[h] <= 1'b0;
        after_vote    <= 0;
        boundary[h]   <= 1'b0;
        readback[h]   <= 1'b0;
      end else begin
        tick[h]       <= 1'b0;
        eval_start[h] <= 1'b0;
        vote_start[h] <= 1'b0;
        boundary[h]   <= 1'b0;
        readback[h]   <= 1'b0;
        go_q          <= vote_go[h];
        next_interval = tick[h] ? Period : interval;
        if (adjust_valid[h]) begin
          next_interval = int'($signed(next_interval) + 32'($signed(adjust[h])));
          if (next_interval < since[h] + 2) next_interval = since[h] + 2;
        end
        interval <= next_interval;
        if (load_valid[h]) begin
          load_pending <= 1'b1;
          load_number  <= load_cycle[h];
        end
        if (since[h] + 1 >= next_interval && !adjust_valid[h]) begin
          since[h]     <= '0;
          tick[h]      <= 1'b1;
          cycle[h]     <= load_pending ? load_number : cycle[h] + 1;
          load_pending <= 1'b0;
        end else begin
          since[h] <= since[h] + 1;
        end
        if (since[h] == EvalAt) begin
          eval_start[h] <= 1'b1;
          eval_cycle[h] <= cycle[h];
          agreed        <= AgreedClocks;
          waiting       <= 1'b1;
          voted         <= 1'b0;
        end
        if (agreed > 1) agreed <= agreed - 1;
        if (waiting && agreed == 1 && (!vote_wait[h] || go_q) && !voted) begin
          vote_start[h] <= 1'b1;
          waiting       <= 1'b0;
          voted         <= 1'b1;
          after_vote    <= 1;
        end
        if (after_vote != 0) after_vote <= after_vote + 1;
        if (after_vote == BoundaryAfterVote) boundary[h] <= 1'b1;
        if (after_vote == ReadbackAfterVote) begin
          readback[h]       <= 1'b1;
          readback_cycle[h] <= eval_cycle[h];
          after_vote        <= 0;
        end
      end
    end

    assign vote_ready[h] = waiting && agreed == 1 && !go_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_active[h]  <= {32'h3, 32'h2, 32'h1};
        bank_pending[h] <= '0;
        bank_matched[h] <= '0;
        swaps[h]        <= 0;
        rejects[h]      <= 0;
      end else begin
        for (int b = 0; b < NumCfgBanks; b++) begin
          if (commit[h][b]) begin
            bank_matched[h][b] <= 1'b1;
            bank_pending[h][b] <= commit_crc[h][b];
          end else if (boundary[h] && bank_matched[h][b] && swap_allow[h][b]) begin
            bank_matched[h][b] <= 1'b0;
            bank_active[h][b]  <= bank_pending[h][b];
            swaps[h]           <= swaps[h] + 1;
          end else if (boundary[h] && bank_matched[h][b] && swap_reject[h][b]) begin
            bank_matched[h][b] <= 1'b0;
            rejects[h]         <= rejects[h] + 1;
          end
        end
      end
    end

    always_comb begin
      health[h] = '0;
      health[h].health.voting = 4'hF;
      health[h].health.mode = MODE_2OO4;
      health[h].remaining = eval_cycle[h];
      analog[h] = {8{eval_cycle[h]}};
    end

    ery_pair_ctrl u_pair (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .s_tvalid_i          (tvalid[1-h] && !cut[1-h]),
        .s_tready_o          (rx_ready[h]),
        .s_tdata_i           (tdata[1-h]),
        .s_tlast_i           (tlast[1-h]),
        .m_tvalid_o          (tvalid[h]),
        .m_tready_i          (tready[h]),
        .m_tdata_o           (tdata[h]),
        .m_tlast_o           (tlast[h]),
        .side_i              (1'(h)),
        .cfg_i               (cfg),
        .period_i            (Period),
        .cfg_boundary_i      (boundary[h]),
        .us_tick_i           (us_tick),
        .tick_i              (tick[h]),
        .cycle_i             (cycle[h]),
        .since_tick_i        (since[h]),
        .eval_start_i        (eval_start[h]),
        .eval_cycle_i        (eval_cycle[h]),
        .vote_ready_i        (vote_ready[h]),
        .vote_start_i        (vote_start[h]),
        .vote_wait_o         (vote_wait[h]),
        .vote_go_o           (vote_go[h]),
        .tick_adjust_valid_o (adjust_valid[h]),
        .tick_adjust_o       (adjust[h]),
        .cycle_load_valid_o  (load_valid[h]),
        .cycle_load_o        (load_cycle[h]),
        .health_i            (health[h]),
        .health_load_o       (),
        .health_load_result_o(),
        .analog_trip_i       (analog[h]),
        .analog_group_trip_i ('0),
        .analog_load_o       (),
        .analog_trip_o       (),
        .primary_valid_o     (),
        .primary_group_trip_o(),
        .primary_applied_o   (),
        .primary_pulse_o     (),
        .peer_mirror_i       ('0),
        .peer_applied_i      ('1),
        .peer_mirror_load_o  (),
        .peer_mirror_o       (),
        .payload_crc_i       (eval_cycle[h] ^ 32'h5EED),
        .pulse_i             ('0),
        .readback_good_i     (readback[h]),
        .readback_cycle_i    (readback_cycle[h]),
        .readback_checked_i  (1'b0),
        .readback_fault_i    (1'b0),
        .tripped_i           (tripped[h]),
        .trip_new_i          (trip_new[h]),
        .trip_latched_i      ('0),
        .crc_active_i        (bank_active[h]),
        .crc_pending_i       (bank_pending[h]),
        .matched_i           (bank_matched[h]),
        .swap_allow_o        (swap_allow[h]),
        .swap_reject_o       (swap_reject[h]),
        .skip_pulse_i        (1'b0),
        .skip_loopback_i     (1'b0),
        .role_o              (role[h]),
        .epoch_o             (epoch[h]),
        .side_o              (),
        .out_role_o          (out_role[h]),
        .standby_o           (),
        .leave_primary_o     (),
        .isolate_resync_o    (),
        .trip_primary_o      (trip_primary[h]),
        .trip_pair_o         (trip_pair[h]),
        .win_req_i           (win_req[h]),
        .win_rsp_o           (win_rsp[h]),
        .event_valid_o       (event_valid[h]),
        .event_o             (event_rec[h]),
        .irq_o               ()
    );

    always @(posedge clk) begin
      if (adjust_valid[h]) begin
        $display("[%0d] hub %0d correction %0d at %0d", clocks, h, $signed(adjust[h]), since[h]);
      end
      if (event_valid[h]) begin
        $display("[%0d] hub %0d EV_PAIR kind %0d data %08h", clocks, h, event_rec[h].aux,
                 event_rec[h].data);
      end
    end
  end

  assign tready = 2'b11;

  // window access
  task automatic window(input int h, input bit write, input int index, input logic [31:0] wdata,
                        output logic [31:0] rdata);
    win_req_t request;
    win_rsp_t response;
    request.valid     = 1'b1;
    request.write     = write;
    request.index     = 6'(index);
    request.wdata     = wdata;
    request.strb      = 4'hF;
    request.safety_ok = 1'b1;
    request.port      = 1'b0;
    @(negedge clk);
    win_req[h] = request;
    #1;
    response = win_rsp[h];
    rdata = response.rdata;
    @(posedge clk);
    #1;
    win_req[h] = '0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n * Period) @(posedge clk);
  endtask

  logic [31:0] status;
  logic [31:0] value;

  // the phase of side B's ticks against side A's comes from the seed
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    phase = 32'((seed * 977 + 700) % Period);
  end

  initial begin
    tripped    = '0;
    trip_new   = '0;
    commit     = '0;
    commit_crc = '0;
    win_req[0] = '0;
    win_req[1] = '0;
    cut     = 2'b00;
    cfg     = '0;
    cfg.enable        = 1'b0;
    cfg.startup_count = 8'd2;
    cfg.ready_count   = 8'd2;
    cfg.commit_wait   = 8'd16;
    cfg.wdog          = PairWdogWidth'(WdogUs);
    cfg.id            = 32'h0BAD_CAFE;
    cfg.latency       = '0;
    cfg.slew          = 16'd256;
    cfg.lock          = 16'd16;
    cfg.decide_limit  = 14'd1024;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (100) @(posedge clk);

    // cold start of both: side A claims epoch 1, side B follows and becomes ready
    #1 cfg.enable = 1'b1;
    repeat (3) @(posedge clk);
    expect_true("A standby after the enable", role[0] == ROLE_STANDBY && epoch[0] == 0);
    expect_true("B standby after the enable", role[1] == ROLE_STANDBY && epoch[1] == 0);
    wait_cycles(16);
    expect_true("A primary at epoch 1", role[0] == ROLE_PRIMARY && epoch[0] == 16'd1);
    expect_true("B standby at epoch 1", role[1] == ROLE_STANDBY && epoch[1] == 16'd1);
    expect_true("A settled", out_role[0] == ROLE_PRIMARY);
    expect_true("no pair trip on A", !trip_pair[0]);
    window(1, 1'b0, 0, '0, status);
    $display("[%0d] B PAIR_STATUS %08h", clocks, status);
    expect_true("B locked", status[4]);
    expect_true("B ready", status[3]);
    window(1, 1'b0, 6, '0, value);
    $display("[%0d] B tick error %0d", clocks, $signed(value));
    expect_true("B tick error within the lock", $signed(value) <= 16 && $signed(value) >= -16);
    expect_true("same cycle on both", cycle[0] == cycle[1]);

    // handover from A to B
    window(0, 1'b1, 1, 32'h1, value);
    wait_cycles(4);
    expect_true("B primary at epoch 2 after the handover",
                role[1] == ROLE_PRIMARY && epoch[1] == 16'd2);
    expect_true("A standby at epoch 2 after the handover",
                role[0] == ROLE_STANDBY && epoch[0] == 16'd2);
    window(0, 1'b0, 4, '0, value);
    expect_true("one release counted on A", value[7:0] == 8'd1);
    window(1, 1'b0, 4, '0, value);
    expect_true("one claim counted on B", value[31:24] == 8'd1);
    expect_true("no pair trip on B", !trip_pair[1]);
    wait_cycles(6);
    window(0, 1'b0, 0, '0, status);
    expect_true("A ready after the handover", status[3]);

    // loss of the primary B: A takes over ready at epoch 3
    #1 cut = 2'b10;
    wait_cycles(8);
    expect_true("A primary at epoch 3 after the loss", role[0] == ROLE_PRIMARY &&
                epoch[0] == 16'd3);
    window(0, 1'b0, 5, '0, value);
    expect_true("one takeover while ready and one while not ready counted",
                value[15:0] == 16'd1 && value[31:16] == 16'd1);

    // the link returns: B steps down to A's epoch
    #1 cut = 2'b00;
    wait_cycles(6);
    expect_true("B stepped down", role[1] == ROLE_STANDBY && epoch[1] == 16'd3);

    // a commit of the analog table on both hubs swaps on both; one on B alone is rejected
    wait_cycles(2);
    #1 commit[0][1] = 1'b1;
    commit[1][1] = 1'b1;
    commit_crc[0][1] = 32'hA11A;
    commit_crc[1][1] = 32'hA11A;
    @(posedge clk);
    #1 commit = '0;
    wait_cycles(3);
    expect_true("the analog table swapped on A", bank_active[0][1] == 32'hA11A && swaps[0] == 1);
    expect_true("the analog table swapped on B", bank_active[1][1] == 32'hA11A && swaps[1] == 1);
    window(1, 1'b0, 0, '0, status);
    expect_true("B still ready after the common commit", status[3]);
    #1 commit[1][2] = 1'b1;
    commit_crc[1][2] = 32'hB0B;
    @(posedge clk);
    #1 commit = '0;
    wait_cycles(4);
    window(1, 1'b0, 12, '0, value);
    expect_true("B waits for the primary", value[2]);
    wait_cycles(14);
    expect_true("B's own commit rejected", rejects[1] == 1 && bank_active[1][2] == 32'h3);
    window(1, 1'b0, 12, '0, value);
    expect_true("B shows the rejection", value[6:4] == 3'b100 && value[2:0] == 3'b000);

    // B acknowledges a handover, then trips before the release arrives: it refuses, and A
    // claims again at its own epoch
    wait_cycles(4);
    window(0, 1'b1, 1, 32'h1, value);
    wait (g_hub[1].u_pair.u_role.ack_q);
    @(posedge boundary[1]);
    repeat (5) @(posedge clk);
    #1 tripped[1] = 1'b1;
    trip_new[1] = 1'b1;
    @(posedge clk);
    #1 trip_new[1] = 1'b0;
    wait_cycles(3);
    expect_true("A primary again at epoch 3", role[0] == ROLE_PRIMARY && epoch[0] == 16'd3);
    expect_true("B still standby at epoch 3", role[1] == ROLE_STANDBY && epoch[1] == 16'd3);
    window(0, 1'b0, 4, '0, value);
    expect_true("A counts its release", value[7:0] == 8'd2);
    window(0, 1'b0, 0, '0, status);
    expect_true("A shows the refused release", status[25]);
    window(1, 1'b0, 4, '0, value);
    expect_true("B counts the refusal as a cancel", value[23:16] != 8'd0);
    #1 tripped[1] = 1'b0;

    // a trip of the primary A reaches B at once and takes its readiness
    wait_cycles(4);
    window(1, 1'b0, 0, '0, status);
    expect_true("B ready before the trip", status[3]);
    #1 tripped[0] = 1'b1;
    trip_new[0] = 1'b1;
    @(posedge clk);
    #1 trip_new[0] = 1'b0;
    repeat (200) @(posedge clk);
    expect_true("B shows the primary tripped", trip_primary[1]);
    expect_true("A shows nothing", !trip_primary[0]);
    wait_cycles(2);
    window(1, 1'b0, 0, '0, status);
    expect_true("B not ready while its tripped state differs", !status[3]);
    window(0, 1'b1, 1, 32'h1, value);
    window(0, 1'b0, 0, '0, status);
    expect_true("handover refused while tripped", status[11]);
    expect_true("A still primary", role[0] == ROLE_PRIMARY);

    // pairing disabled
    #1 cfg.enable = 1'b0;
    repeat (3) @(posedge clk);
    expect_true("alone after the disable", role[0] == ROLE_ALONE && role[1] == ROLE_ALONE &&
                epoch[0] == 0 && epoch[1] == 0);

    $display("checks %0d errors %0d", checks, errors);
    print_verdict();
    $finish;
  end

  initial begin
    repeat (WatchdogClocks) @(posedge clk);
    fail("watchdog");
    print_verdict();
    $finish;
  end

endmodule
