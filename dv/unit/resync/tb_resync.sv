module tb_resync;
  import ery_pkg::*;

  localparam int WatchdogClocks = 3_000_000;
  localparam int FullChunk = int'(StateChunkMaxWords);
  localparam int NoFault = -1;

  // donor misbehaviour, once per snapshot request
  typedef enum int {
    DF_NONE,
    DF_MUTE,
    DF_BAD_CRC,
    DF_BAD_INDEX,
    DF_NO_CREDIT,
    DF_BAD_DATA,
    DF_STALL
  } donor_fault_e;

  logic clk;
  logic rst_n;
  int errors;
  int checks;
  int clocks;

  // random numbers, xorshift so that every simulator draws the same stimulus
  logic [31:0] rng;

  function automatic logic [31:0] rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int urange(int low, int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // check codes written from their definitions, one word at a time from an all-ones start
  function automatic logic [31:0] crc32c_step(input logic [31:0] crc, input logic [31:0] word);
    for (int b = 0; b < 32; b++) begin
      crc = (crc[0] ^ word[b]) ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [63:0] crc64_step(input logic [63:0] crc, input logic [31:0] word);
    for (int b = 0; b < 32; b++) begin
      crc = (crc[0] ^ word[b]) ? ((crc >> 1) ^ 64'hC96C_5795_D787_0F42) : (crc >> 1);
    end
    return crc;
  endfunction

  // shared application state of the healthy channels at a tick
  localparam int ChunkMax = 256;

  int chunk_lens  [ChunkMax];
  int chunk_count;

  function automatic logic [31:0] state_word(input logic [31:0] cycle, input int index);
    logic [31:0] value;
    value = cycle * 32'h9E37_79B9 ^ 32'(index) * 32'h85EB_CA6B ^ 32'h5A5A_0F0F;
    value = value ^ (value >> 15);
    value = value * 32'h2C1B_3C6D;
    return value ^ (value >> 12);
  endfunction

  function automatic int snapshot_words();
    int total;
    total = 0;
    for (int i = 0; i < chunk_count; i++) total += chunk_lens[i];
    return total;
  endfunction

  // per-cycle values for the latest cycles, each slot tagged with its cycle
  localparam int CycleRing = 64;

  logic [63:0] hash_cache[CycleRing];
  logic [31:0] hash_tag[CycleRing];
  bit hash_valid[CycleRing];

  function automatic logic [63:0] state_hash(input logic [31:0] cycle);
    logic [63:0] crc;
    int slot;
    slot = int'(cycle % CycleRing);
    if (hash_valid[slot] && hash_tag[slot] == cycle) return hash_cache[slot];
    crc = 64'hFFFF_FFFF_FFFF_FFFF;
    for (int i = 0; i < snapshot_words(); i++) crc = crc64_step(crc, state_word(cycle, i));
    hash_cache[slot] = ~crc;
    hash_tag[slot]   = cycle;
    hash_valid[slot] = 1'b1;
    return ~crc;
  endfunction

  // units under test: the engine with copy A of the health manager and four links
  logic tick;
  logic [31:0] cycle;
  logic [31:0] eval_cycle;
  logic [31:0] timeout;
  logic standby;
  logic leave_primary;
  health_in_t hin;
  logic decide;
  logic [NumChan-1:0] frame_ok;
  cmp_result_t cmp;
  sw_cmd_t sw_cmd;
  resync_result_t result;
  health_out_t health;
  logic [NumChan-1:0][4:0] probation_count;
  logic [NumChan-1:0][7:0] persist_count;
  logic [31:0] degraded_remaining;
  logic decide_done;
  logic cmd_taken;
  logic health_event_valid;
  event_req_t health_event;
  logic sweep_valid;
  sweep_word_t sweep_word;

  logic [NumChan-1:0] side_valid;
  frame_type_e [NumChan-1:0] side_type;
  logic [NumChan-1:0][WordWidth-1:0] side_data;
  logic [NumChan-1:0] side_last;
  logic [NumChan-1:0] side_ok;
  logic [NumChan-1:0] relearn;
  logic [NumChan-1:0] rx_done;
  rx_status_t [NumChan-1:0] rx_status;

  logic [NumChan-1:0] cmd_valid;
  logic [NumChan-1:0] cmd_ready;
  cmd_hdr_t [NumChan-1:0] cmd_hdr;
  logic [NumChan-1:0][WordWidth-1:0] cmd_data;
  logic [NumChan-1:0] cmd_last;
  logic [NumChan-1:0] cmd_bad;
  logic [NumChan-1:0] cmd_sent;
  logic [NumChan-1:0][15:0] sync_skipped;

  win_req_t win_req;
  win_rsp_t win_rsp;
  logic irq;
  logic event_valid;
  event_req_t event_rec;
  logic ecc_corr;
  logic ecc_uncorr;
  logic mt_req;
  logic mt_access;
  logic mt_we;
  logic [8:0] mt_addr;
  logic [38:0] mt_wdata;
  logic [38:0] mt_rdata;
  logic mt_gnt;

  // hub to channel and channel to hub links
  logic [NumChan-1:0] tx_tvalid;
  logic [NumChan-1:0] tx_tready;
  logic [NumChan-1:0][WordWidth-1:0] tx_tdata;
  logic [NumChan-1:0] tx_tlast;
  logic [NumChan-1:0] rx_tvalid;
  logic [NumChan-1:0] rx_tready;
  logic [NumChan-1:0][WordWidth-1:0] rx_tdata;
  logic [NumChan-1:0] rx_tlast;

  rx_status_t [NumChan-1:0] rx_statuses;

  always_comb begin
    hin         = '0;
    hin.decide  = decide;
    hin.cmp     = cmp;
    hin.resync  = result;
    hin.cmd     = sw_cmd;
    hin.tripped = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      rx_status_t status;
      status          = '0;
      status.frame_ok = frame_ok[c];
      status.done     = frame_ok[c];
      status.crc      = !frame_ok[c];
      rx_statuses[c]  = status;
    end
    hin.rx_status = rx_statuses;
  end

  ery_health #(
      .Complement(1'b0)
  ) u_health (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .in_i                (hin),
      .persist_limit_i     (8'd3),
      .degraded_cycles_i   (32'd1000),
      .auto_resync_i       ('0),
      .test_en_i           (1'b0),
      .test_in_i           ('0),
      .test_cfg_i          ('0),
      .test_state_i        ('0),
      .test_xchg_i         (1'b0),
      .health_o            (health),
      .probation_count_o   (probation_count),
      .persist_count_o     (persist_count),
      .degraded_remaining_o(degraded_remaining),
      .decide_done_o       (decide_done),
      .cmd_taken_o         (cmd_taken),
      .event_valid_o       (health_event_valid),
      .event_o             (health_event),
      .next_o              ()
  );

  ery_resync dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tick_i         (tick),
      .cycle_i        (cycle),
      .eval_cycle_i   (eval_cycle),
      .timeout_i      (timeout),
      .standby_i      (standby),
      .leave_primary_i(leave_primary),
      .decide_i       (decide),
      .decide_done_i  (decide_done),
      .health_i       (health),
      .cmp_i          (cmp),
      .isolate_i      (sw_cmd.isolate),
      .result_o       (result),
      .sweep_valid_i  (sweep_valid),
      .sweep_word_i   (sweep_word),
      .side_valid_i   (side_valid),
      .side_type_i    (side_type),
      .side_data_i    (side_data),
      .side_last_i    (side_last),
      .side_ok_i      (side_ok),
      .relearn_o      (relearn),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_hdr_o      (cmd_hdr),
      .cmd_data_o     (cmd_data),
      .cmd_last_o     (cmd_last),
      .cmd_bad_o      (cmd_bad),
      .cmd_sent_i     (cmd_sent),
      .sync_skipped_i (sync_skipped),
      .win_req_i      (win_req),
      .win_rsp_o      (win_rsp),
      .irq_o          (irq),
      .event_valid_o  (event_valid),
      .event_o        (event_rec),
      .ecc_corr_o     (ecc_corr),
      .ecc_uncorr_o   (ecc_uncorr),
      .mt_req_i       (mt_req),
      .mt_access_i    (mt_access),
      .mt_we_i        (mt_we),
      .mt_addr_i      (mt_addr),
      .mt_wdata_i     (mt_wdata),
      .mt_rdata_o     (mt_rdata),
      .mt_gnt_o       (mt_gnt)
  );

  for (genvar c = 0; c < NumChan; c++) begin : g_link
    logic [NumCmdPorts-1:0] ready_ports;
    logic [NumCmdPorts-1:0] sent_ports;
    logic unused_agreed;
    logic [1:0] agreed_slot;
    logic [7:0] agreed_index;
    logic rx_wr_en;
    logic rx_wr_bank;
    logic [ImageAddrWidth-1:0] rx_wr_addr;
    logic [WordWidth-1:0] rx_wr_data;

    ery_chan_tx #(
        .ChanId(c)
    ) u_tx (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .tick_i         (tick),
        .cycle_i        (cycle),
        .health_i       (health),
        .tripped_i      (1'b0),
        .role_i         (ROLE_ALONE),
        .side_i         (1'b0),
        .epoch_i        ('0),
        .agreed_req_o   (unused_agreed),
        .agreed_slot_o  (agreed_slot),
        .agreed_index_o (agreed_index),
        .agreed_gnt_i   (1'b0),
        .agreed_rvalid_i(1'b0),
        .agreed_rdata_i ('0),
        .agreed_valid_i ('0),
        .cmd_valid_i    ({1'b0, cmd_valid[c]}),
        .cmd_ready_o    (ready_ports),
        .cmd_hdr_i      ({cmd_hdr_t'('0), cmd_hdr[c]}),
        .cmd_data_i     ({32'd0, cmd_data[c]}),
        .cmd_last_i     ({1'b0, cmd_last[c]}),
        .cmd_bad_i      ({1'b0, cmd_bad[c]}),
        .cmd_sent_o     (sent_ports),
        .m_tvalid_o     (tx_tvalid[c]),
        .m_tready_i     (tx_tready[c]),
        .m_tdata_o      (tx_tdata[c]),
        .m_tlast_o      (tx_tlast[c]),
        .sync_skipped_o (sync_skipped[c])
    );

    assign cmd_ready[c] = ready_ports[CmdPortResync];
    assign cmd_sent[c]  = sent_ports[CmdPortResync];

    ery_chan_rx #(
        .ChanId(c)
    ) u_rx (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .s_tvalid_i  (rx_tvalid[c]),
        .s_tready_o  (rx_tready[c]),
        .s_tdata_i   (rx_tdata[c]),
        .s_tlast_i   (rx_tlast[c]),
        .win_active_i(1'b0),
        .win_cycle_i ('0),
        .win_bank_i  (1'b0),
        .freeze_i    (1'b0),
        .relearn_i   (relearn[c]),
        .done_o      (rx_done[c]),
        .status_o    (rx_status[c]),
        .wr_en_o     (rx_wr_en),
        .wr_bank_o   (rx_wr_bank),
        .wr_addr_o   (rx_wr_addr),
        .wr_data_o   (rx_wr_data),
        .side_valid_o(side_valid[c]),
        .side_type_o (side_type[c]),
        .side_data_o (side_data[c]),
        .side_last_o (side_last[c]),
        .side_ok_o   (side_ok[c])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) clocks++;

  initial begin : watchdog
    wait (clocks > WatchdogClocks);
    $error("watchdog expired");
    $fatal(1, "TEST FAILED");
  end

  // hub to channel backpressure
  int ready_percent[NumChan];
  bit hold_low[NumChan];

  always @(negedge clk) begin
    for (int c = 0; c < NumChan; c++) begin
      tx_tready[c] <= !hold_low[c] && (urange(1, 100) <= ready_percent[c]);
    end
  end

  // channel models: frames towards the hub, a ring of beats per channel with the last flag on
  // top of each word
  localparam int SendDepth = 2048;
  localparam int FrameMax = 1024;

  logic [32:0] send_beats[NumChan][SendDepth];
  int send_head[NumChan];
  int send_tail[NumChan];
  int send_seq[NumChan];

  // frame being built, without its check word
  logic [31:0] out_words[FrameMax];
  int out_len;

  function automatic bit send_idle(input int c);
    return send_head[c] == send_tail[c];
  endfunction

  always @(negedge clk) begin
    logic [32:0] beat;
    for (int c = 0; c < NumChan; c++) begin
      if (rx_tvalid[c] && rx_tready[c]) send_head[c]++;
    end
    for (int c = 0; c < NumChan; c++) begin
      beat = send_beats[c][send_head[c]%SendDepth];
      rx_tvalid[c] <= !send_idle(c);
      rx_tdata[c]  <= !send_idle(c) ? beat[31:0] : '0;
      rx_tlast[c]  <= !send_idle(c) ? beat[32] : 1'b0;
    end
  end

  function automatic void out_clear();
    out_len = 0;
  endfunction

  function automatic void out_push(input logic [31:0] word);
    out_words[out_len] = word;
    out_len++;
  endfunction

  function automatic void send_beat(input int c, input logic [31:0] word, input bit last);
    if (send_tail[c] - send_head[c] == SendDepth) begin
      errors++;
      $error("link %0d: more than %0d beats waiting", c, SendDepth);
      return;
    end
    send_beats[c][send_tail[c]%SendDepth] = {last, word};
    send_tail[c]++;
  endfunction

  // the frame in out_words with its check word
  function automatic void send_frame(input int c, input bit good_crc);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < out_len; i++) crc = crc32c_step(crc, out_words[i]);
    crc = ~crc;
    if (!good_crc) crc = ~crc;
    for (int i = 0; i < out_len; i++) send_beat(c, out_words[i], 1'b0);
    send_beat(c, crc, 1'b1);
    send_seq[c]++;
  endfunction

  // donor side of every channel, from the donor rules of the protocol
  bit donor_active[NumChan];
  logic [31:0] donor_cycle[NumChan];
  int donor_next[NumChan];
  int donor_credits[NumChan];
  int donor_credit_index[NumChan];
  int credits_seen[NumChan];
  int snap_requests[NumChan];
  bit fault_used[NumChan];
  donor_fault_e donor_fault;
  int fault_chunk;
  int stale_chunk_cycle;

  function automatic void send_chunk(input int c, input int index, input bit last, input int len,
                                     input logic [31:0] snap_cycle, input int offset,
                                     input bit good_crc, input int flip);
    hdr_word2_t word2;
    word2 = '0;
    word2.length = 16'(len);
    word2.chunk_index = 8'(index);
    word2.last_chunk = last;
    out_clear();
    out_push({FT_STATE, 8'(c), 16'(send_seq[c])});
    out_push(snap_cycle);
    out_push(word2);
    for (int i = 0; i < len; i++) begin
      out_push(state_word(snap_cycle, offset + i) ^ ((i == flip) ? 32'h0000_0100 : 32'h0));
    end
    send_frame(c, good_crc);
  endfunction

  function automatic int chunk_offset(input int index);
    int offset;
    offset = 0;
    for (int i = 0; i < index; i++) offset += chunk_lens[i];
    return offset;
  endfunction

  // one chunk at a time, each as soon as the link is free and a credit is held
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumChan; c++) begin
        int index;
        bit last;
        bit faulty;
        if (!donor_active[c] || !send_idle(c)) continue;
        index  = donor_next[c];
        last   = index == chunk_count - 1;
        faulty = !fault_used[c] && index == fault_chunk;
        if (donor_fault == DF_MUTE) continue;
        if (donor_fault == DF_STALL && index >= fault_chunk) continue;
        if (stale_chunk_cycle != 0) begin
          send_chunk(c, 0, 1'b0, chunk_lens[0], 32'(stale_chunk_cycle), 0, 1'b1, -1);
          stale_chunk_cycle = 0;
          continue;
        end
        if (donor_fault == DF_NO_CREDIT && faulty && donor_credits[c] == 0) begin
          fault_used[c] = 1;
        end else if (donor_credits[c] == 0) begin
          continue;
        end else begin
          donor_credits[c]--;
        end
        if (faulty && donor_fault == DF_BAD_CRC) begin
          fault_used[c] = 1;
          send_chunk(c, index, last, chunk_lens[index], donor_cycle[c], chunk_offset(index), 1'b0,
                     -1);
        end else if (faulty && donor_fault == DF_BAD_INDEX) begin
          fault_used[c] = 1;
          send_chunk(c, index + 1, last, chunk_lens[index], donor_cycle[c], chunk_offset(index),
                     1'b1, -1);
        end else if (faulty && donor_fault == DF_BAD_DATA) begin
          fault_used[c] = 1;
          send_chunk(c, index, last, chunk_lens[index], donor_cycle[c], chunk_offset(index), 1'b1,
                     chunk_lens[index] / 2);
        end else begin
          send_chunk(c, index, last, chunk_lens[index], donor_cycle[c], chunk_offset(index), 1'b1,
                     -1);
        end
        donor_next[c]++;
        if (last) begin
          donor_active[c]  = 0;
          donor_credits[c] = 0;
        end
      end
    end
  end

  // rejoining side of every channel, from the rejoiner rules of the protocol
  typedef enum int {
    MK_COMMIT,
    MK_ABORT
  } marker_e;

  bit rejoin_loading[NumChan];
  bit rejoin_got_last[NumChan];
  int rejoin_next[NumChan];
  logic [31:0] rejoin_cycle[NumChan];
  localparam int MarkerDepth = 16;

  logic [31:0] rejoin_data[NumChan][SnapshotMaxWords];
  int rejoin_len[NumChan];
  marker_e markers[NumChan][MarkerDepth];
  int marker_head[NumChan];
  int marker_tail[NumChan];
  int starts[NumChan];
  int forwarded[NumChan];
  int discarded[NumChan];
  bit discard_allowed[NumChan];
  int commits_loaded[NumChan];
  int relearns[NumChan];
  int link_seq[NumChan];
  logic [31:0] link_frame[NumChan][FrameMax];
  int link_len[NumChan];
  int last_forward_clock;
  int start_tick_clock;

  function automatic void link_error(input int c, input string message);
    errors++;
    $error("link %0d: %s", c, message);
  endfunction

  function automatic void push_marker(input int c, input marker_e marker);
    if (marker_tail[c] - marker_head[c] == MarkerDepth) begin
      link_error(c, "too many markers waiting");
      return;
    end
    markers[c][marker_tail[c]%MarkerDepth] = marker;
    marker_tail[c]++;
  endfunction

  // the whole frame held in link_frame
  function automatic void rejoin_frame(input int c);
    hdr_word2_t word2;
    frame_type_e ftype;
    int len;
    ftype = frame_type_e'(link_frame[c][0][31:24]);
    word2 = hdr_word2_t'(link_frame[c][2]);
    len   = int'(word2.length);
    case (ftype)
      FT_SYNC: ;
      FT_SNAP_REQ: begin
        snap_requests[c]++;
        if (link_frame[c][1] != link_frame[c][3])
          link_error(c, "snapshot request cycle words differ");
        donor_active[c] = 1;
        donor_cycle[c] = link_frame[c][3];
        donor_next[c] = 0;
        donor_credits[c] = 0;
        donor_credit_index[c] = 0;
        fault_used[c] = 0;
      end
      FT_CREDIT: begin
        credits_seen[c]++;
        if (donor_active[c]) begin
          if (link_frame[c][3] != 32'(donor_credit_index[c])) begin
            link_error(c, $sformatf(
                       "credit for chunk %0d, expected %0d", link_frame[c][3], donor_credit_index[c]
                       ));
          end
          donor_credit_index[c]++;
          donor_credits[c]++;
          if (donor_credits[c] > 2 && donor_fault != DF_NO_CREDIT) begin
            link_error(c, "donor holds more credits than the buffer");
          end
        end
      end
      FT_START: begin
        starts[c]++;
        if (rejoin_loading[c]) link_error(c, "FT_START during a transfer");
        rejoin_loading[c] = 1;
        rejoin_got_last[c] = 0;
        rejoin_next[c] = 0;
        rejoin_cycle[c] = link_frame[c][3];
        rejoin_len[c] = 0;
        if (link_frame[c][1] != link_frame[c][3] || len != 2) link_error(c, "FT_START words");
      end
      FT_STATE_FWD: begin
        forwarded[c]++;
        last_forward_clock = clocks;
        if (!rejoin_loading[c] || rejoin_got_last[c]) link_error(c, "chunk outside a transfer");
        if (int'(word2.chunk_index) != rejoin_next[c]) begin
          link_error(c, $sformatf("chunk %0d, expected %0d", word2.chunk_index, rejoin_next[c]));
        end
        if (link_frame[c][1] != rejoin_cycle[c]) link_error(c, "chunk of another cycle");
        rejoin_next[c]++;
        rejoin_got_last[c] = word2.last_chunk;
        for (int i = 0; i < len && rejoin_len[c] < SnapshotMaxWords; i++) begin
          rejoin_data[c][rejoin_len[c]] = link_frame[c][3+i];
          rejoin_len[c]++;
        end
      end
      FT_COMMIT, FT_ABORT: begin
        if (!rejoin_loading[c]) link_error(c, "marker outside a transfer");
        if (link_frame[c][1] != rejoin_cycle[c] || link_frame[c][3] != rejoin_cycle[c] || len != 1) begin
          link_error(c, "marker cycle");
        end
        if (ftype == FT_COMMIT) begin
          bit same;
          if (!rejoin_got_last[c]) link_error(c, "FT_COMMIT without the last chunk");
          same = rejoin_len[c] == snapshot_words();
          for (int i = 0; same && i < rejoin_len[c]; i++) begin
            same = rejoin_data[c][i] == state_word(rejoin_cycle[c], i);
          end
          if (!same) link_error(c, "FT_COMMIT without the donor's snapshot");
          commits_loaded[c]++;
          push_marker(c, MK_COMMIT);
        end else begin
          push_marker(c, MK_ABORT);
        end
        rejoin_loading[c] = 0;
      end
      default: link_error(c, $sformatf("unexpected frame type %h", ftype));
    endcase
  endfunction

  // every hub frame must be whole: length, channel, sequence and CRC
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChan; c++) begin
        link_seq[c] = 0;
        link_len[c] = 0;
      end
    end else begin
      for (int c = 0; c < NumChan; c++) begin
        if (relearn[c]) relearns[c]++;
        if (tx_tvalid[c] && tx_tready[c]) begin
          if (link_len[c] < FrameMax) link_frame[c][link_len[c]] = tx_tdata[c];
          link_len[c]++;
          if (tx_tlast[c]) begin
            logic [31:0] crc;
            int size;
            size = (link_len[c] < FrameMax) ? link_len[c] : FrameMax;
            crc  = 32'hFFFF_FFFF;
            for (int i = 0; i < size - 1; i++) crc = crc32c_step(crc, link_frame[c][i]);
            crc = ~crc;
            checks++;
            if (link_len[c] < 4 || link_len[c] != int'(link_frame[c][2][15:0]) + 4 ||
                link_frame[c][0][23:16] != 8'(c) || link_frame[c][0][15:0] != 16'(link_seq[c])) begin
              link_error(
                  c, $sformatf(
                  "cut or damaged frame of %0d words, header %h", link_len[c], link_frame[c][0]));
            end else if (link_frame[c][size-1] == crc) begin
              rejoin_frame(c);
            end else if (discard_allowed[c] && link_frame[c][0][31:24] == FT_STATE_FWD &&
                         link_frame[c][size-1] == ~crc) begin
              // the rejoining channel drops a chunk sent with its check word inverted
              hdr_word2_t word2;
              word2 = hdr_word2_t'(link_frame[c][2]);
              discarded[c]++;
              if (int'(word2.chunk_index) >= chunk_count ||
                  int'(word2.length) != chunk_lens[word2.chunk_index]) begin
                link_error(c, "discarded chunk lost its declared length");
              end
            end else begin
              link_error(c, $sformatf(
                         "bad check word on a frame of type %h", link_frame[c][0][31:24]));
            end
            link_seq[c]++;
            link_len[c] = 0;
          end
        end
      end
    end
  end

  // progress trace on request
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (tick)
        $display(
            "%0d tick %0d phase %0d queue %0d states %h",
            clocks,
            cycle,
            dut.phase_q,
            dut.u_queue.queue_count_q,
            health.state
        );
      if (decide_done)
        $display("%0d decided states %h voting %b", clocks, health.state, health.voting);
      if (event_valid) $display("%0d record %h", clocks, event_rec.data);
      for (int c = 0; c < NumChan; c++) begin
        if (side_valid[c] && side_last[c])
          $display("%0d side %0d end ok %b", clocks, c, side_ok[c]);
      end
      for (int c = 0; c < NumChan; c++) begin
        logic [WordWidth-1:0] beat;
        beat = tx_tdata[c];
        if (tx_tvalid[c] && tx_tready[c] && link_len[c] == 0 && beat[31:24] != FT_SYNC)
          $display("%0d link %0d frame type %h", clocks, c, beat[31:24]);
      end
    end
  end

  // verdicts of the side stream frames, by channel
  int side_good[NumChan];
  int side_bad [NumChan];

  always @(posedge clk) begin
    for (int c = 0; c < NumChan; c++) begin
      if (rst_n && side_valid[c] && side_last[c]) begin
        if (side_ok[c]) side_good[c]++;
        else side_bad[c]++;
      end
    end
  end

  // a channel that jumps its link sequence, as a rejoined one may
  task automatic jump_sequence(input int c, input int jump, output bit good);
    int good_before;
    int bad_before;
    good_before = side_good[c];
    bad_before  = side_bad[c];
    send_seq[c] = send_seq[c] + jump;
    out_clear();
    out_push({FT_LOOPBACK, 8'(c), 16'(send_seq[c])});
    out_push(cycle);
    out_push(32'd1);
    out_push(32'h1234_5678);
    send_frame(c, 1'b1);
    repeat (30) @(negedge clk);
    check(side_good[c] + side_bad[c] == good_before + bad_before + 1, "loopback frame not seen");
    good = side_good[c] == good_before + 1;
  endtask

  // records and interrupts
  localparam int RecordMax = 256;

  event_req_t records[RecordMax];
  int record_count;
  int irqs;
  int corr_pulses;
  int uncorr_pulses;

  always @(posedge clk) begin
    if (rst_n && ecc_corr) corr_pulses++;
    if (rst_n && ecc_uncorr) uncorr_pulses++;
  end

  always @(posedge clk) begin
    if (rst_n && event_valid) begin
      if (record_count < RecordMax) records[record_count] = event_rec;
      else begin
        errors++;
        $error("more than %0d records held", RecordMax);
      end
      record_count++;
    end
    if (rst_n && irq) irqs++;
    if (rst_n) begin
      checks++;
      if (irq != event_valid) begin
        errors++;
        $error("interrupt and record apart");
      end
    end
  end

  // cycle sequencer and health inputs
  int period;
  int decide_delay;
  bit ticks_on;
  int decisions;
  bit [NumChan-1:0] pending_isolate;
  bit [NumChan-1:0] pending_resync;

  // channel sets planned for a decision, and the clock and states of each decision, by cycle
  bit [NumChan-1:0] fail_at[CycleRing];
  bit [NumChan-1:0] minor_at[CycleRing];
  bit [NumChan-1:0] isolate_at[CycleRing];
  logic [31:0] plan_tag[CycleRing];
  bit plan_valid[CycleRing];
  int eval_clock[CycleRing];
  chan_state_e [NumChan-1:0] state_after[CycleRing];
  logic [31:0] decided_tag[CycleRing];
  bit decided_valid[CycleRing];
  logic [31:0] eval_tag[CycleRing];
  bit eval_valid[CycleRing];

  function automatic int ring_slot(input logic [31:0] k);
    return int'(k % CycleRing);
  endfunction

  // a new plan for a cycle clears what an older cycle left in its slot
  function automatic void plan_open(input logic [31:0] k);
    if (plan_valid[ring_slot(k)] && plan_tag[ring_slot(k)] == k) return;
    fail_at[ring_slot(k)] = '0;
    minor_at[ring_slot(k)] = '0;
    isolate_at[ring_slot(k)] = '0;
    plan_tag[ring_slot(k)] = k;
    plan_valid[ring_slot(k)] = 1'b1;
  endfunction

  function automatic void plan_fail(input logic [31:0] k, input bit [NumChan-1:0] set);
    plan_open(k);
    fail_at[ring_slot(k)] = set;
  endfunction

  function automatic void plan_minor(input logic [31:0] k, input bit [NumChan-1:0] set);
    plan_open(k);
    minor_at[ring_slot(k)] = set;
  endfunction

  function automatic void plan_isolate(input logic [31:0] k, input bit [NumChan-1:0] set);
    plan_open(k);
    isolate_at[ring_slot(k)] = set;
  endfunction

  function automatic bit planned(input logic [31:0] k);
    return plan_valid[ring_slot(k)] && plan_tag[ring_slot(k)] == k;
  endfunction

  function automatic bit eval_known(input logic [31:0] k);
    return eval_valid[ring_slot(k)] && eval_tag[ring_slot(k)] == k;
  endfunction

  function automatic bit state_known(input logic [31:0] k);
    return decided_valid[ring_slot(k)] && decided_tag[ring_slot(k)] == k;
  endfunction

  task automatic decision(input logic [31:0] k);
    logic [63:0] hash;
    hash = state_hash(k);
    eval_cycle = k;
    eval_clock[ring_slot(k)] = clocks;
    eval_tag[ring_slot(k)] = k;
    eval_valid[ring_slot(k)] = 1'b1;
    @(negedge clk);
    sweep_valid = 1'b1;
    sweep_word = '0;
    sweep_word.pass = PASS_COMPARE;
    sweep_word.addr = ImageAddrWidth'(HashBase);
    sweep_word.data = {NumChan{hash[31:0]}};
    @(negedge clk);
    sweep_word.addr = ImageAddrWidth'(HashBase + 1);
    sweep_word.data = {NumChan{hash[63:32]}};
    @(negedge clk);
    sweep_valid = 1'b0;
    frame_ok = ~(planned(k) ? fail_at[ring_slot(k)] : '0);
    cmp = '0;
    cmp.compared = frame_ok;
    cmp.hash_major = frame_ok & ~(planned(k) ? minor_at[ring_slot(k)] : '0);
    cmp.demand_major = frame_ok;
    sw_cmd = '0;
    sw_cmd.isolate = pending_isolate | (planned(k) ? isolate_at[ring_slot(k)] : '0);
    sw_cmd.resync = pending_resync;
    pending_isolate = '0;
    pending_resync = '0;
    decide = 1'b1;
    @(negedge clk);
    decide = 1'b0;
    sw_cmd = '0;
    while (!decide_done) @(negedge clk);
    decisions++;
    state_after[ring_slot(k)]   = health.state;
    decided_tag[ring_slot(k)]   = k;
    decided_valid[ring_slot(k)] = 1'b1;

    // the health records of one decision leave one per clock
    repeat (2 * NumChan + 2) @(negedge clk);
  endtask

  logic [31:0] last_decided;
  bit sequencer_busy;

  initial begin : sequencer
    sequencer_busy = 0;
    forever begin
      @(negedge clk);
      sequencer_busy = 0;
      if (ticks_on && rst_n) begin
        sequencer_busy = 1;
        tick = 1'b1;
        cycle = cycle + 1;
        @(negedge clk);
        tick = 1'b0;
        repeat (decide_delay) @(negedge clk);
        decision(cycle);
        last_decided = cycle;
        repeat (period - decide_delay - 8) @(negedge clk);
      end
    end
  end

  // register window
  task automatic read_reg(input int index, output logic [31:0] value, output logic err);
    @(negedge clk);
    win_req = '0;
    win_req.valid = 1'b1;
    win_req.index = WindowIndexWidth'(index);
    do @(posedge clk); while (!win_rsp.ready);
    value = win_rsp.rdata;
    err   = win_rsp.err;
    @(negedge clk);
    win_req = '0;
  endtask

  // test scaffolding
  int expect_started;
  int expect_committed;
  int expect_aborts[NumResyncAborts];
  int expect_uncorr;

  task automatic reset_bench();
    ticks_on = 0;
    @(negedge clk);
    while (sequencer_busy) @(negedge clk);
    rst_n = 1'b0;
    tick = 1'b0;
    decide = 1'b0;
    sweep_valid = 1'b0;
    sweep_word = '0;
    frame_ok = '1;
    cmp = '0;
    sw_cmd = '0;
    win_req = '0;
    mt_req = 1'b0;
    mt_access = 1'b0;
    mt_we = 1'b0;
    mt_addr = '0;
    mt_wdata = '0;
    cycle = 32'd100;
    eval_cycle = 32'd0;
    timeout = 32'd16;
    standby = 1'b0;
    leave_primary = 1'b0;
    period = 3000;
    decide_delay = 600;
    donor_fault = DF_NONE;
    fault_chunk = NoFault;
    stale_chunk_cycle = 0;
    pending_isolate = '0;
    pending_resync = '0;
    for (int i = 0; i < CycleRing; i++) begin
      plan_valid[i] = 1'b0;
      decided_valid[i] = 1'b0;
      eval_valid[i] = 1'b0;
      hash_valid[i] = 1'b0;
    end
    record_count = 0;
    irqs = 0;
    corr_pulses = 0;
    uncorr_pulses = 0;
    expect_uncorr = 0;
    expect_started = 0;
    expect_committed = 0;
    for (int r = 0; r < NumResyncAborts; r++) expect_aborts[r] = 0;
    for (int c = 0; c < NumChan; c++) begin
      ready_percent[c] = 100;
      hold_low[c] = 0;
      send_head[c] = 0;
      send_tail[c] = 0;
      send_seq[c] = 0;
      donor_active[c] = 0;
      donor_credits[c] = 0;
      credits_seen[c] = 0;
      snap_requests[c] = 0;
      rejoin_loading[c] = 0;
      rejoin_len[c] = 0;
      marker_head[c] = 0;
      marker_tail[c] = 0;
      starts[c] = 0;
      forwarded[c] = 0;
      discarded[c] = 0;
      discard_allowed[c] = 0;
      commits_loaded[c] = 0;
      relearns[c] = 0;
      side_good[c] = 0;
      side_bad[c] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a first frame on every link lets each receiver find the frame boundary
    for (int c = 0; c < NumChan; c++) begin
      out_clear();
      out_push({FT_LOOPBACK, 8'(c), 16'(send_seq[c])});
      out_push(32'd0);
      out_push(32'd0);
      send_frame(c, 1'b1);
    end
    repeat (600) @(negedge clk);

    // start-up probation, then every channel votes
    for (int i = 0; i <= int'(ProbationCycles); i++) decision(cycle);
    check(health.voting == '1, "channels did not come up");
  endtask

  // isolate and request a resync of the named channels, one decision each
  task automatic send_to_resync(input logic [NumChan-1:0] mask);
    chan_state_e [NumChan-1:0] states;
    pending_isolate = mask;
    decision(cycle);
    pending_resync = mask;
    decision(cycle);
    states = health.state;
    for (int c = 0; c < NumChan; c++) begin
      if (mask[c]) check(states[c] == CH_RESYNC, $sformatf("channel %0d not in RESYNC", c));
    end
  endtask

  task automatic wait_idle(input int limit);
    logic [31:0] status;
    logic err;
    int waited;
    waited = 0;
    do begin
      repeat (200) @(negedge clk);
      waited += 200;
      read_reg(0, status, err);
    end while ((status[1:0] != 2'd0 || status[11:8] != '0) && waited < limit);
    check(status[1:0] == 2'd0, $sformatf("engine not idle after %0d clocks", waited));
  endtask

  // one resync ended as expected: marker, state, record, counters
  task automatic expect_result(input int rejoiner, input int donor, input resync_code_e code,
                               input logic [31:0] snap_cycle);
    event_req_t record;
    chan_state_e [NumChan-1:0] states;
    bit found;
    found = 0;
    for (int i = 0; i < record_count; i++) begin
      record = records[i];
      if (record.etype == EV_RESYNC && int'(record.aux) == rejoiner) begin
        for (int j = i; j + 1 < record_count; j++) records[j] = records[j+1];
        record_count--;
        found = 1;
        break;
      end
    end
    check(found, $sformatf("no EV_RESYNC record for channel %0d", rejoiner));
    if (found) begin
      check(record.data[3:0] == code, $sformatf(
            "result code %0d, expected %0d", record.data[3:0], code));
      check(int'(record.data[5:4]) == donor, $sformatf(
            "record donor %0d, expected %0d", record.data[5:4], donor));
      check(record.data[31:16] == snap_cycle[15:0], "record cycle");
      check(int'(record.data[15:8]) <= forwarded[rejoiner] + discarded[rejoiner],
            "record counts unforwarded chunks");
    end
    check(marker_tail[rejoiner] != marker_head[rejoiner], $sformatf(
          "no marker reached channel %0d", rejoiner));
    if (marker_tail[rejoiner] != marker_head[rejoiner]) begin
      marker_e marker;
      marker = markers[rejoiner][marker_head[rejoiner]%MarkerDepth];
      marker_head[rejoiner]++;
      check(marker == ((code == RS_COMMIT) ? MK_COMMIT : MK_ABORT), $sformatf(
            "marker %s for code %0d", marker.name(), code));
    end
    states = health.state;
    if (code == RS_COMMIT) begin
      expect_committed++;
      check(states[rejoiner] == CH_PROBATION, "committed channel not in PROBATION");
    end else begin
      expect_aborts[int'(code)-1]++;
      check(states[rejoiner] == CH_ISOLATED, $sformatf(
            "aborted channel in state %0d", states[rejoiner]));
    end
  endtask

  task automatic check_counters();
    int aborts;
    logic [31:0] value;
    logic err;
    read_reg(2, value, err);
    check(!err && int'(value[15:0]) == expect_started && int'(value[31:16]) == expect_committed,
          $sformatf(
          "RESYNC_COUNT %h, expected %0d started %0d committed",
          value,
          expect_started,
          expect_committed
          ));
    for (int r = 0; r < 3; r++) begin
      logic [31:0] expected;
      read_reg(3 + r, value, err);
      expected = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * r + b < NumResyncAborts) expected[8*b+:8] = 8'(expect_aborts[4*r+b]);
      end
      check(!err && value == expected, $sformatf(
            "RESYNC_ABORTS%0d %h, expected %h", r, value, expected));
    end
    read_reg(6, value, err);
    check(!err && value == {sync_skipped[1], sync_skipped[0]}, "SYNC_SKIPPED0");
    read_reg(7, value, err);
    check(!err && value == {sync_skipped[3], sync_skipped[2]}, "SYNC_SKIPPED1");
    read_reg(8, value, err);
    check(!err && value == {16'(expect_uncorr), 16'd0}, $sformatf(
          "RESYNC_ECC %h, expected %0d uncorrectable and no corrected", value, expect_uncorr));
    check(corr_pulses == 0 && uncorr_pulses == expect_uncorr, $sformatf(
          "%0d corrected and %0d uncorrectable buffer reads", corr_pulses, uncorr_pulses));
    read_reg(9, value, err);
    check(err, "unmapped index answered without error");
    @(negedge clk);
    win_req = '0;
    win_req.valid = 1'b1;
    win_req.write = 1'b1;
    win_req.index = '0;
    do @(posedge clk); while (!win_rsp.ready);
    check(win_rsp.err, "write to a read-only register accepted");
    @(negedge clk);
    win_req = '0;
    check(record_count == 0, $sformatf("%0d unexpected records", record_count));
    aborts = 0;
    for (int r = 0; r < NumResyncAborts; r++) aborts += expect_aborts[r];
    check(irqs == expect_committed + aborts, "interrupt count");
  endtask

  function automatic void uniform_chunks(input int count, input int len);
    chunk_count = count;
    for (int i = 0; i < count; i++) chunk_lens[i] = len;
  endfunction

  function automatic void random_chunks(input int count);
    chunk_count = count;
    for (int i = 0; i < count; i++) chunk_lens[i] = urange(1, FullChunk);
  endfunction

  // Icarus 13 gives the port of an array word named in a wait to the first automatic task that
  // names it, and a wait on that word in another automatic task then never wakes. These waits
  // therefore sit in static tasks.
  task wait_forwarded(input int c, input int count);
    wait (forwarded[c] == count);
  endtask

  task wait_snap_requests(input int c, input int count);
    wait (snap_requests[c] == count);
  endtask

  // wait for the start of the resync of a channel and return its snapshot cycle
  task automatic wait_start(input int rejoiner, output logic [31:0] snap_cycle);
    int started_before;
    started_before = starts[rejoiner];
    ticks_on = 1;
    wait (dut.phase_q == 2'd1 && int'(dut.chan_q) == rejoiner);
    start_tick_clock = clocks;
    snap_cycle = cycle;
    expect_started++;
  endtask

  task automatic finish_resync(input int rejoiner, input int donor, input resync_code_e code,
                               input logic [31:0] snap_cycle, input int limit);
    int waited;
    waited = 0;
    while (record_count == 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < limit, "no result within the limit");
    repeat (50) @(negedge clk);
    while (dut.phase_q != 2'd0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    expect_result(rejoiner, donor, code, snap_cycle);
  endtask

  // tests
  task automatic test_commit_full();
    logic [31:0] k;
    int clocks_used;
    reset_bench();
    $display("commit of a 64 KiB snapshot, rejoiner link ready half the time");
    period = 64_000;
    decide_delay = 6_000;
    uniform_chunks(int'(SnapshotMaxChunks), FullChunk);
    ready_percent[3] = 50;
    begin
      bit good;
      jump_sequence(2, 0, good);
      check(good, "first loopback frame of channel 2");
      jump_sequence(3, 0, good);
      check(good, "first loopback frame of channel 3");
    end
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait_forwarded(3, int'(SnapshotMaxChunks));
    clocks_used = last_forward_clock - start_tick_clock;
    $display("64 KiB transfer: last forwarded beat %0d clocks after the start tick", clocks_used);
    finish_resync(3, 0, RS_COMMIT, k, 200_000);
    check(commits_loaded[3] == 1, "snapshot not loaded");
    check(relearns[3] == 1, "receiver of the rejoined channel did not relearn");
    check(credits_seen[0] <= int'(SnapshotMaxChunks) + 1, "more credits than chunks plus one");
    check(clocks_used < period, "transfer did not end before the next tick");

    // the receiver of the rejoined channel learns a new sequence, the others keep theirs
    begin
      bit good;
      jump_sequence(3, 500, good);
      check(good, "rejoined channel's receiver did not relearn its sequence");
      jump_sequence(2, 500, good);
      check(!good, "a sequence jump on a channel that did not rejoin went unnoticed");
    end
    ticks_on = 0;
    wait_idle(10_000);
    check_counters();
  endtask

  task automatic test_queue_random();
    logic [31:0] k;
    reset_bench();
    $display("two channels queued, random chunk sizes and backpressure");
    period = 12_000;
    decide_delay = 1_000;
    random_chunks(7);
    ready_percent[1] = 35;
    ready_percent[2] = 70;
    ready_percent[0] = 80;
    send_to_resync(4'b0110);
    wait_start(1, k);
    finish_resync(1, 0, RS_COMMIT, k, 100_000);
    random_chunks(5);
    for (int i = 0; i < CycleRing; i++) hash_valid[i] = 1'b0;
    wait_start(2, k);
    finish_resync(2, 0, RS_COMMIT, k, 100_000);
    check(relearns[1] == 1 && relearns[2] == 1, "relearn pulses");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // a donor fault while the snapshot is in flight
  task automatic test_abort(input string name, input resync_code_e code, input donor_fault_e fault,
                            input int chunk);
    logic [31:0] k;
    reset_bench();
    $display("abort: %s", name);
    period = 8_000;
    decide_delay = 500;
    timeout = 32'd4;
    uniform_chunks(6, 200);
    ready_percent[3] = 10;
    donor_fault = fault;
    fault_chunk = chunk;
    send_to_resync(4'b1000);

    // faults at decision k or k+1 land while the chunks are still moving
    case (code)
      RS_DONOR:     plan_fail(cycle + 1, 4'b0001);
      RS_PAIR_HASH: plan_minor(cycle + 1, 4'b0001);
      RS_PAIR_LOST: plan_fail(cycle + 2, 4'b0110);
      RS_ISOLATE:   plan_isolate(cycle + 2, 4'b1000);
      default:      ;
    endcase
    wait_start(3, k);
    finish_resync(3, 0, code, k, 200_000);
    ticks_on = 0;
    wait_idle(40_000);
    check(commits_loaded[3] == 0, "snapshot loaded after an abort");
    check(starts[3] == 1, "FT_START count");
    check(relearns[3] == 0, "relearn after an abort");
    check_counters();
  endtask

  // the rejoiner link stalls inside a forwarded chunk until the resync times out
  task automatic test_stall_inside_chunk();
    logic [31:0] k;
    reset_bench();
    $display("abort: rejoiner link stalled inside a forwarded chunk");
    period = 4_000;
    decide_delay = 500;
    timeout = 32'd2;
    uniform_chunks(8, FullChunk);
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait (dut.u_link.rj_q == 3'd2 && dut.u_link.rj_beats_q > 9'd20);
    hold_low[3] = 1;
    wait (record_count != 0);
    repeat (300) @(negedge clk);
    hold_low[3] = 0;
    finish_resync(3, 0, RS_TIMEOUT, k, 100_000);
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // the abort comes before FT_START has left
  task automatic test_abort_before_start();
    logic [31:0] k;
    reset_bench();
    $display("abort before FT_START has left");
    period = 4_000;
    decide_delay = 500;
    uniform_chunks(4, 64);
    hold_low[3] = 1;
    send_to_resync(4'b1000);
    plan_fail(cycle + 1, 4'b0001);
    wait_start(3, k);
    wait (record_count != 0);
    repeat (100) @(negedge clk);
    check(starts[3] == 0, "FT_START left through a held link");
    hold_low[3] = 0;
    finish_resync(3, 0, RS_DONOR, k, 50_000);
    check(starts[3] == 1 && forwarded[3] == 0, "FT_START then FT_ABORT with no chunk");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // a credit held on the donor link, and the donor sends chunk 0 without it
  task automatic test_no_credit();
    logic [31:0] k;
    reset_bench();
    $display("abort: chunk without a credit");
    period = 6_000;
    decide_delay = 500;
    uniform_chunks(4, 64);
    donor_fault = DF_NO_CREDIT;
    fault_chunk = 0;
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait_snap_requests(0, 1);
    hold_low[0] = 1;
    wait (record_count != 0);
    hold_low[0] = 0;
    finish_resync(3, 0, RS_CHUNK_CREDIT, k, 50_000);
    check(forwarded[3] == 0, "chunk without a credit was forwarded");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // a commit that meets a donor fault at the decision that takes it
  task automatic test_commit_vetoed();
    logic [31:0] k;
    reset_bench();
    $display("commit against a donor fault at its decision");
    period = 8_000;
    decide_delay = 100;
    uniform_chunks(3, 100);
    send_to_resync(4'b1000);
    plan_fail(cycle + 2, 4'b0001);
    wait_start(3, k);
    finish_resync(3, 0, RS_DONOR, k, 50_000);
    check(commits_loaded[3] == 0, "FT_COMMIT sent for a vetoed commit");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // a late chunk of an earlier request is dropped without a fault
  task automatic test_stale_chunk();
    logic [31:0] k;
    reset_bench();
    $display("late chunk of an earlier snapshot is dropped");
    period = 8_000;
    decide_delay = 300;
    uniform_chunks(3, 100);
    stale_chunk_cycle = 7;
    send_to_resync(4'b1000);
    wait_start(3, k);
    finish_resync(3, 0, RS_COMMIT, k, 60_000);
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // march steps on the chunk buffer while a snapshot streams through it
  int march_steps;

  // one transparent step: read, write the complement, read back, write the word, read back
  task automatic march_step(input logic [8:0] address);
    logic [38:0] word;
    ery_ecc_pkg::ecc39_dec_t decoded;
    mt_req = 1'b1;
    while (!mt_gnt) @(negedge clk);
    mt_access = 1'b1;
    mt_addr = address;
    mt_we = 1'b0;
    @(negedge clk);
    word = mt_rdata;
    decoded = ery_ecc_pkg::ecc39_decode(word);
    check(decoded.corrected === 1'b0 && decoded.uncorrectable === 1'b0, $sformatf(
          "march read of buffer word %0d is no clean codeword", address));
    mt_we = 1'b1;
    mt_wdata = ~word;
    @(negedge clk);
    mt_we = 1'b0;
    @(negedge clk);
    check(mt_rdata === ~word, $sformatf("march read-back of the complement at %0d", address));
    mt_we = 1'b1;
    mt_wdata = word;
    @(negedge clk);
    mt_we = 1'b0;
    @(negedge clk);
    check(mt_rdata === word, $sformatf("march read-back of the word at %0d", address));
    mt_access = 1'b0;
    repeat (urange(0, 4)) @(negedge clk);
    mt_req = 1'b0;
    march_steps++;
  endtask

  task automatic march_during_transfer();
    while (dut.phase_q == 2'd1) begin
      repeat (urange(30, 200)) @(negedge clk);
      march_step(9'(urange(0, 511)));
    end
  endtask

  task automatic test_march();
    logic [31:0] k;
    reset_bench();
    $display("commit with march steps taking the buffer");
    period = 16_000;
    decide_delay = 1_000;
    uniform_chunks(16, FullChunk);
    ready_percent[3] = 70;
    march_steps = 0;
    send_to_resync(4'b1000);
    wait_start(3, k);
    march_during_transfer();
    finish_resync(3, 0, RS_COMMIT, k, 100_000);
    check(march_steps > 20, "too few march steps");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // A small snapshot has left before the evaluation of its cycle k. Differing pair hashes and a
  // donor fault are taken at decision k, every other result at decision k+1.
  task automatic test_decision_timing(input string name, input resync_code_e code,
                                      input donor_fault_e fault);
    logic [31:0] k;
    int taken_at;
    chan_state_e [NumChan-1:0] states_k;
    chan_state_e [NumChan-1:0] states_taken;
    reset_bench();
    $display("decision timing: %s", name);
    period = 8_000;
    decide_delay = 2_000;
    uniform_chunks(1, 16);
    donor_fault = fault;
    fault_chunk = (fault == DF_NONE) ? NoFault : 0;
    send_to_resync(4'b1000);
    case (code)
      RS_DONOR:     plan_fail(cycle + 1, 4'b0001);
      RS_PAIR_HASH: plan_minor(cycle + 1, 4'b0001);
      default:      ;
    endcase
    wait_start(3, k);
    taken_at = (code == RS_DONOR || code == RS_PAIR_HASH) ? 0 : 1;
    if (taken_at == 1) begin
      wait_forwarded(3, 1);
      while (!eval_known(k)) @(negedge clk);
      check(last_forward_clock < eval_clock[ring_slot(k)],
            "snapshot still moving at the evaluation of k");
    end
    finish_resync(3, 0, code, k, 60_000);
    check(state_known(k) && state_known(k + taken_at), "decisions not seen");
    states_k = state_after[ring_slot(k)];
    states_taken = state_after[ring_slot(k+taken_at)];
    if (taken_at == 1) begin
      check(states_k[3] == CH_RESYNC, $sformatf("result taken at decision k, state %0d", states_k[3]
            ));
    end
    check(states_taken[3] == ((code == RS_COMMIT) ? CH_PROBATION : CH_ISOLATED), $sformatf(
          "result not taken at decision k+%0d, state %0d", taken_at, states_taken[3]));
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // a double-bit error in a buffered word of the chunk on its way to the rejoining channel
  localparam int EccChunkWords = 64;
  localparam int EccWordOffset = 40;

  task automatic test_buffer_ecc(input bit isolate_too);
    logic [31:0] k;
    logic [8:0] address;
    resync_code_e code;
    reset_bench();
    if (isolate_too) $display("abort: uncorrectable buffer word and an isolate at one decision");
    else $display("abort: uncorrectable word in the chunk buffer");
    period = 8_000;
    decide_delay = 3_000;
    uniform_chunks(4, EccChunkWords);
    discard_allowed[3] = 1;
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait_forwarded(3, 1);

    // stop the rejoining link inside chunk 1, before the read reaches the word
    hold_low[3] = 1;
    wait (dut.u_link.rj_q == 3'd2);
    repeat (20) @(negedge clk);
    check(dut.u_buffer.rd_addr_q[7:0] < 8'(EccWordOffset), "buffer read already past the word");
    address = {dut.rd_slot_q, 8'(EccWordOffset)};
    dut.u_buffer.u_ram.g_ram[0].g_1r1w.u_ram.u_array.g_macros.u_main.g_row[0].g_column[0]
        .u_tile.g_512x32.u_macro.u_model.memory[address] ^= 32'h0000_0201;
    expect_uncorr = 1;
    hold_low[3] = 0;

    // the lower code counts when an isolate meets the buffer error at one decision
    code = RS_BUFFER_ECC;
    if (isolate_too) begin
      wait (uncorr_pulses == 1);
      check(!eval_known(k), "decision k came before the buffer error");
      pending_isolate = 4'b1000;
      code = RS_ISOLATE;
    end
    finish_resync(3, 0, code, k, 60_000);
    check(uncorr_pulses == 1, $sformatf("%0d trip requests", uncorr_pulses));
    check(discarded[3] == 1 && forwarded[3] == 1, $sformatf(
          "%0d chunks taken and %0d discarded, expected 1 of each", forwarded[3], discarded[3]));
    check(commits_loaded[3] == 0, "snapshot loaded after a buffer error");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask


  // a paired STANDBY starts nothing, and starts at the first tick after it leaves STANDBY
  task automatic test_standby_holds_start();
    logic [31:0] k;
    logic [31:0] value;
    logic err;
    reset_bench();
    $display("pairing: no start while STANDBY");
    period = 4_000;
    decide_delay = 500;
    uniform_chunks(4, 64);
    standby = 1'b1;
    send_to_resync(4'b1000);
    ticks_on = 1;
    repeat (3 * period) @(negedge clk);
    check(dut.phase_q == 2'd0, "engine left idle while STANDBY");
    check(starts[3] == 0 && snap_requests[0] == 0, "frames sent while STANDBY");
    read_reg(0, value, err);
    check(!err && value[11:8] == 4'b1000, "channel 3 not queued while STANDBY");
    read_reg(2, value, err);
    check(!err && value[15:0] == 16'd0, "start counted while STANDBY");
    standby = 1'b0;
    wait_start(3, k);
    finish_resync(3, 0, RS_COMMIT, k, 50_000);
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // the EV_RESYNC record of a role change, and its marker
  task automatic expect_role_result(input int rejoiner, input logic [31:0] snap_cycle);
    event_req_t record;
    bit found;
    found = 0;
    for (int i = 0; i < record_count; i++) begin
      if (records[i].etype == EV_RESYNC && int'(records[i].aux) == rejoiner) begin
        record = records[i];
        for (int j = i; j + 1 < record_count; j++) records[j] = records[j+1];
        record_count--;
        found = 1;
        break;
      end
    end
    check(found, "no EV_RESYNC record for the role change");
    if (found) begin
      check(record.data[3:0] == 4'(RS_ROLE), $sformatf(
            "result code %0d, expected 11", record.data[3:0]));
      check(record.data[31:16] == snap_cycle[15:0], "record cycle");
    end
    expect_aborts[int'(RS_ROLE)-1]++;
    check(marker_tail[rejoiner] - marker_head[rejoiner] == 1, $sformatf(
          "%0d markers after the role change, expected FT_ABORT alone",
          marker_tail[rejoiner] - marker_head[rejoiner]
          ));
    if (marker_tail[rejoiner] != marker_head[rejoiner]) begin
      check(markers[rejoiner][marker_head[rejoiner]%MarkerDepth] == MK_ABORT,
            "FT_COMMIT after a role change");
      marker_head[rejoiner] = marker_tail[rejoiner];
    end
  endtask

  // one clock of leave_primary_i, into STANDBY or ALONE
  task automatic leave_role(input bit to_standby);
    standby = to_standby;
    leave_primary = 1'b1;
    @(negedge clk);
    leave_primary = 1'b0;
  endtask

  // leaving PRIMARY mid-transfer ends the resync at once as code 11, and FT_ABORT closes it
  task automatic test_leave_primary();
    logic [31:0] k;
    logic [31:0] value;
    logic err;
    reset_bench();
    $display("pairing: role change during a transfer");
    period = 8_000;
    decide_delay = 500;
    uniform_chunks(6, 200);
    ready_percent[3] = 10;
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait (forwarded[3] >= 1 && dut.u_link.rj_q == 3'd2);
    @(negedge clk);
    check(dut.phase_q == 2'd1, "transfer not running at the role change");
    leave_role(1'b1);
    check(dut.phase_q != 2'd1 && !result.running, "transfer still running after the leave");
    check(dut.queued == '0, "queue not cleared");

    // FT_ABORT, no new frame and no start while STANDBY
    repeat (3 * period) @(negedge clk);
    expect_role_result(3, k);
    check(starts[3] == 1 && snap_requests[0] == 1, "new transfer while STANDBY");
    check(dut.phase_q == 2'd0, "engine left idle while STANDBY");
    read_reg(0, value, err);
    check(!err && value[15:12] == 4'd11 && value[16], "RESYNC_STATUS latest code");
    check(value[11:8] == 4'b1000, "channel 3 not queued again at a later decision");
    ticks_on = 0;
    @(negedge clk);
    while (sequencer_busy) @(negedge clk);
    check_counters();
  endtask

  // A chunk that the engine has begun but not yet offered when the hub leaves PRIMARY is never
  // offered. The hub claims again later, and the channel, still in RESYNC, rejoins.
  task automatic test_leave_before_chunk_offered();
    logic [31:0] k;
    int forwarded_before;
    int discarded_before;
    reset_bench();
    $display("pairing: role change between a chunk's start and its first beat");
    period = 8_000;
    decide_delay = 500;
    uniform_chunks(6, 200);
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait_forwarded(3, 1);
    do @(negedge clk); while (!dut.u_link.chunk_start_o);
    @(negedge clk);
    check(dut.u_link.rj_q == 3'd2 && !dut.cmd_valid_o[3], "chunk offered on its first clock");
    forwarded_before = forwarded[3];
    discarded_before = discarded[3];
    leave_role(1'b1);
    repeat (period) @(negedge clk);
    check(forwarded[3] == forwarded_before && discarded[3] == discarded_before, $sformatf(
          "%0d chunks reached the rejoining channel after the role change",
          forwarded[3] + discarded[3] - forwarded_before - discarded_before
          ));
    expect_role_result(3, k);
    check(dut.u_buffer.rd_busy_o == 1'b0, "chunk buffer still reading");

    // claim again: the next decision queues channel 3, which rejoins from the start
    leave_primary = 1'b0;
    standby = 1'b0;
    wait_start(3, k);
    finish_resync(3, 0, RS_COMMIT, k, 60_000);
    check(starts[3] == 2 && commits_loaded[3] == 1, "second transfer did not commit");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  // A move to ALONE in mid-chunk: the offered chunk goes out whole, FT_ABORT follows, and the
  // channel, which keeps following this hub, takes the next FT_START of the same hub.
  task automatic test_leave_to_alone();
    logic [31:0] k;
    int forwarded_before;
    reset_bench();
    $display("pairing: move to ALONE inside a forwarded chunk");
    period = 8_000;
    decide_delay = 500;
    uniform_chunks(6, 200);
    ready_percent[3] = 30;
    send_to_resync(4'b1000);
    wait_start(3, k);
    wait (forwarded[3] >= 1 && dut.u_link.rj_q == 3'd2 && dut.u_link.rj_beats_q > 9'd20);
    forwarded_before = forwarded[3];
    @(negedge clk);
    leave_role(1'b0);
    for (int i = 0; i < period && marker_tail[3] == marker_head[3]; i++) @(negedge clk);
    check(forwarded[3] == forwarded_before + 1, "chunk in flight not completed before FT_ABORT");
    repeat (50) @(negedge clk);
    expect_role_result(3, k);
    wait_start(3, k);
    finish_resync(3, 0, RS_COMMIT, k, 60_000);
    check(starts[3] == 2 && commits_loaded[3] == 1, "second transfer did not commit");
    ticks_on = 0;
    wait_idle(20_000);
    check_counters();
  endtask

  initial begin
    rng = 32'h7E5_1C0D;
    if ($value$plusargs("seed=%d", rng)) rng = rng ^ 32'h7E5_1C0D;
    if (rng == 0) rng = 32'h1;
    errors = 0;
    checks = 0;
    clocks = 0;
    decisions = 0;
    trace = $test$plusargs("trace");
    ticks_on = 0;
    rst_n = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      rx_tvalid[c] = 1'b0;
      rx_tdata[c] = '0;
      rx_tlast[c] = 1'b0;
      ready_percent[c] = 100;
      hold_low[c] = 0;
    end

    test_commit_full();
    test_queue_random();
    test_abort("donor fault", RS_DONOR, DF_NONE, NoFault);
    test_abort("stall timeout", RS_TIMEOUT, DF_STALL, 2);
    test_abort("bad chunk CRC", RS_CHUNK_CRC, DF_BAD_CRC, 2);
    test_abort("wrong chunk index", RS_CHUNK_INDEX, DF_BAD_INDEX, 3);
    test_no_credit();
    test_abort("pair hashes differ", RS_PAIR_HASH, DF_NONE, NoFault);
    test_abort("snapshot mismatch", RS_MISMATCH, DF_BAD_DATA, 4);
    test_abort("pair lost", RS_PAIR_LOST, DF_NONE, NoFault);
    test_abort("software isolate", RS_ISOLATE, DF_NONE, NoFault);
    test_stall_inside_chunk();
    test_abort_before_start();
    test_commit_vetoed();
    test_stale_chunk();
    test_march();
    test_decision_timing("commit", RS_COMMIT, DF_NONE);
    test_decision_timing("snapshot mismatch", RS_MISMATCH, DF_BAD_DATA);
    test_decision_timing("pair hashes differ", RS_PAIR_HASH, DF_NONE);
    test_decision_timing("donor fault", RS_DONOR, DF_NONE);
    test_buffer_ecc(1'b0);
    test_buffer_ecc(1'b1);
    test_standby_holds_start();
    test_leave_primary();
    test_leave_before_chunk_offered();
    test_leave_to_alone();

    $display("clocks %0d, decisions %0d, checks %0d, errors %0d", clocks, decisions, checks,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
