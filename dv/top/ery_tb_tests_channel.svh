  // resync window and diagnostics window
  localparam logic [15:0] RegResyncStatus = 16'h0400;
  localparam logic [15:0] RegResyncCycle = 16'h0404;
  localparam logic [15:0] RegResyncCount = 16'h0408;
  localparam logic [15:0] RegResyncAborts = 16'h040C;
  localparam logic [15:0] RegDiagStatus = 16'h0500;
  localparam logic [15:0] RegDiagRuns = 16'h0504;
  localparam logic [15:0] RegDiagOverruns = 16'h0508;
  localparam logic [15:0] RegDiagFail = 16'h050C;
  localparam logic [15:0] RegDiagNotRun = 16'h0510;
  localparam logic [15:0] RegDiagPass = 16'h0514;

  // resync helpers

  function automatic int unsigned hub_cmd_count(int unsigned chan, frame_type_e ftype,
                                                longint unsigned since = 0);
    hub_cmd_t record;
    int unsigned count;
    count = 0;
    for (int i = 0; i < hub_cmd_held(); i++) begin
      record = hub_cmd_at(i);
      if (record.chan == chan && record.ftype == ftype && record.done >= since) count++;
    end
    return count;
  endfunction

  task automatic wait_hub_cmd(int unsigned chan, frame_type_e ftype);
    longint unsigned deadline;
    deadline = clk_count + 4 * cfg_period;
    while (hub_cmd_count(chan, ftype) == 0 && clk_count < deadline) @(posedge clk);
    if (hub_cmd_count(chan, ftype) == 0) tb_fail($sformatf("no %s to channel %0d", ftype.name(), chan));
  endtask

  function automatic int unsigned first_voter();
    for (int c = 0; c < NumChan; c++) if (u_model.exp_voting[c]) return c;
    return 0;
  endfunction

  // the donor of the next resync start, by the rule of the latest decision
  function automatic int unsigned next_donor();
    for (int c = 0; c < NumChan; c++) begin
      if (u_model.exp_voting[c] && u_model.last_found && u_model.last_major[c]) return c;
    end
    return first_voter();
  endfunction

  task automatic isolate_channel(int unsigned chan);
    int unsigned cycle;
    chan_cmd(4'(1 << chan), CMD_ISOLATE);
    next_cycle(cycle);
    expect_state(chan, CH_ISOLATED, "isolate command");
    scramble_state[chan] = 1'b1;
  endtask

  // resync window registers against the model once no marker is in flight
  task automatic check_resync_regs();
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] mask;
    longint unsigned limit;
    limit = clk_count + 2 * cfg_period;
    while (u_model.marker_pending() && clk_count < limit) @(posedge clk);
    reg_read(RegResyncStatus, data);
    expected = u_model.resync_status_word();
    mask = u_model.engine_idle() ? 32'hFF01_FF3F : 32'h0001_FF3C;
    if (u_model.resync_started == 0) mask[5:2] = '0;
    expect_equal("RESYNC_STATUS", data, expected, mask);
    if (u_model.resync_started != 0) reg_check("RESYNC_CYCLE", RegResyncCycle, u_model.resync_cycle);
    reg_check("RESYNC_COUNT", RegResyncCount, {16'(u_model.resync_committed),
                                               16'(u_model.resync_started)});
    for (int r = 0; r < 3; r++) begin
      expected = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * r + b + 1 <= ResyncAbortCodes) expected[8*b+:8] = 8'(u_model.resync_aborts[4*r+b+1]);
      end
      reg_check($sformatf("RESYNC_ABORTS%0d", r), RegResyncAborts + 16'(4 * r), expected);
    end
  endtask

  // cycles until the model takes a result for the channel; the code, or -1 for none
  task automatic wait_resync_result(int unsigned chan, int unsigned limit, output int code);
    int unsigned cycle;
    int unsigned results;
    resync_result_rec_t result;
    results = u_model.resync_result_count;
    code = -1;
    for (int i = 0; i < limit; i++) begin
      next_cycle(cycle);
      if (u_model.resync_result_count > results) break;
    end
    if (u_model.resync_result_count == results) begin
      tb_fail($sformatf("no resync result for channel %0d within %0d cycles", chan, limit));
      return;
    end
    result = u_model.resync_results[results];
    code = int'(result.code);
    if (result.chan != chan) begin
      tb_fail($sformatf("resync result for channel %0d, expected %0d", result.chan, chan));
    end
    $display("resync of channel %0d, donor %0d, snapshot cycle %0d: code %0d at decision %0d", chan,
             result.donor, result.cycle, code, result.decision);
  endtask

  // the rejoiner got START, then exactly the marker of the result and no chunk after it
  task automatic check_markers(int unsigned chan, int code, int unsigned starts, int unsigned commits,
                               int unsigned aborts);
    longint unsigned limit;
    limit = clk_count + 2 * cfg_period;
    while (rejoin_commits[chan] + rejoin_aborts[chan] == commits + aborts && clk_count < limit) begin
      @(posedge clk);
    end
    if (rejoin_starts[chan] != starts + 1) begin
      tb_fail($sformatf("channel %0d got %0d FT_START, expected %0d", chan,
                        rejoin_starts[chan] - starts, 1));
    end
    if (code == 0 && rejoin_commits[chan] != commits + 1) tb_fail("rejoiner got no FT_COMMIT");
    if (code > 0 && rejoin_aborts[chan] != aborts + 1) tb_fail("rejoiner got no FT_ABORT");
    if (code > 0 && rejoin_commits[chan] != commits) tb_fail("rejoiner got FT_COMMIT for an abort");
    check_resync_regs();
  endtask

  // one resync of an ISOLATED channel, requested by software
  task automatic resync_channel(int unsigned chan, int expected_code, int unsigned limit, output int code);
    int unsigned cycle;
    int unsigned starts;
    int unsigned commits;
    int unsigned aborts;
    starts = rejoin_starts[chan];
    commits = rejoin_commits[chan];
    aborts = rejoin_aborts[chan];
    chan_cmd(4'(1 << chan), CMD_RESYNC);
    next_cycle(cycle);
    if (u_model.state[chan] == CH_ISOLATED) next_cycle(cycle);
    expect_state(chan, CH_RESYNC, "resync command");
    wait_resync_result(chan, limit, code);
    if (expected_code >= 0 && code != expected_code) begin
      tb_fail($sformatf("model resync code %0d, test expects %0d", code, expected_code));
    end
    expect_state(chan, code == 0 ? CH_PROBATION : CH_ISOLATED, "resync result");
    check_markers(chan, code, starts, commits, aborts);
  endtask

  // a beat of a forwarded chunk on the rejoining link, counted from the header
  task automatic wait_forward_beat(int unsigned chan, int unsigned index, int unsigned beat);
    int unsigned position = 0;
    bit chosen = 1'b0;
    logic [WordWidth-1:0] word;
    longint unsigned deadline;
    deadline = clk_count + 2 * cfg_period;
    while (clk_count < deadline) begin
      @(posedge clk);
      if (!(ch_tx_tvalid[chan] && ch_tx_tready[chan])) continue;
      word = ch_tx_tdata[chan];
      if (position == 0) chosen = word[31:24] == FT_STATE_FWD;
      if (position == 2) chosen = chosen && word[23:16] == 8'(index);
      if (chosen && position == beat) return;
      position = ch_tx_tlast[chan] ? 0 : position + 1;
    end
    tb_fail($sformatf("no beat %0d of forwarded chunk %0d to channel %0d", beat, index, chan));
  endtask

  // probation after a commit until the channel votes; the cycles taken
  task automatic wait_active(int unsigned chan, output int unsigned cycles);
    int unsigned cycle;
    cycles = 0;
    while (u_model.state[chan] == CH_PROBATION && cycles < ProbationCycles + 4) begin
      next_cycle(cycle);
      cycles++;
    end
    expect_state(chan, CH_ACTIVE, "probation after the commit");
  endtask

  // a clean resync of the channel back into the vote
  task automatic rejoin(int unsigned chan);
    int code;
    int unsigned cycles;
    resync_channel(chan, 0, 8, code);
    if (code == 0) wait_active(chan, cycles);
  endtask

  // resync tests

  // full 64 KiB snapshot through a rejoining link at half rate
  task automatic test_resync_full();
    int unsigned chan;
    int unsigned cycle;
    int unsigned first;
    int unsigned cycles;
    int code;
    longint unsigned start;
    longint unsigned transfer;
    resync_result_rec_t result;
    state_words = SnapshotMaxWords;
    chunk_words = StateChunkMaxWords;
    chan = rotate(3);
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    sync_ready_pct[chan] = 50;
    bring_up();
    isolate_channel(chan);
    resync_channel(chan, 0, 6, code);
    if (code != 0) return;
    first = u_model.resync_cycle;
    start = tick_clock(first);
    transfer = u_model.forwarded_at - start;
    result = u_model.resync_results[u_model.resync_result_count-1];
    if (result.decision != first + 1) begin
      tb_fail($sformatf("commit taken at decision %0d, expected %0d", result.decision, first + 1));
    end
    if (u_model.chunks_forwarded != SnapshotMaxChunks) begin
      tb_fail($sformatf("%0d chunks forwarded", u_model.chunks_forwarded));
    end
    wait_active(chan, cycles);
    cycle = u_model.eval_cycle;
    $display("TARGET resync_64k_transfer_clocks %0d %0d %s", transfer, cfg_period,
             transfer < cfg_period ? "PASS" : "FAIL");
    $display("TARGET resync_64k_votes_after_cycles %0d %0d %s", cycle - first, ProbationCycles + 1,
             cycle - first == ProbationCycles + 1 ? "PASS" : "FAIL");
    if (cycle - first != ProbationCycles + 1) tb_fail("channel did not vote from decision k+17");
    run_cycles(1);
  endtask

  // donor failure mid-transfer, then a clean resync (DR-15)
  task automatic test_resync_donor_fail();
    int unsigned chan;
    int unsigned donor;
    int unsigned cycle;
    int code;
    int expected;
    set_core(CoreResyncTimeout, 3);
    chunk_words = 16;
    bring_up();
    chan = rotate(3);
    isolate_channel(chan);
    donor = first_voter();
    donor_fault_chunk[donor] = 1;
    expected = -1;
    case (seed % 4)
      0: begin
        donor_fault[donor] = DF_STALL;
        donor_stall_clocks[donor] = 32'hFFFF_FFFF;
        expected = RS_TIMEOUT;
      end
      1: donor_fault[donor] = DF_BAD_CRC;
      2: begin
        donor_fault[donor] = DF_STALL;
        donor_stall_clocks[donor] = 32'hFFFF_FFFF;
        expected = RS_DONOR;
      end
      default: begin
        donor_fault[donor] = DF_STALL_INSIDE;
        donor_stall_clocks[donor] = 2 * cfg_period;
      end
    endcase
    if (seed % 4 == 2) begin
      fork
        resync_channel(chan, expected, 6, code);
        begin
          wait_hub_cmd(donor, FT_CREDIT);
          chan_cmd(4'(1 << donor), CMD_ISOLATE);
        end
      join
    end else begin
      resync_channel(chan, expected, 6, code);
    end
    if (code <= 0) tb_fail("donor failure did not abort the resync");
    for (int c = 0; c < NumChan; c++) donor_fault[c] = DF_NONE;
    run_cycles(3);
    rejoin(chan);
    run_cycles(1);
  endtask

  // counterexample cases of the resync model
  task automatic test_resync_cex();
    hub_cmd_t record;
    int unsigned chan;
    int unsigned donor;
    int unsigned cycle;
    int unsigned earlier;
    int unsigned late;
    int code;
    longint unsigned since;
    chan = rotate(3);
    set_core(CoreResyncTimeout, 2);
    bring_up();
    isolate_channel(chan);
    donor = first_voter();
    since = clk_count;
    case (seed % 8)

      // abort before FT_START has left
      0: begin
        chan_cmd(4'(1 << chan), CMD_RESYNC);
        next_cycle(cycle);
        sync_hold[chan] = 1'b1;
        inject(donor, INJ_CRC, u_model.eval_cycle + 1);
        wait_resync_result(chan, 4, code);
        if (code != RS_DONOR) tb_fail($sformatf("model code %0d", code));
        sync_hold[chan] = 1'b0;
        wait_clocks(cfg_period / 2);
        if (hub_cmd_count(chan, FT_START, since) != 1 || hub_cmd_count(chan, FT_ABORT, since) != 1 ||
            hub_cmd_count(chan, FT_STATE_FWD, since) != 0) begin
          tb_fail("rejoiner did not get FT_START then FT_ABORT without chunks");
        end
        check_resync_regs();
        run_cycles(2);
        rejoin(chan);
      end

      // donor never answers, the timeout ends it once
      1: begin
        donor_fault[donor] = DF_IGNORE;
        resync_channel(chan, RS_TIMEOUT, 6, code);
        earlier = hub_cmd_count(chan, FT_START, since);
        run_cycles(4);
        if (hub_cmd_count(chan, FT_START, since) != earlier || hub_cmd_count(donor, FT_SNAP_REQ, since) != 1) begin
          tb_fail("a resync started again without a request");
        end
        rejoin(chan);
      end

      // credits after the last chunk
      2: begin
        chunk_words = StateChunkMaxWords;
        resync_channel(chan, 0, 6, code);
        run_cycles(1);
        isolate_channel(chan);
        chunk_words = 22;
        sync_ready_pct[chan] = 30;
        earlier = donor_credits[donor];
        late = donor_late_credits[donor];
        since = clk_count;
        resync_channel(chan, 0, 6, code);
        if (donor_credits[donor] - earlier > 4) begin
          tb_fail($sformatf("%0d credits for a three-chunk snapshot", donor_credits[donor] - earlier));
        end
        if (donor_late_credits[donor] - late > 1) tb_fail("two credits reached the donor after its last chunk");
        for (int i = 0; i < hub_cmd_held(); i++) begin
          record = hub_cmd_at(i);
          if (record.ftype == FT_CREDIT && record.chan == donor && record.first > since &&
              record.first > u_model.last_chunk_at && u_model.last_chunk_at > since) begin
            tb_fail("FT_CREDIT started after the last chunk was received");
          end
        end
      end

      // chunk sent before its credit
      3: begin
        donor_fault[donor] = DF_NO_CREDIT;
        hold_after_request[donor] = 3000;
        resync_channel(chan, RS_CHUNK_CREDIT, 4, code);
        if (hub_cmd_count(chan, FT_STATE_FWD, since) != 0) tb_fail("chunk without credit forwarded");
        run_cycles(1);
        rejoin(chan);
      end

      // chunk of an aborted resync after the new request
      4: begin
        donor_fault[donor] = DF_STALL;
        donor_fault_chunk[donor] = 1;
        donor_stall_clocks[donor] = 32'hFFFF_FFFF;
        chunk_words = 16;
        resync_channel(chan, RS_TIMEOUT, 6, code);
        donor_fault[donor] = DF_OLD_CHUNK;
        resync_channel(chan, 0, 6, code);
      end

      // abort inside a forwarded chunk
      5: begin
        hold_in_forward[chan] = 4 * cfg_period;
        resync_channel(chan, RS_TIMEOUT, 8, code);
        run_cycles(1);
        rejoin(chan);
      end

      // donor fault or isolate at the decision that takes the commit
      default: begin
        chan_cmd(4'(1 << chan), CMD_RESYNC);
        next_cycle(cycle);
        earlier = rejoin_aborts[chan];
        if (seed % 8 == 6) begin
          inject(donor, INJ_HASH, u_model.eval_cycle + 2);
        end else begin
          next_cycle(cycle);
          chan_cmd(4'(1 << donor), CMD_ISOLATE);
        end
        wait_resync_result(chan, 4, code);
        if (code != RS_DONOR) tb_fail($sformatf("model code %0d, expected a donor fault", code));
        expect_state(donor, CH_ISOLATED, "donor fault at the commit");
        expect_state(chan, CH_ISOLATED, "rejoiner after the donor fault");
        wait_clocks(cfg_period / 2);
        if (rejoin_aborts[chan] != earlier + 1 || hub_cmd_count(chan, FT_COMMIT, since) != 0) begin
          tb_fail("rejoiner did not get FT_ABORT alone");
        end
        check_resync_regs();
        rejoin(chan);
      end
    endcase
    run_cycles(1);
  endtask

  // result codes, AUTO_RESYNC and a reset in mid-transfer
  task automatic test_resync_codes();
    int unsigned chan;
    int unsigned donor;
    int unsigned other;
    int unsigned cycle;
    int unsigned needs[NumChan-1];
    int unsigned need;
    int unsigned count;
    int position;
    logic [NumChan-1:0] ended;
    int code;
    chan = rotate(3);
    set_core(CoreResyncTimeout, 3);
    chunk_words = 16;
    bring_up();
    donor = first_voter();
    case (seed % 7)

      // AUTO_RESYNC after a receiver fault
      0: begin
        set_core(CoreAutoResync, 32'(1 << chan));
        settle_commit();
        scramble_state[chan] = 1'b1;
        fault_isolates(chan, INJ_CRC);
        wait_resync_result(chan, 4, code);
        if (code != 0) tb_fail("auto resync did not commit");
        check_markers(chan, code, 0, 0, 0);
        wait_active(chan, cycle);
      end

      // pair hashes differ in 1oo2
      1: begin
        isolate_channel(chan);
        other = rotate(2);
        if (other == donor) other = rotate(1);
        isolate_channel(other);
        donor = first_voter();
        for (int c = 0; c < NumChan; c++) begin
          if (u_model.exp_voting[c] && c != donor) other = c;
        end
        chan_cmd(4'(1 << chan), CMD_RESYNC);
        next_cycle(cycle);
        inject(other, INJ_HASH, u_model.eval_cycle + 1);
        wait_resync_result(chan, 4, code);
        if (code != RS_PAIR_HASH) tb_fail($sformatf("model code %0d, expected pair hashes differ", code));
        check_markers(chan, code, 0, 0, 0);
        rejoin(chan);
      end

      // wrong data under a good chunk crc
      2: begin
        isolate_channel(chan);
        donor = next_donor();
        donor_fault[donor] = DF_WRONG_DATA;
        donor_fault_chunk[donor] = 2;
        resync_channel(chan, RS_MISMATCH, 4, code);
        rejoin(chan);
      end

      // pair lost in 1oo2
      3: begin
        isolate_channel(chan);
        other = rotate(2);
        if (other == donor) other = rotate(1);
        isolate_channel(other);
        donor = first_voter();
        for (int c = 0; c < NumChan; c++) begin
          if (u_model.exp_voting[c] && c != donor) other = c;
        end
        donor_fault[donor] = DF_STALL;
        donor_fault_chunk[donor] = 1;
        donor_stall_clocks[donor] = 32'hFFFF_FFFF;
        fork
          resync_channel(chan, RS_PAIR_LOST, 4, code);
          begin
            wait_hub_cmd(donor, FT_CREDIT);
            chan_cmd(4'(1 << other), CMD_ISOLATE);
          end
        join
      end

      // software isolate of the rejoiner
      4: begin
        isolate_channel(chan);
        donor = next_donor();
        donor_fault[donor] = DF_STALL;
        donor_fault_chunk[donor] = 1;
        donor_stall_clocks[donor] = 32'hFFFF_FFFF;
        chan_cmd(4'(1 << chan), CMD_RESYNC);
        next_cycle(cycle);
        wait_hub_cmd(chan, FT_START);
        chan_cmd(4'(1 << chan), CMD_ISOLATE);
        wait_resync_result(chan, 4, code);
        if (code != RS_ISOLATE) tb_fail($sformatf("model code %0d, expected isolate", code));
        expect_state(chan, CH_ISOLATED, "isolate during resync");
        wait_clocks(cfg_period / 2);
        check_resync_regs();
        for (int c = 0; c < NumChan; c++) donor_fault[c] = DF_NONE;
        rejoin(chan);
      end

      // wrong chunk index
      5: begin
        isolate_channel(chan);
        donor = next_donor();
        donor_fault[donor] = DF_WRONG_INDEX;
        donor_fault_chunk[donor] = 1;
        resync_channel(chan, RS_CHUNK_INDEX, 4, code);
        rejoin(chan);
      end

      // hub reset in mid-transfer
      default: begin
        isolate_channel(chan);
        donor = next_donor();
        donor_fault[donor] = DF_STALL;
        donor_fault_chunk[donor] = 2;
        donor_stall_clocks[donor] = 32'hFFFF_FFFF;
        chan_cmd(4'(1 << chan), CMD_RESYNC);
        next_cycle(cycle);
        wait_hub_cmd(chan, FT_STATE_FWD);
        hub_reset(20);
        for (int c = 0; c < NumChan; c++) donor_fault[c] = DF_NONE;

        // The receiver drops everything up to its first last beat after the reset. A link whose
        // first frame after the reset ends before tick 1 loses that frame only, and any other
        // link loses its cycle-1 frame and needs a cycle more.
        ended = '0;
        while (clk_count < tick1_clock) begin
          @(posedge clk);
          ended |= ch_rx_tvalid & ch_rx_tready & ch_rx_tlast;
        end
        // cycles each other channel needs, ascending
        count = 0;
        for (int c = 0; c < NumChan; c++) begin
          if (c == chan) continue;
          need = ProbationCycles + !ended[c];
          position = count;
          while (position > 0 && needs[position-1] > need) begin
            needs[position] = needs[position-1];
            position--;
          end
          needs[position] = need;
          count++;
        end
        startup(needs[1]);

        // the rejoiner kept its diverged state through the reset
        for (int c = 0; c < NumChan; c++) begin
          expect_state(c, (c == chan) ? CH_PROBATION : CH_ACTIVE, "after reset in a resync");
        end
        check_resync_regs();
        acknowledge(0);
        next_cycle(cycle);
        expect_state(chan, CH_ISOLATED, "probation mismatch after the reset");
        rejoin(chan);
      end
    endcase
    run_cycles(1);
  endtask

  // an uncorrectable buffer word in the middle of a forwarded chunk (DR-22)
  task automatic test_resync_buffer_ecc();
    localparam int unsigned CorruptWord = 200;
    int unsigned chan;
    int unsigned cycle;
    int unsigned starts;
    int unsigned commits;
    int unsigned aborts;
    int unsigned bad_chunks;
    int address;
    int code;
    logic [31:0] word;

    // The cycle frames end late in the window, so the whole transfer and the error lie before
    // the decision of the snapshot cycle.
    state_words = 4 * StateChunkMaxWords;
    chunk_words = StateChunkMaxWords;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) send_offset[c] = 20_000 + 300 * c;
    chan = rotate(3);
    sync_ready_pct[chan] = 50;
    bring_up();
    isolate_channel(chan);
    starts = rejoin_starts[chan];
    commits = rejoin_commits[chan];
    aborts = rejoin_aborts[chan];
    bad_chunks = rejoin_bad_chunks[chan];
    chan_cmd(4'(1 << chan), CMD_RESYNC);
    next_cycle(cycle);
    expect_state(chan, CH_RESYNC, "resync command");

    wait_forward_beat(chan, 1, 64);
    if (u_model.chunk_count < 2) begin
      tb_fail("chunk 1 forwarded before the model buffered it");
      return;
    end
    word = u_model.chunk_word(1, CorruptWord);
    address = corrupt_buffer_word(word, 32'h0000_0101);
    if (address < 0) begin
      tb_fail($sformatf("word %08h of chunk 1 found %s in the buffer", word,
                        address == -1 ? "nowhere" : "more than once"));
      return;
    end
    u_model.arm_buffer_ecc(clk_count);
    $display("buffer address %0d corrupted at %0d, chunk 1 word %0d", address, clk_count,
             CorruptWord);

    wait_resync_result(chan, 3, code);
    if (code != RsBufferEcc) tb_fail($sformatf("model code %0d, expected buffer ECC", code));
    expect_state(chan, CH_ISOLATED, "buffer ECC abort");
    check_markers(chan, code, starts, commits, aborts);
    if (rejoin_bad_chunks[chan] != bad_chunks + 1) begin
      tb_fail($sformatf("rejoiner got %0d chunks with an inverted CRC, expected 1",
                        rejoin_bad_chunks[chan] - bad_chunks));
    end
    if (!u_model.trip_latched[TC_ECC]) tb_fail("buffer ECC error did not trip");
    if (out_enable) tb_fail("outputs enabled after the buffer ECC error");

    run_cycles(1);
    acknowledge(0);
    run_cycles(1);
    rejoin(chan);
  endtask

  // A PROBATION channel below the majority group turns ACTIVE at the decision that queues a
  // resync. It matched the group without being in it, so it must not be the donor.
  task automatic test_resync_donor_group();
    localparam int unsigned Joiner = 0;
    localparam int unsigned Rejoiner = 3;
    localparam int unsigned Donor = 1;
    int unsigned cycle;
    int unsigned results;
    resync_result_rec_t taken;
    int code;
    longint unsigned since;
    bring_up();
    isolate_channel(Rejoiner);
    isolate_channel(Joiner);
    resync_channel(Joiner, 0, 6, code);
    if (code != 0) return;

    while (u_model.state[Joiner] == CH_PROBATION && u_model.probation[Joiner] < ProbationCycles - 1) begin
      next_cycle(cycle);
    end
    since = clk_count;
    results = u_model.resync_result_count;
    chan_cmd(4'(1 << Rejoiner), CMD_RESYNC);
    next_cycle(cycle);
    expect_state(Joiner, CH_ACTIVE, "end of probation");
    expect_state(Rejoiner, CH_RESYNC, "resync command at the end of probation");

    wait_resync_result(Rejoiner, 4, code);
    if (code != 0) tb_fail($sformatf("model code %0d, expected a commit", code));
    if (u_model.resync_result_count > results) begin
      taken = u_model.resync_results[results];
      if (taken.donor != Donor) tb_fail($sformatf("model donor %0d, expected %0d", taken.donor, Donor));
    end
    if (hub_cmd_count(Donor, FT_SNAP_REQ, since) != 1 || hub_cmd_count(Joiner, FT_SNAP_REQ, since) != 0) begin
      tb_fail($sformatf("SNAP_REQ went %0d times to channel %0d and %0d times to channel %0d",
                        hub_cmd_count(Donor, FT_SNAP_REQ, since), Donor,
                        hub_cmd_count(Joiner, FT_SNAP_REQ, since), Joiner));
    end
    check_resync_regs();
    run_cycles(1);
  endtask

  // A donor chunk with a bad CRC that ends after the verdicts of the snapshot cycle and before
  // its decision. The donor still votes at that decision, so the abort counts as a chunk CRC.
  task automatic test_resync_chunk_crc();
    localparam logic [15:0] SoeControl = 16'h0600;
    localparam logic [15:0] SoeUnread = 16'h0604;
    localparam logic [15:0] SoeLow = 16'h0608;
    localparam logic [15:0] SoeHigh = 16'h060C;
    localparam int unsigned BadChunk = 1;
    int unsigned chan;
    int unsigned donor;
    int unsigned cycle;
    int unsigned snapshot;
    int unsigned last_offset;
    resync_result_rec_t latest;
    int unsigned starts;
    int unsigned commits;
    int unsigned aborts;
    int unsigned records;
    int code;
    logic [31:0] aborts_before;
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned eval_start;

    // fixed frame times without gaps, so that the evaluation start of every cycle is known
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      send_offset[c] = 20_000 + 300 * c;
      tx_gap_pct[c] = 0;
    end
    chunk_words = 16;
    chan = rotate(3);
    bring_up();
    isolate_channel(chan);
    donor = next_donor();
    last_offset = 0;
    for (int c = 0; c < NumChan; c++) begin
      if (c != chan && send_offset[c] > last_offset) last_offset = send_offset[c];
    end

    // The command is taken at the next decision and the resync starts at the tick after it.
    // The bad chunk is held until 64 clocks after the last cycle frame of that cycle ends.
    snapshot = u_model.eval_cycle + 2;
    donor_fault[donor] = DF_BAD_CRC;
    donor_fault_chunk[donor] = BadChunk;
    donor_fault_at[donor] = tick_clock(snapshot) + cfg_win_open + last_offset + CycleFrameWords + 64;
    reg_read(RegResyncAborts, aborts_before);
    reg_write(SoeControl, 32'h3);
    starts = rejoin_starts[chan];
    commits = rejoin_commits[chan];
    aborts = rejoin_aborts[chan];
    chan_cmd(4'(1 << chan), CMD_RESYNC);
    next_cycle(cycle);
    expect_state(chan, CH_RESYNC, "resync command");

    wait_resync_result(chan, 3, code);
    donor_fault_at[donor] = 0;
    if (u_model.resync_cycle != snapshot) tb_fail($sformatf("snapshot cycle %0d, expected %0d", u_model.resync_cycle, snapshot));
    eval_start = u_model.eval_start_of(snapshot);
    if (!(u_model.hold_at > eval_start && u_model.hold_at < eval_start + CyclePayloadWords)) begin
      tb_fail($sformatf("bad chunk ended on clock %0d, evaluation of cycle %0d started on %0d", u_model.hold_at,
                        snapshot, eval_start));
    end
    if (code != RS_CHUNK_CRC) tb_fail($sformatf("model code %0d, expected chunk CRC", code));
    latest = u_model.resync_results[u_model.resync_result_count-1];
    if (latest.decision != snapshot) begin
      tb_fail($sformatf("abort taken at decision %0d, expected %0d", latest.decision, snapshot));
    end
    expect_state(chan, CH_ISOLATED, "chunk CRC abort");
    if (u_model.state[donor] != CH_ACTIVE && u_model.state[donor] != CH_SUSPECT) begin
      tb_fail("donor left the vote at the abort");
    end
    check_markers(chan, code, starts, commits, aborts);

    // result code and count of the reason
    reg_read(RegResyncStatus, data);
    expect_equal("RESYNC_STATUS result", data, {15'b0, 1'b1, 4'(RS_CHUNK_CRC), 12'b0}, 32'h0001_F000);
    reg_read(RegResyncAborts, data);
    expect_equal("RESYNC_ABORTS0 chunk CRC count", data, aborts_before + 32'h0001_0000, 32'h00FF_0000);

    // one EV_RESYNC record with the rejoiner, code, donor, chunks forwarded and snapshot cycle
    reg_read(SoeUnread, data);
    records = 0;
    for (int i = 0; i < data[28:16]; i++) begin
      reg_read(SoeLow, low);
      reg_read(SoeHigh, high);
      if (event_type_e'(high[31:26]) != EV_RESYNC) continue;
      records++;
      expect_equal("EV_RESYNC aux", {26'b0, high[25:20]}, chan);
      expect_equal("EV_RESYNC data", low, {16'(snapshot), 8'(BadChunk), 2'b0, 2'(donor), 4'(RS_CHUNK_CRC)},
                   32'hFFFF_FF3F);
    end
    if (records != 1) tb_fail($sformatf("%0d EV_RESYNC records, expected 1", records));

    // the faulty frame fails the donor's next verdict
    next_cycle(cycle);
    expect_state(donor, CH_ISOLATED, "donor verdict after its bad chunk");
    run_cycles(1);
  endtask

  // diagnostics helpers

  function automatic logic [31:0] job_word0(job_type_e jtype, int unsigned target, int unsigned param);
    return {16'(param), 8'(target), 4'b0, jtype};
  endfunction

  function automatic logic [31:0] job_word1(int unsigned interval, int unsigned budget,
                                            int unsigned weight);
    return {4'(weight), 12'(budget), 16'(interval)};
  endfunction

  task automatic write_job(int unsigned index, logic [31:0] word0, logic [31:0] word1);
    if (u_model.job_shadow[2*index] != word0) begin
      reg_write(RegJobShadow + 16'(8 * index), word0);
      u_model.job_shadow[2*index] = word0;
    end
    if (u_model.job_shadow[2*index+1] != word1) begin
      reg_write(RegJobShadow + 16'(8 * index + 4), word1);
      u_model.job_shadow[2*index+1] = word1;
    end
  endtask

  task automatic clear_jobs();
    for (int j = 0; j < NumJobs; j++) write_job(j, '0, '0);
  endtask

  task automatic commit_jobs();
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < 2 * NumJobs; i++) crc = crc32c_next(crc, u_model.job_shadow[i]);
    crc = ~crc;
    reg_write(RegJobsCrc, crc);
    u_model.job_crc_reg = crc;
    reg_write(RegCommitCtrl, 32'h4);
    u_model.do_commit(2, u_apb.last_done);
  endtask

  // the shadow after a swap holds the old table
  task automatic load_jobs();
    int unsigned cycle;
    commit_jobs();
    next_cycle(cycle);
    if (u_model.commit_result[2] != 1) tb_fail("job table commit not taken");
    for (int j = 0; j < NumJobs; j++) begin
      u_model.job_shadow[2*j] = u_model.job_active[2*j];
      u_model.job_shadow[2*j+1] = u_model.job_active[2*j+1];
    end
    for (int j = 0; j < NumJobs; j++) begin
      reg_write(RegJobShadow + 16'(8 * j), u_model.job_active[2*j]);
      reg_write(RegJobShadow + 16'(8 * j + 4), u_model.job_active[2*j+1]);
    end
  endtask

  typedef struct packed {
    logic [31:0] runs;
    logic [31:0] overrun;
    logic [31:0] fail;
    logic [31:0] not_run;
    logic [31:0] pass;
  } diag_counts_t;

  task automatic read_diag(output diag_counts_t counts);
    logic [31:0] data;
    reg_read(RegDiagRuns, data);
    counts.runs = data;
    reg_read(RegDiagOverruns, data);
    counts.overrun = data & 32'hFFFF;
    reg_read(RegDiagFail, data);
    counts.fail = data & 32'hFFFF;
    reg_read(RegDiagNotRun, data);
    counts.not_run = data & 32'hFFFF;
    reg_read(RegDiagPass, data);
    counts.pass = data;
  endtask

  function automatic void expect_count(string name, logic [31:0] earlier, logic [31:0] later,
                                       int unsigned low, int unsigned high);
    if (later - earlier < low || later - earlier > high) begin
      tb_fail($sformatf("%s rose by %0d, expected %0d to %0d", name, later - earlier, low, high));
    end
  endfunction

  function automatic void expect_no_trip(string why);
    if (u_model.tripped()) tb_fail({why, ": system tripped"});
    if (!out_enable) tb_fail({why, ": outputs disabled"});
  endfunction

  // diagnostics tests

  // a pulse job every cycle for 50 cycles (DR-5)
  task automatic test_diag_pulse();
    diag_counts_t earlier;
    diag_counts_t later;
    int unsigned frames;
    bring_up();
    write_job(0, job_word0(JOB_PULSE, 8'h83, 16'h00F0), job_word1(1, 64, 1));
    load_jobs();
    read_diag(earlier);
    frames = u_model.pulse_frames;
    run_cycles(50);
    read_diag(later);
    expect_count("DIAG_PASS", earlier.pass, later.pass, 49, 51);
    expect_count("DIAG_OVERRUN", earlier.overrun, later.overrun, 0, 0);
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 0, 0);
    if (u_model.pulse_frames - frames < 49) begin
      tb_fail($sformatf("%0d output frames carried the pulse job", u_model.pulse_frames - frames));
    end
    expect_equal("pulse group", u_model.pulse_last_flags, 32'h0000_0302, 32'h0000_1F03);
    expect_equal("pulse mask", u_model.pulse_last_mask, 32'h00F0_0000);
    if (u_model.trip_latched[TC_WATCHDOG]) tb_fail("pulse jobs tripped the watchdog");
    expect_no_trip("pulse jobs");
  endtask

  // loopback echoed, missing and corrupted
  task automatic test_diag_loopback();
    diag_counts_t earlier;
    diag_counts_t later;
    int unsigned chan;
    int unsigned patterns;
    chan = rotate(1);
    bring_up();
    write_job(0, job_word0(JOB_LOOPBACK, chan, 15), job_word1(1, 200, 1));
    load_jobs();
    read_diag(earlier);
    patterns = loop_patterns[chan];
    run_cycles(6);
    read_diag(later);
    expect_count("DIAG_PASS echo", earlier.pass, later.pass, 5, 7);
    expect_count("DIAG_FAIL echo", earlier.fail, later.fail, 0, 0);
    if (loop_patterns[chan] - patterns < 5) tb_fail("loopback patterns missing on the link");
    if (seed % 2) loop_mode[chan] = LB_CORRUPT;
    else loop_mode[chan] = LB_SILENT;
    run_cycles(1);
    read_diag(earlier);
    run_cycles(4);
    read_diag(later);
    expect_count("DIAG_FAIL without echo", earlier.fail, later.fail, 3, 5);
    expect_count("DIAG_PASS without echo", earlier.pass, later.pass, 0, 0);
    loop_mode[chan] = LB_ECHO;
    run_cycles(2);
    expect_no_trip("loopback jobs");
  endtask

  // configuration crc jobs and a commit while one is due (DR-3)
  task automatic test_diag_cfg_crc();
    diag_counts_t earlier;
    diag_counts_t later;
    int unsigned cycle;
    bring_up();
    for (int b = 0; b < 3; b++) write_job(b, job_word0(JOB_CFG_CRC, b, 0), job_word1(1, 4000, 1));
    load_jobs();
    read_diag(earlier);
    run_cycles(4);
    write_core(CorePersistLimit, 5);
    commit_core();
    next_cycle(cycle);
    reg_check("PERSIST_LIMIT active", RegCoreActive + 16'(4 * CorePersistLimit), 5);
    run_cycles(3);
    read_diag(later);
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 0, 0);
    expect_count("DIAG_PASS", earlier.pass, later.pass, 3 * 7, 3 * 9);
    if (u_model.trip_latched[TC_CFG_CRC]) tb_fail("configuration crc job tripped");
    expect_no_trip("configuration crc jobs");
  endtask

  // march jobs ending at every offset inside a step (DR-12)
  task automatic test_diag_march();
    diag_counts_t earlier;
    diag_counts_t later;
    logic [31:0] ecc;
    int unsigned ram;
    bring_up();
    for (int j = 0; j < 48; j++) begin
      ram = (j + seed) % 12;
      write_job(j, job_word0(JOB_MARCH, ram, 2), job_word1(1, 16 + (j % 16), 1));
    end
    load_jobs();
    read_diag(earlier);
    run_cycles(8);
    read_diag(later);
    reg_read(RegEcc, ecc);
    if (ecc[31:16] != 0) tb_fail($sformatf("%0d uncorrectable errors after march jobs", ecc[31:16]));
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 0, 0);
    if (later.runs == earlier.runs) tb_fail("no march job ran");
    if (u_model.trip_latched[TC_ECC]) tb_fail("march jobs tripped for ECC");
    expect_no_trip("march jobs");
  endtask

  task automatic test_diag_selftest();
    diag_counts_t earlier;
    diag_counts_t later;
    bring_up();
    write_job(0, job_word0(JOB_SELFTEST, 1, 16'h1000), job_word1(1, 2000, 1));
    write_job(1, job_word0(JOB_SELFTEST, 2, 16'h1000), job_word1(1, 2000, 1));
    write_job(2, job_word0(JOB_SELFTEST, 3, 16'h0400), job_word1(2, 400, 1));
    load_jobs();
    read_diag(earlier);
    run_cycles(6);
    read_diag(later);
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 0, 0);
    if (later.pass - earlier.pass < 12) tb_fail($sformatf("%0d self-test passes", later.pass - earlier.pass));
    if (u_model.trip_latched[TC_DUP]) tb_fail("self-test tripped the comparator");
    expect_no_trip("self-test jobs");
  endtask

  // A job stops only in idle time, so the counters are read inside a window. The job is due at
  // every boundary after the one that swapped the table in.
  task automatic read_diag_in_window(int unsigned cycle, output diag_counts_t counts);
    wait_until(tick_clock(cycle) + cfg_win_open + 100);
    if (clk_count > tick_clock(cycle) + cfg_win_open + 4000) begin
      tb_fail($sformatf("window %0d passed before the counters were read", cycle));
    end
    read_diag(counts);
  endtask

  // a budget too small for the slice
  task automatic test_diag_overrun();
    diag_counts_t earlier;
    diag_counts_t later;
    diag_counts_t step;
    logic [31:0] irq;
    int unsigned first;
    int unsigned last;
    int unsigned due;
    bring_up();
    reg_write(RegIrqStatus, 32'hFFFF_FFFF);
    write_job(5, job_word0(JOB_MARCH, 4, 16), job_word1(1, 30, 1));
    load_jobs();
    first = u_model.eval_cycle + 1;
    last = first + 3;
    read_diag_in_window(first, earlier);
    later = earlier;
    for (int w = first + 1; w <= last; w++) begin
      step = later;
      run_cycles(w - 1 - u_model.eval_cycle);
      read_diag_in_window(w, later);
      $display("boundary %0d: %0d runs, %0d overruns", w - 1, later.runs - step.runs,
               later.overrun - step.overrun);
    end
    due = 0;
    for (int b = first; b < last; b++) if (b > u_model.job_commit_cycle) due++;
    $display("march job due at %0d boundaries from cycle %0d, table swapped at %0d", due, first,
             u_model.job_commit_cycle);
    expect_count("DIAG_OVERRUN", earlier.overrun, later.overrun, due, due);
    expect_count("DIAG_RUNS", earlier.runs, later.runs, due, due);
    expect_count("DIAG_PASS", earlier.pass, later.pass, 0, 0);
    expect_count("DIAG_NOT_RUN", earlier.not_run, later.not_run, 0, 0);
    reg_read(RegDiagOverruns, irq);
    expect_equal("DIAG_OVERRUN latest job", irq, 32'h0005_0000, 32'h007F_0000);
    reg_read(RegIrqStatus, irq);
    if (!irq[IrqOverrun]) tb_fail("no overrun interrupt");
    expect_no_trip("overrun");
  endtask

  // DIAG_STATUS polled from a clock until another; the first clock job 1 was seen running and
  // the first clock after that it was seen stopped, 0 when not seen. With act set, the
  // acknowledge is armed just before the tick and confirmed at the first poll after it.
  task automatic poll_selftest(longint unsigned first, longint unsigned last, longint unsigned tick,
                               bit act, output longint unsigned started,
                               output longint unsigned stopped, output int refusal);
    logic [31:0] status;
    bit armed = 1'b0;
    bit confirmed = 1'b0;
    started = 0;
    stopped = 0;
    refusal = -1;
    wait_until(first);
    while (clk_count < last) begin
      if (act && !armed && clk_count + 40 >= tick) begin
        reg_write(RegAckArm, AckArmKey);
        u_model.do_ack_arm(u_apb.last_done);
        armed = 1'b1;
      end
      if (act && armed && !confirmed && clk_count > tick) begin
        reg_write(RegAckConfirm, AckConfirmKey);
        refusal = u_model.do_ack_confirm(u_apb.last_done);
        confirmed = 1'b1;
        $display("acknowledge confirmed at %0d, tick %0d, refusal %0d", u_apb.last_done, tick,
                 refusal);
      end
      reg_read(RegDiagStatus, status);
      if (status[0] && status[7:1] == 1 && started == 0) started = u_apb.last_done;
      if (!status[0] && started != 0 && stopped == 0) stopped = u_apb.last_done;
    end
  endtask

  // A self-test job whose budget spans the tick, with a resync queued for that tick and an
  // acknowledge confirmed while the copies are under test (DR-17). A late window close, late
  // cycle frames and a march job that always overruns its budget put the self-test job close to
  // the tick, and the frame send time is trimmed until the job is seen running across it.
  task automatic test_dr17_selftest_tick();
    localparam int unsigned Budget = 1900;
    localparam int unsigned FillerBudget = 3000;
    localparam int unsigned WinClose = 62_000;
    int unsigned chan;
    int unsigned cycle;
    int unsigned frame_end;
    int unsigned tries;
    int refusal;
    int code;
    longint unsigned tick;
    longint unsigned started;
    longint unsigned stopped;
    longint signed shift;
    bit spanned;
    logic [31:0] status;

    chan = rotate(2);
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) tx_gap_pct[c] = 0;
    bring_up();
    set_core(CoreWinClose, WinClose);
    run_cycles(2);
    write_job(0, job_word0(JOB_MARCH, 5, 4095), job_word1(1, FillerBudget, 1));
    write_job(1, job_word0(JOB_SELFTEST, 3, 0), job_word1(1, Budget, 1));
    load_jobs();
    isolate_channel(chan);

    // Trim the end of the cycle frames until the job runs across the next tick. A new send time
    // applies from the next SYNC frame, so the cycle measured is the first one not yet started.
    frame_end = WinClose - FillerBudget - 2500;
    spanned = 1'b0;
    tries = 0;
    while (!spanned && tries < 6) begin
      for (int c = 0; c < NumChan; c++) begin
        send_offset[c] = frame_end - cfg_win_open - CycleFrameWords - 40 * c;
      end
      cycle = u_model.eval_cycle + 1;
      if (clk_count + 100 > tick_clock(cycle)) cycle++;
      tick = tick_clock(cycle + 1);
      poll_selftest(tick_clock(cycle) + frame_end - 400, tick + cfg_win_open, tick, 1'b0, started,
                    stopped, refusal);
      check_status();
      $display("frame end %0d: self-test from %0d to %0d, tick %0d", frame_end, started, stopped,
               tick);
      tries++;
      if (started == 0 || stopped == 0) begin
        frame_end -= 1000;
        continue;
      end
      spanned = started < tick && stopped > tick + 8;
      shift = longint'(tick) - longint'((started + stopped) / 2);
      if (!spanned) frame_end = int'(longint'(frame_end) + shift);
      if (frame_end > WinClose - 300) frame_end = WinClose - 300;
      if (frame_end < cfg_win_open + 2000) frame_end = cfg_win_open + 2000;
    end
    if (!spanned) begin
      tb_fail("the self-test job was never seen running across a tick");
      return;
    end

    // trip, queue the resync for the next tick, then the acknowledge inside the job
    software_trip();
    wait_clocks(200);
    chan_cmd(4'(1 << chan), CMD_RESYNC);
    cycle = u_model.eval_cycle + 1;
    tick = tick_clock(cycle + 1);
    if (clk_count + 2000 > tick_clock(cycle) + frame_end) tb_fail("resync command after the decision");
    poll_selftest(tick_clock(cycle) + frame_end - 400, tick + cfg_win_open, tick, 1'b1, started,
                  stopped, refusal);
    check_status();
    expect_state(chan, CH_RESYNC, "resync command");
    $display("self-test from %0d to %0d, tick %0d", started, stopped, tick);
    if (!(started < tick && stopped > tick)) tb_fail("the self-test job did not run across the tick");
    if (refusal != 0) tb_fail($sformatf("acknowledge refused (%0d) by the model", refusal));
    reg_read(RegStatus, status);
    expect_equal("STATUS after the confirm", status, {20'b0, u_model.ack_status, 7'b0,
                 u_model.tripped()}, 32'h0000_0E01);
    if (hub_cmd_count(chan, FT_START, tick) != 1) tb_fail("no FT_START at the tick of the self-test");
    if (u_model.resync_cycle != cycle + 1) begin
      tb_fail($sformatf("resync of cycle %0d, expected %0d", u_model.resync_cycle, cycle + 1));
    end
    wait_resync_result(chan, 4, code);
    if (code != 0) tb_fail($sformatf("resync across the self-test ended with code %0d", code));
    run_cycles(2);
    expect_no_trip("after the acknowledge");
  endtask

  // A core commit changing one word, in the cycle after the latest evaluation. Back-to-back
  // reads of the active word bracket the configuration boundary at which it is swapped in: the
  // last read with the old value samples before it, the first with the new value at or after
  // it, each on one of the last three clocks of its access. The idle clocks of DIAG_STATUS,
  // from that boundary to the opening of the next window with the WIN_OPEN then in use, are
  // checked once the table sweep is over.
  task automatic idle_after_commit(string label, int unsigned index, logic [31:0] value);
    int unsigned cycle;
    logic [31:0] data;
    logic [31:0] old_value;
    longint unsigned old_done;
    longint unsigned new_done;
    longint unsigned opening;
    longint unsigned deadline;
    int unsigned low;
    int unsigned high;
    int unsigned idle;
    cycle = u_model.eval_cycle + 1;
    old_value = u_model.core_active[index];
    write_core(index, value);
    commit_core();
    wait_until(tick_clock(cycle));
    deadline = tick_clock(cycle) + cfg_win_close + OutputLatencyMax + 2000;
    old_done = 0;
    new_done = 0;
    while (new_done == 0 && clk_count < deadline) begin
      reg_read(RegCoreActive + 16'(4 * index), data);
      if (data == value) new_done = u_apb.last_done;
      else if (data == old_value) old_done = u_apb.last_done;
      else tb_fail($sformatf("%s: active word %0d reads %0d", label, index, data));
    end
    if (new_done == 0 || old_done == 0) begin
      tb_fail($sformatf("%s: no swap seen in cycle %0d", label, cycle));
      return;
    end

    // window k+1 opens at its tick plus the WIN_OPEN of the bank now active
    opening = tick_clock(cycle + 1) + ((index == CoreWinOpen) ? value : cfg_win_open);
    low = int'(opening - new_done);
    high = int'(opening - (old_done - 2));
    if (low > 65_535) low = 65_535;
    if (high > 65_535) high = 65_535;
    wait_until(new_done + 400);
    reg_read(RegDiagStatus, data);
    idle = data[23:8];
    $display("%s: boundary of cycle %0d from %0d to %0d, window %0d opens at %0d, DIAG_STATUS idle %0d, expected %0d to %0d",
             label, cycle, old_done - 2, new_done, cycle + 1, opening, idle, low, high);
    if (idle < low || idle > high) begin
      tb_fail($sformatf("%s: DIAG_STATUS idle clocks %0d, expected %0d to %0d", label, idle, low,
                        high));
    end
    next_cycle(cycle);
  endtask

  // WIN_OPEN 2,000 to 6,000 and back, each beside a commit that leaves the timing alone
  task automatic test_diag_idle_win_open();
    int unsigned cycle;
    send_offset_random = 1'b0;
    for (int c = 0; c < NumChan; c++) send_offset[c] = 3000 + 100 * c;
    run_cycles(2);
    idle_after_commit("DEGRADED_CYCLES with WIN_OPEN 2,000", CoreDegradedCycles, 999);
    idle_after_commit("WIN_OPEN 2,000 to 6,000", CoreWinOpen, 6000);
    idle_after_commit("DEGRADED_CYCLES with WIN_OPEN 6,000", CoreDegradedCycles, 1000);
    idle_after_commit("WIN_OPEN 6,000 to 2,000", CoreWinOpen, 2000);
    run_cycles(1);
  endtask

  // output latency with a full job table and full-rate links
  task automatic test_perf_jobs();
    for (int c = 0; c < NumChan; c++) begin
      tx_gap_pct[c] = 0;
      sync_ready_pct[c] = 50;
    end
    om_ready_pct = 50;
    bring_up();
    for (int j = 0; j < NumJobs; j++) begin
      case (j % 4)
        0: write_job(j, job_word0(JOB_MARCH, j % 12, 1), job_word1(1, 40, 1));
        1: write_job(j, job_word0(JOB_CFG_CRC, j % 3, 0), job_word1(1, 600, 1));
        2: write_job(j, job_word0(JOB_LOOPBACK, j % 4, 7), job_word1(1, 100, 1));
        default: write_job(j, job_word0(JOB_SELFTEST, 3, 16'h0100), job_word1(1, 200, 1));
      endcase
    end
    load_jobs();
    run_cycles(8);
    u_model.report_latency("output_latency_full_jobs");
  endtask

  // trip causes without a register path

  localparam int unsigned CrcJobBudget = 1000;

  // exactly one EV_TRIP since reset, holding the one cause, in the time window
  task automatic check_trip_record(trip_cause_e cause, longint unsigned earliest,
                                   longint unsigned latest);
    int unsigned trips;
    trips = 0;
    soe_read_all();
    for (int i = 0; i < u_rec.record_count; i++) begin
      if (u_rec.records[i][63:58] != EV_TRIP) continue;
      trips++;
      expect_equal("EV_TRIP causes", u_rec.records[i][31:0], 32'(1) << cause);
      if (!u_rec.time_in(u_rec.records[i], earliest, latest)) begin
        tb_fail($sformatf("EV_TRIP at %0d us, expected %0d to %0d us", u_rec.records[i][51:32],
                          u_rec.micros(earliest), u_rec.micros(latest)));
      end
    end
    if (trips != 1) tb_fail($sformatf("%0d EV_TRIP records, expected 1", trips));
  endtask

  task automatic check_irq(logic [31:0] bits, string what);
    logic [31:0] data;
    reg_read(RegIrqStatus, data);
    if ((data & bits) != bits) begin
      tb_fail($sformatf("IRQ_STATUS %08h after %s, expected bits %08h", data, what, bits));
    end
  endtask

  // values forced onto an output of copy B of the health manager
  health_out_t dup_health;
  logic [31:0] dup_degraded;
  logic [NumChan-1:0][7:0] dup_persist;
  logic [NumChan-1:0][4:0] dup_probation;

  // one output of copy B differs from copy A on exactly one rising edge
  // The forces reach nets of the RTL hierarchy, which a flat netlist does not hold.
  task automatic force_copy_b(int unsigned kind, int unsigned chan);
`ifdef ERY_GLS
    tb_fail("copy B forces need the RTL hierarchy");
`elsif __ICARUS__
    tb_fail("copy B forces reach variables driven by ports, which Icarus Verilog cannot force");
`else
    @(negedge clk);
    case (kind)
      0: begin
        dup_degraded = u_dut.degraded_remaining_b ^ 32'h1;
        force u_dut.degraded_remaining_b = dup_degraded;
      end
      1: begin
        dup_health = u_dut.health_b;
        dup_health.voting = dup_health.voting ^ (NumChan'(1) << chan);
        force u_dut.health_b = dup_health;
      end
      2: begin
        dup_persist = u_dut.persist_count_b;
        dup_persist = dup_persist ^ ((8 * NumChan)'(1) << (8 * chan));
        force u_dut.persist_count_b = dup_persist;
      end
      default: begin
        dup_probation = u_dut.probation_count_b;
        dup_probation = dup_probation ^ ((5 * NumChan)'(1) << (5 * chan));
        force u_dut.probation_count_b = dup_probation;
      end
    endcase
    @(negedge clk);
    case (kind)
      0: release u_dut.degraded_remaining_b;
      1: release u_dut.health_b;
      2: release u_dut.persist_count_b;
      default: release u_dut.probation_count_b;
    endcase
`endif
  endtask

  // the comparator of the duplicated voter and health manager
  task automatic test_trip_dup();
    int unsigned cycle;
    longint unsigned cause;
    bring_up();
    next_cycle(cycle);
    wait_clocks(2000 + 3000 * (seed % 4));
    reg_write(RegIrqStatus, '1);
    @(negedge clk);
    u_model.start_trip_measure();
    cause = u_model.measure_trip_start;
    force_copy_b(seed % 4, rotate(0));
    u_model.latch_cause(TC_DUP, cause, 1'b1);
    wait_clocks(200);
    if (!u_model.trip_disable_seen || u_model.trip_to_disable > TripLatencyMax) begin
      tb_fail($sformatf("outputs enabled %0d clocks after the difference",
                        u_model.trip_to_disable));
    end
    if (!u_model.trip_frame_seen || u_model.trip_to_frame > TripLatencyMax) begin
      tb_fail($sformatf("trip frame offered %0d clocks after the difference",
                        u_model.trip_to_frame));
    end
    reg_check("TRIP_CAUSE", RegTripCause, 32'(u_model.trip_latched));
    reg_check("TRIP_PRESENT", RegTripPresent, 32'(u_model.present_causes()));
    reg_check("STATUS", RegStatus, {24'b0, u_model.trip_frame_accepted, 6'b0, 1'b1}, 32'h81);
    check_irq(32'h1, "the difference");
    check_trip_record(TC_DUP, cause, cause + TripLatencyMax);

    // acknowledge without arm, a cycle tripped, then the release
    acknowledge(3, 1'b0);
    run_cycles(1);
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the release");
    check_irq(32'h2, "the release");
  endtask

  // a stuck bit of the active core bank, found by the configuration crc job
  task automatic test_trip_cfg_crc();
    diag_counts_t earlier;
    diag_counts_t later;
    int unsigned cycle;
    longint unsigned earliest;
    longint unsigned latest;
    longint unsigned fell;
    core_cfg_t stuck;
    bring_up();
    write_job(0, job_word0(JOB_CFG_CRC, 0, 0), job_word1(1, CrcJobBudget, 1));
    load_jobs();
    read_diag(earlier);
    run_cycles(2);
    read_diag(later);
    expect_count("DIAG_PASS before the fault", earlier.pass, later.pass, 1, 3);
    expect_count("DIAG_FAIL before the fault", earlier.fail, later.fail, 0, 0);
    earlier = later;

    // in idle time, after this cycle's job; one bit of DEGRADED_CYCLES, unused in 2oo4
    wait_clocks(4000);
    reg_write(RegIrqStatus, '1);
    @(negedge clk);
`ifdef ERY_GLS
    tb_fail("the configuration force needs the RTL hierarchy");
`elsif __ICARUS__
    tb_fail("the configuration force reaches a variable driven by a port, which Icarus Verilog cannot force");
`else
    stuck = u_dut.u_regfile.u_cfg.core_active;
    stuck.degraded_cycles ^= 32'h1 << (2 + seed % 8);
    force u_dut.u_regfile.u_cfg.core_active = stuck;
`endif
    if (!out_enable) tb_fail("outputs disabled before the next crc job");

    // the job after the next boundary finds it; evaluation can start once the window is open
    cycle = u_model.eval_cycle + 1;
    earliest = tick_clock(cycle) + cfg_win_open;
    latest = tick_clock(cycle) + cfg_win_close + 1 + OutputLatencyMax + 4 * NumJobs +
        CrcJobBudget + 3 + TripLatencyMax;
    while (out_enable && clk_count < latest + cfg_period) @(posedge clk);
    fell = clk_count;
`ifndef ERY_GLS
`ifndef __ICARUS__
    release u_dut.u_regfile.u_cfg.core_active;
`endif
`endif
    if (out_enable) begin
      tb_fail("the configuration crc job did not trip");
      return;
    end
    u_model.latch_cause(TC_CFG_CRC, (fell > earliest + TripLatencyMax) ? fell - TripLatencyMax :
                        earliest, 1'b0);
    next_cycle(cycle);
    earliest = u_model.cycle_eval_start[cycle];
    latest = earliest + OutputLatencyMax + 4 * NumJobs + CrcJobBudget + 3 + TripLatencyMax;
    if (fell <= earliest || fell > latest) begin
      tb_fail($sformatf("outputs disabled at %0d, expected %0d to %0d", fell, earliest + 1,
                        latest));
    end
    read_diag(later);
    expect_count("DIAG_FAIL", earlier.fail, later.fail, 1, 1);
    check_irq(32'h401, "the crc mismatch");
    check_trip_record(TC_CFG_CRC, earliest, fell);

    // the bank is whole again, so the jobs pass and the trip can be released
    read_diag(earlier);
    run_cycles(2);
    read_diag(later);
    expect_count("DIAG_FAIL after the fault", earlier.fail, later.fail, 0, 0);
    expect_count("DIAG_PASS after the fault", earlier.pass, later.pass, 1, 3);
    acknowledge(0);
    run_cycles(2);
    if (!out_enable) tb_fail("outputs not enabled after the release");
  endtask

  // SUSPECT left by a resync request and by a restart
  task automatic test_suspect_paths();
    int unsigned cycle;
    int unsigned chan;
    bring_up();
    chan = rotate(0);
    demand_flip_word[chan] = 3;
    demand_flip_mask[chan] = 32'h0000_0010;
    next_cycle(cycle);
    demand_flip_mask[chan] = '0;
    expect_state(chan, CH_SUSPECT, "demand disagreement");
    rejoin(chan);

    // a restart while tripped takes SUSPECT to PROBATION
    chan = rotate(1);
    demand_flip_word[chan] = 5;
    demand_flip_mask[chan] = 32'h0001_0000;
    next_cycle(cycle);
    demand_flip_mask[chan] = '0;
    expect_state(chan, CH_SUSPECT, "second demand disagreement");
    software_trip();
    chan_cmd(4'hF, CMD_RESTART);
    next_cycle(cycle);
    for (int c = 0; c < NumChan; c++) expect_state(c, CH_PROBATION, "restart");
    startup(ProbationCycles);
    acknowledge(0);
    run_cycles(2);
  endtask

  `ERY_TB_TEST("resync_full", begin cycle_limit = 80; test_resync_full(); end)
  `ERY_TB_TEST("resync_donor_fail", test_resync_donor_fail())
  `ERY_TB_TEST("resync_cex", begin cycle_limit = 90; test_resync_cex(); end)
  `ERY_TB_TEST("resync_codes", begin cycle_limit = 90; test_resync_codes(); end)
  `ERY_TB_TEST("diag_pulse", begin cycle_limit = 100; test_diag_pulse(); end)
  `ERY_TB_TEST("diag_loopback", test_diag_loopback())
  `ERY_TB_TEST("diag_cfg_crc", test_diag_cfg_crc())
  `ERY_TB_TEST("diag_march", test_diag_march())
  `ERY_TB_TEST("diag_selftest", test_diag_selftest())
  `ERY_TB_TEST("diag_overrun", test_diag_overrun())
  `ERY_TB_TEST("dr17_selftest_tick", test_dr17_selftest_tick())
  `ERY_TB_TEST("resync_buffer_ecc", test_resync_buffer_ecc())
  `ERY_TB_TEST("resync_donor_group", begin cycle_limit = 90; test_resync_donor_group(); end)
  `ERY_TB_TEST("resync_chunk_crc", test_resync_chunk_crc())
  `ERY_TB_TEST("perf_jobs", test_perf_jobs())
  `ERY_TB_TEST("trip_dup", test_trip_dup())
  `ERY_TB_TEST("trip_cfg_crc", test_trip_cfg_crc())
  `ERY_TB_TEST("suspect_paths", begin cycle_limit = 90; test_suspect_paths(); end)
  `ERY_TB_TEST("diag_idle_win_open", test_diag_idle_win_open())
