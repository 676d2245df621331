`include "ery_assert.svh"

module ery_regfile_cfg
  import ery_pkg::*;
  import ery_crc_pkg::*;
#(
    localparam int unsigned NumBanks = 3,
    localparam int unsigned CfgAddrWidth = 8,
    localparam int unsigned TabWordWidth = 9,
    localparam int unsigned TabIndexWidth = 7
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              wr_valid_i,
    input  logic          [ CfgAddrWidth-1:0] wr_addr_i,
    input  logic          [    WordWidth-1:0] wr_data_i,
    input  logic          [              3:0] wr_strb_i,
    input  logic          [ CfgAddrWidth-1:0] rd_addr_i,
    output logic          [    WordWidth-1:0] rd_data_o,
    output logic          [     NumBanks-1:0] lock_o,
    output logic                              commit_done_o,
    output logic                              commit_rejected_o,
    input  logic                              tab_start_i,
    input  logic                              tab_we_i,
    input  logic                              tab_jobs_i,
    input  logic          [ TabWordWidth-1:0] tab_word_i,
    input  logic          [    WordWidth-1:0] tab_wdata_i,
    input  logic          [              3:0] tab_strb_i,
    output logic                              tab_idle_o,
    output logic                              tab_done_o,
    output logic          [    WordWidth-1:0] tab_rdata_o,
    input  logic                              cfg_boundary_i,
    output core_cfg_t                         core_cfg_o,
    input  logic                              atab_re_i,
    input  logic          [TabIndexWidth-1:0] atab_addr_i,
    output analog_entry_t [              1:0] atab_rdata_o,
    output logic                              atab_uncorr_o
);

  localparam int unsigned EntryWidth = 64;
  localparam int unsigned TabDepth = 1 << TabIndexWidth;
  localparam int unsigned AnalogEntries = 2 * TabDepth;
  localparam int unsigned CoreIndexWidth = $clog2(CoreCfgWords);
  localparam int unsigned CoreTableWords = 1 << CoreIndexWidth;
  localparam int unsigned CoreTableBits = CoreTableWords * WordWidth;

  // bank numbers
  localparam int unsigned BankCore = 0;
  localparam int unsigned BankAnalog = 1;
  localparam int unsigned BankJobs = 2;

  // word addresses
  localparam logic [CfgAddrWidth-1:0] AddrCommitCtrl = 8'h40;
  localparam logic [CfgAddrWidth-1:0] AddrCommitStatus = 8'h41;
  localparam logic [CfgAddrWidth-1:0] AddrCrcExpected = 8'h42;
  localparam logic [CfgAddrWidth-1:0] AddrCrcCalc = 8'h45;
  localparam logic [CfgAddrWidth-1:0] AddrCoreShadow = 8'h80;
  localparam logic [CfgAddrWidth-1:0] AddrCoreActive = 8'hC0;

  typedef enum logic [1:0] {
    CS_IDLE  = 2'd0,
    CS_CHECK = 2'd1,
    CS_WAIT  = 2'd2
  } commit_state_e;

  typedef enum logic [1:0] {
    CR_NONE      = 2'd0,
    CR_COMMITTED = 2'd1,
    CR_CRC       = 2'd2,
    CR_RULE      = 2'd3
  } commit_result_e;

  typedef enum logic [1:0] {
    TAB_IDLE,
    TAB_WAIT,
    TAB_CAPTURE,
    TAB_FINISH
  } tab_state_e;

  function automatic logic [WordWidth-1:0] merge_word(
      logic [WordWidth-1:0] old_word, logic [WordWidth-1:0] new_word, logic [3:0] strb);
    logic [WordWidth-1:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic in_block(logic [CfgAddrWidth-1:0] addr, logic [CfgAddrWidth-1:0] base,
                                    int unsigned words);
    return (addr >= base) && (32'(addr) < 32'(base) + words);
  endfunction

  // core bank
  core_cfg_t shadow_q;
  core_cfg_t active_q;
  logic [CoreTableWords-1:0][WordWidth-1:0] shadow_words;
  logic [CoreTableWords-1:0][WordWidth-1:0] active_words;
  logic [NumBanks-1:0][WordWidth-1:0] crc_expected_q;
  logic [NumBanks-1:0][WordWidth-1:0] crc_calc_q;
  commit_state_e [NumBanks-1:0] state_q;
  commit_result_e [NumBanks-1:0] result_q;
  logic [NumBanks-1:0] locked;
  logic [CoreIndexWidth-1:0] core_index_q;
  logic [WordWidth-1:0] core_crc_q;
  logic [WordWidth-1:0] core_crc_next;
  logic core_done;
  logic rules_ok_q;
  logic [NumBanks-1:0] check_done;
  logic [NumBanks-1:0][WordWidth-1:0] check_crc;
  logic [NumBanks-1:0] commit_start;
  logic analog_active_q;
  logic jobs_active_q;

  for (genvar k = 0; k < NumBanks; k++) begin : g_lock
    assign locked[k] = state_q[k] != CS_IDLE;
  end

  assign commit_start = (wr_valid_i && wr_addr_i == AddrCommitCtrl && wr_strb_i[0]) ?
      wr_data_i[NumBanks-1:0] & ~locked : '0;

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q       <= CoreCfgReset;
      crc_expected_q <= '0;
    end else if (wr_valid_i) begin
      for (int i = 0; i < CoreCfgWords; i++) begin
        if (wr_addr_i == AddrCoreShadow + CfgAddrWidth'(i) && !locked[BankCore]) begin
          shadow_q[WordWidth*i+:WordWidth] <= merge_word(shadow_words[i], wr_data_i, wr_strb_i);
        end
      end
      for (int k = 0; k < NumBanks; k++) begin
        if (wr_addr_i == AddrCrcExpected + CfgAddrWidth'(k) && !locked[k]) begin
          crc_expected_q[k] <= merge_word(crc_expected_q[k], wr_data_i, wr_strb_i);
        end
      end
    end
  end

  // The rules are registered, which is safe because a locked shadow bank is stable long
  // before its 13 words have been checked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rules_ok_q <= 1'b1;
    end else begin
      rules_ok_q <= (shadow_q.period >= PeriodMin) && (shadow_q.period <= PeriodMax) &&
          (shadow_q.win_open < shadow_q.win_close) && (shadow_q.win_close < shadow_q.period) &&
          (shadow_q.win_close - shadow_q.win_open >= WindowMin - 1) &&
          (shadow_q.persist_limit >= 32'd1) && (shadow_q.persist_limit <= 32'd255) &&
          (shadow_q.xcheck_filter >= 32'd1) && (shadow_q.xcheck_filter <= 32'd15) &&
          (shadow_q.wdog_min < shadow_q.wdog_max) && (shadow_q.ack_window != '0);
    end
  end

  // The word views are padded with zeros to a power of two so that no index reads past
  // the end.
  assign shadow_words = CoreTableBits'(shadow_q);
  assign active_words = CoreTableBits'(active_q);

  // core check
  assign core_crc_next = crc32c_word(core_crc_q, shadow_words[core_index_q]);
  assign core_done = state_q[BankCore] == CS_CHECK && 32'(core_index_q) == CoreCfgWords - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_index_q <= '0;
      core_crc_q   <= CRC32C_INIT;
    end else if (commit_start[BankCore]) begin
      core_index_q <= '0;
      core_crc_q   <= CRC32C_INIT;
    end else if (state_q[BankCore] == CS_CHECK && !core_done) begin
      core_index_q <= core_index_q + 1'b1;
      core_crc_q   <= core_crc_next;
    end
  end

  assign check_done[BankCore] = core_done;
  assign check_crc[BankCore]  = ~core_crc_next;

  // commit state per bank
  logic [NumBanks-1:0] swap;
  logic [NumBanks-1:0] reject;

  always_comb begin
    swap   = '0;
    reject = '0;
    for (int k = 0; k < NumBanks; k++) begin
      swap[k] = state_q[k] == CS_WAIT && cfg_boundary_i;
      reject[k] = check_done[k] && ((check_crc[k] != crc_expected_q[k]) ||
          (k == BankCore && !rules_ok_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= {NumBanks{CS_IDLE}};
      result_q          <= {NumBanks{CR_NONE}};
      crc_calc_q        <= '0;
      active_q          <= CoreCfgReset;
      analog_active_q   <= 1'b0;
      jobs_active_q     <= 1'b0;
      commit_done_o     <= 1'b0;
      commit_rejected_o <= 1'b0;
    end else begin
      commit_done_o     <= swap != '0;
      commit_rejected_o <= reject != '0;
      for (int k = 0; k < NumBanks; k++) begin
        if (commit_start[k]) begin
          state_q[k] <= CS_CHECK;
        end else if (check_done[k]) begin
          crc_calc_q[k] <= check_crc[k];
          if (!reject[k]) begin
            state_q[k] <= CS_WAIT;
          end else begin
            state_q[k]  <= CS_IDLE;
            result_q[k] <= (check_crc[k] != crc_expected_q[k]) ? CR_CRC : CR_RULE;
          end
        end else if (swap[k]) begin
          state_q[k]  <= CS_IDLE;
          result_q[k] <= CR_COMMITTED;
        end
      end
      if (swap[BankCore]) begin
        active_q <= shadow_q;
      end
      if (swap[BankAnalog]) begin
        analog_active_q <= !analog_active_q;
      end
      if (swap[BankJobs]) begin
        jobs_active_q <= !jobs_active_q;
      end
    end
  end

  assign lock_o = locked;
  assign core_cfg_o = active_q;

  // register reads
  always_comb begin
    rd_data_o = '0;
    if (rd_addr_i == AddrCommitStatus) begin
      for (int k = 0; k < NumBanks; k++) begin
        rd_data_o[4*k+:4] = {result_q[k], state_q[k]};
      end
    end
    for (int k = 0; k < NumBanks; k++) begin
      if (rd_addr_i == AddrCrcExpected + CfgAddrWidth'(k)) begin
        rd_data_o = crc_expected_q[k];
      end
      if (rd_addr_i == AddrCrcCalc + CfgAddrWidth'(k)) begin
        rd_data_o = crc_calc_q[k];
      end
    end
    if (in_block(rd_addr_i, AddrCoreShadow, CoreCfgWords)) begin
      rd_data_o = shadow_words[CoreIndexWidth'(rd_addr_i-AddrCoreShadow)];
    end
    if (in_block(rd_addr_i, AddrCoreActive, CoreCfgWords)) begin
      rd_data_o = active_words[CoreIndexWidth'(rd_addr_i-AddrCoreActive)];
    end
  end

  // table RAMs, analog per bank and point parity, jobs per bank
  // analog RAM r holds the points of parity r[0] of bank r[1]
  logic a_req[4];
  logic a_we[4];
  logic [TabIndexWidth-1:0] a_addr[4];
  logic [EntryWidth-1:0] a_wdata[4];
  logic [EntryWidth-1:0] a_rdata[4];
  logic [3:0] a_uncorr;
  logic [3:0] a_init;
  logic j_req[2];
  logic j_we[2];
  logic [TabIndexWidth-1:0] j_addr[2];
  logic [EntryWidth-1:0] j_wdata[2];
  logic [EntryWidth-1:0] j_rdata[2];
  logic [1:0] j_init;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar p = 0; p < 2; p++) begin : g_parity
      logic [71:0] unused_analog_test;
      logic unused_analog_corr;

      ery_ram_sp #(
          .Depth    (TabDepth),
          .DataWidth(EntryWidth)
      ) u_analog (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .init_done_o (a_init[2*b+p]),
          .req_i       (a_req[2*b+p]),
          .we_i        (a_we[2*b+p]),
          .addr_i      (a_addr[2*b+p]),
          .wdata_i     (a_wdata[2*b+p]),
          .rdata_o     (a_rdata[2*b+p]),
          .ecc_corr_o  (unused_analog_corr),
          .ecc_uncorr_o(a_uncorr[2*b+p]),
          .test_en_i   (1'b0),
          .test_req_i  (1'b0),
          .test_we_i   (1'b0),
          .test_addr_i ('0),
          .test_wdata_i('0),
          .test_rdata_o(unused_analog_test)
      );
    end

    logic [71:0] unused_jobs_test;
    logic unused_jobs_corr;
    logic unused_jobs_uncorr;

    ery_ram_sp #(
        .Depth    (TabDepth),
        .DataWidth(EntryWidth)
    ) u_jobs (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .init_done_o (j_init[b]),
        .req_i       (j_req[b]),
        .we_i        (j_we[b]),
        .addr_i      (j_addr[b]),
        .wdata_i     (j_wdata[b]),
        .rdata_o     (j_rdata[b]),
        .ecc_corr_o  (unused_jobs_corr),
        .ecc_uncorr_o(unused_jobs_uncorr),
        .test_en_i   (1'b0),
        .test_req_i  (1'b0),
        .test_we_i   (1'b0),
        .test_addr_i ('0),
        .test_wdata_i('0),
        .test_rdata_o(unused_jobs_test)
    );
  end

  // register access engine
  tab_state_e tab_state_q;
  tab_state_e tab_state_d;
  logic tab_we_q;
  logic tab_jobs_q;
  logic [TabWordWidth-1:0] tab_word_q;
  logic [WordWidth-1:0] tab_wdata_q;
  logic [3:0] tab_strb_q;
  logic tab_bank_q;
  logic [EntryWidth-1:0] tab_entry_q;
  logic [WordWidth-1:0] tab_rdata_q;
  logic tab_issue;
  logic tab_ready;
  logic tab_jobs;
  logic [TabWordWidth-1:1] tab_point;
  logic tab_bank;
  logic tab_parity;
  logic [TabIndexWidth-1:0] tab_index;
  logic [EntryWidth-1:0] tab_rd_entry;
  logic [EntryWidth-1:0] tab_wr_entry;

  // A request is issued in its first clock when the RAMs are ready, and otherwise waits
  // with its fields held.
  assign tab_jobs = (tab_state_q == TAB_IDLE) ? tab_jobs_i : tab_jobs_q;
  assign tab_point = (tab_state_q == TAB_IDLE) ? tab_word_i[TabWordWidth-1:1] :
      tab_word_q[TabWordWidth-1:1];
  assign tab_bank = (tab_state_q == TAB_IDLE || tab_state_q == TAB_WAIT) ?
      (tab_jobs ? !jobs_active_q : !analog_active_q) : tab_bank_q;
  assign tab_ready = tab_jobs ? (j_init == '1) : (a_init == '1);

  // Point p sits in the RAM of parity p[0] at index p/2, and job j at index j.
  assign tab_parity = tab_point[1];
  assign tab_index = tab_jobs ? tab_point[TabIndexWidth:1] : tab_point[TabWordWidth-1:2];

  assign tab_issue = ((tab_state_q == TAB_IDLE && tab_start_i) || tab_state_q == TAB_WAIT) &&
      tab_ready;
  always_comb begin
    if (tab_jobs_q) begin
      tab_rd_entry = j_rdata[tab_bank_q];
    end else begin
      tab_rd_entry = a_rdata[{tab_bank_q, tab_word_q[1]}];
    end
  end

  always_comb begin
    tab_wr_entry = tab_entry_q;
    if (tab_word_q[0]) begin
      tab_wr_entry[EntryWidth-1:WordWidth] =
          merge_word(tab_entry_q[EntryWidth-1:WordWidth], tab_wdata_q, tab_strb_q);
    end else begin
      tab_wr_entry[WordWidth-1:0] = merge_word(tab_entry_q[WordWidth-1:0], tab_wdata_q, tab_strb_q);
    end
  end

  always_comb begin
    tab_state_d = tab_state_q;
    unique case (tab_state_q)
      TAB_IDLE: begin
        if (tab_start_i && tab_issue) begin
          tab_state_d = TAB_CAPTURE;
        end else if (tab_start_i) begin
          tab_state_d = TAB_WAIT;
        end
      end
      TAB_WAIT: begin
        if (tab_issue) begin
          tab_state_d = TAB_CAPTURE;
        end
      end
      TAB_CAPTURE: tab_state_d = TAB_FINISH;
      TAB_FINISH:  tab_state_d = TAB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_state_q <= TAB_IDLE;
      tab_we_q    <= 1'b0;
      tab_jobs_q  <= 1'b0;
      tab_word_q  <= '0;
      tab_wdata_q <= '0;
      tab_strb_q  <= '0;
      tab_bank_q  <= 1'b0;
      tab_entry_q <= '0;
      tab_rdata_q <= '0;
    end else begin
      tab_state_q <= tab_state_d;
      if (tab_state_q == TAB_IDLE && tab_start_i) begin
        tab_we_q    <= tab_we_i;
        tab_jobs_q  <= tab_jobs_i;
        tab_word_q  <= tab_word_i;
        tab_wdata_q <= tab_wdata_i;
        tab_strb_q  <= tab_strb_i;
      end
      if (tab_issue) begin
        tab_bank_q <= tab_bank;
      end
      if (tab_state_q == TAB_CAPTURE) begin
        tab_entry_q <= tab_rd_entry;
        tab_rdata_q <= tab_word_q[0] ? tab_rd_entry[EntryWidth-1:WordWidth] :
            tab_rd_entry[WordWidth-1:0];
      end
    end
  end

  assign tab_idle_o  = tab_state_q == TAB_IDLE;
  assign tab_done_o  = tab_state_q == TAB_FINISH;
  assign tab_rdata_o = tab_rdata_q;

  // table checkers
  logic a_walk_req;
  logic [TabIndexWidth:0] a_walk_index;
  logic a_walk_gnt;
  logic a_walk_parity_q;
  logic a_walk_busy;
  logic [EntryWidth-1:0] a_walk_rdata;
  logic [EntryWidth-1:0] j_walk_rdata;
  logic j_walk_req;
  logic [TabIndexWidth-1:0] j_walk_index;
  logic j_walk_gnt;
  logic j_walk_busy;
  logic tab_write;
  logic [1:0] tab_commit_bank;
  logic tab_active_bank;

  assign tab_write = tab_state_q == TAB_FINISH && tab_we_q;
  assign tab_commit_bank = tab_jobs_q ? 2'(BankJobs) : 2'(BankAnalog);
  assign tab_active_bank = tab_jobs_q ? jobs_active_q : analog_active_q;

  // Register accesses win the shadow RAM port and the checker waits for them.
  assign a_walk_gnt = !(tab_issue && !tab_jobs && tab_parity == a_walk_index[0]) &&
      !(tab_write && !tab_jobs_q && tab_word_q[1] == a_walk_index[0]) && (a_init == '1);
  assign j_walk_gnt = !(tab_issue && tab_jobs) && !(tab_write && tab_jobs_q) && (j_init == '1);

  // shadow read data for the checkers
  always_comb begin
    a_walk_rdata = a_rdata[{!analog_active_q, a_walk_parity_q}];
    j_walk_rdata = j_rdata[!jobs_active_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_walk_parity_q <= 1'b0;
    end else if (a_walk_req && a_walk_gnt) begin
      a_walk_parity_q <= a_walk_index[0];
    end
  end

  ery_regfile_walk #(
      .Entries(AnalogEntries)
  ) u_analog_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (commit_start[BankAnalog]),
      .rd_req_o  (a_walk_req),
      .rd_index_o(a_walk_index),
      .rd_gnt_i  (a_walk_gnt),
      .rd_data_i (a_walk_rdata),
      .busy_o    (a_walk_busy),
      .done_o    (check_done[BankAnalog]),
      .crc_o     (check_crc[BankAnalog])
  );

  ery_regfile_walk #(
      .Entries(TabDepth)
  ) u_jobs_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (commit_start[BankJobs]),
      .rd_req_o  (j_walk_req),
      .rd_index_o(j_walk_index),
      .rd_gnt_i  (j_walk_gnt),
      .rd_data_i (j_walk_rdata),
      .busy_o    (j_walk_busy),
      .done_o    (check_done[BankJobs]),
      .crc_o     (check_crc[BankJobs])
  );

  // port select
  logic atab_bank_q;
  logic atab_read_q;

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      a_req[r]   = 1'b0;
      a_we[r]    = 1'b0;
      a_addr[r]  = '0;
      a_wdata[r] = '0;
    end
    for (int r = 0; r < 2; r++) begin
      j_req[r]   = 1'b0;
      j_we[r]    = 1'b0;
      j_addr[r]  = '0;
      j_wdata[r] = '0;
    end

    // the analog selector reads both points of a pair from the active bank
    for (int p = 0; p < 2; p++) begin
      a_req[{analog_active_q, 1'(p)}]  = atab_re_i;
      a_addr[{analog_active_q, 1'(p)}] = atab_addr_i;
    end

    if (a_walk_req && a_walk_gnt) begin
      a_req[{!analog_active_q, a_walk_index[0]}]  = 1'b1;
      a_addr[{!analog_active_q, a_walk_index[0]}] = a_walk_index[TabIndexWidth:1];
    end
    if (j_walk_req && j_walk_gnt) begin
      j_req[!jobs_active_q]  = 1'b1;
      j_addr[!jobs_active_q] = j_walk_index;
    end

    if (tab_issue && !tab_jobs) begin
      a_req[{tab_bank, tab_parity}]  = 1'b1;
      a_addr[{tab_bank, tab_parity}] = tab_index;
    end
    if (tab_issue && tab_jobs) begin
      j_req[tab_bank]  = 1'b1;
      j_addr[tab_bank] = tab_index;
    end
    if (tab_write && !tab_jobs_q) begin
      a_req[{tab_bank_q, tab_word_q[1]}]   = 1'b1;
      a_we[{tab_bank_q, tab_word_q[1]}]    = 1'b1;
      a_addr[{tab_bank_q, tab_word_q[1]}]  = tab_word_q[TabWordWidth-1:2];
      a_wdata[{tab_bank_q, tab_word_q[1]}] = tab_wr_entry;
    end
    if (tab_write && tab_jobs_q) begin
      j_req[tab_bank_q]   = 1'b1;
      j_we[tab_bank_q]    = 1'b1;
      j_addr[tab_bank_q]  = tab_word_q[TabIndexWidth:1];
      j_wdata[tab_bank_q] = tab_wr_entry;
    end
  end

  // analog reader data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atab_bank_q <= 1'b0;
      atab_read_q <= 1'b0;
    end else begin
      atab_bank_q <= analog_active_q;
      atab_read_q <= atab_re_i;
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      atab_rdata_o[p] = analog_entry_t'(a_rdata[{atab_bank_q, 1'(p)}]);
    end
    atab_uncorr_o = atab_read_q && (a_uncorr[{atab_bank_q, 1'b0}] || a_uncorr[{atab_bank_q, 1'b1}]);
  end

  `ERY_ASSERT(TabStartIdle_A, tab_start_i |-> tab_state_q == TAB_IDLE, clk_i, rst_ni)
  `ERY_ASSERT(ShadowWriteUnlocked_A, tab_write |-> !locked[tab_commit_bank], clk_i, rst_ni)
  `ERY_ASSERT(WriteToShadow_A, tab_write |-> tab_bank_q != tab_active_bank, clk_i, rst_ni)
  `ERY_ASSERT(ReaderNeverOnShadow_A,
              atab_re_i |-> !(tab_issue && !tab_jobs && tab_bank == analog_active_q), clk_i, rst_ni)
  `ERY_ASSERT(WalkOnlyInCheck_A, a_walk_busy |-> state_q[BankAnalog] == CS_CHECK, clk_i, rst_ni)
  `ERY_ASSERT(JobsWalkOnlyInCheck_A, j_walk_busy |-> state_q[BankJobs] == CS_CHECK, clk_i, rst_ni)
  `ERY_ASSERT(SwapOnlyAtBoundary_A, swap != '0 |-> cfg_boundary_i, clk_i, rst_ni)
  `ERY_ASSERT(ReaderReady_A, atab_re_i |-> a_init == '1, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(StateKnown_A, {state_q, tab_state_q, lock_o}, clk_i, rst_ni)

endmodule
