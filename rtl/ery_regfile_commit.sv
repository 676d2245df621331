`include "ery_assert.svh"

module ery_regfile_commit
  import ery_pkg::*;
  import ery_crc_pkg::*;
#(
    localparam int unsigned NumBanks = 3,
    localparam int unsigned CfgAddrWidth = 8
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        wr_valid_i,
    input  logic      [CfgAddrWidth-1:0]                wr_addr_i,
    input  logic      [   WordWidth-1:0]                wr_data_i,
    input  logic      [             3:0]                wr_strb_i,
    input  logic      [CfgAddrWidth-1:0]                rd_addr_i,
    output logic      [   WordWidth-1:0]                rd_data_o,
    output logic      [    NumBanks-1:0]                lock_o,
    output logic      [    NumBanks-1:0]                commit_start_o,
    input  logic      [    NumBanks-1:1]                check_done_i,
    input  logic      [    NumBanks-1:1][WordWidth-1:0] check_crc_i,
    output logic                                        analog_active_o,
    output logic                                        jobs_active_o,
    output logic                                        commit_done_o,
    output logic                                        commit_rejected_o,
    input  logic                                        cfg_boundary_i,
    output core_cfg_t                                   core_cfg_o,
    output logic      [   CoreBankWords-1:0][WordWidth-1:0] core_words_o,
    output pair_cfg_t                                   pair_cfg_o,
    output logic      [    NumBanks-1:0][WordWidth-1:0] crc_ref_o,
    output logic      [    NumBanks-1:0][WordWidth-1:0] crc_pending_o,
    output logic      [    NumBanks-1:0]                matched_o,
    input  logic      [    NumBanks-1:0]                swap_allow_i,
    input  logic      [    NumBanks-1:0]                swap_reject_i,
    output logic                                        jobs_commit_o
);

  localparam int unsigned CoreIndexWidth = $clog2(CoreBankWords);
  localparam int unsigned CoreTableWords = 1 << CoreIndexWidth;
  localparam int unsigned CoreTableBits = CoreTableWords * WordWidth;

  // bank numbers
  localparam int unsigned BankCore = 0;
  localparam int unsigned BankAnalog = 1;
  localparam int unsigned BankJobs = 2;

  // pairing words of the core bank, from 0x48
  localparam int unsigned PairCtrl = 0;
  localparam int unsigned PairWdog = 1;
  localparam int unsigned PairId = 2;
  localparam int unsigned PairLatency = 3;
  localparam int unsigned PairSlew = 4;
  localparam int unsigned PairLock = 5;
  localparam int unsigned PairDecideLimit = 6;

  typedef logic [CoreBankWords-1:0][WordWidth-1:0] bank_t;
  typedef logic [CorePairWords-1:0][WordWidth-1:0] pair_words_t;

  localparam bank_t BankReset = {CorePairReset, CoreCfgReset};

  // word addresses
  localparam logic [CfgAddrWidth-1:0] AddrCommitCtrl = 8'h40;
  localparam logic [CfgAddrWidth-1:0] AddrCommitStatus = 8'h41;
  localparam logic [CfgAddrWidth-1:0] AddrCrcExpected = 8'h42;
  localparam logic [CfgAddrWidth-1:0] AddrCrcCalc = 8'h45;
  localparam logic [CfgAddrWidth-1:0] AddrCoreShadow = 8'h80;
  localparam logic [CfgAddrWidth-1:0] AddrCoreActive = 8'hC0;

  // CRC-32C of the all-zero tables of 512 and 256 words after reset
  localparam logic [WordWidth-1:0] AnalogResetCrc = 32'hA489_834F;
  localparam logic [WordWidth-1:0] JobsResetCrc = 32'hEEAE_DE7C;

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

  function automatic logic [WordWidth-1:0] core_reset_crc();
    logic [WordWidth-1:0] crc;
    crc = CRC32C_INIT;
    for (int i = 0; i < CoreBankWords; i++) begin
      crc = crc32c_word(crc, BankReset[i]);
    end
    return ~crc;
  endfunction

  localparam logic [WordWidth-1:0] CoreResetCrc = core_reset_crc();

  // core bank, the words of core_cfg_t first and the pairing words after them
  bank_t shadow_q;
  bank_t active_q;
  core_cfg_t shadow_core;
  core_cfg_t active_core;
  pair_words_t shadow_pair;
  pair_words_t active_pair;
  logic [CoreTableWords-1:0][WordWidth-1:0] shadow_words;
  logic [CoreTableWords-1:0][WordWidth-1:0] active_words;
  logic [NumBanks-1:0][WordWidth-1:0] crc_expected_q;
  logic [NumBanks-1:0][WordWidth-1:0] crc_calc_q;
  logic [NumBanks-1:0][WordWidth-1:0] crc_ref_q;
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
  logic jobs_commit_q;

  assign shadow_core = core_cfg_t'(shadow_q[CoreCfgWords-1:0]);
  assign active_core = core_cfg_t'(active_q[CoreCfgWords-1:0]);
  assign shadow_pair = shadow_q[CoreBankWords-1:CoreCfgWords];
  assign active_pair = active_q[CoreBankWords-1:CoreCfgWords];

  for (genvar k = 0; k < NumBanks; k++) begin : g_lock
    assign locked[k] = state_q[k] != CS_IDLE;
  end

  assign commit_start = (wr_valid_i && wr_addr_i == AddrCommitCtrl && wr_strb_i[0]) ?
      wr_data_i[NumBanks-1:0] & ~locked : '0;

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q       <= BankReset;
      crc_expected_q <= '0;
    end else if (wr_valid_i) begin
      for (int i = 0; i < CoreBankWords; i++) begin
        if (wr_addr_i == AddrCoreShadow + CfgAddrWidth'(i) && !locked[BankCore]) begin
          shadow_q[i] <= merge_word(shadow_q[i], wr_data_i, wr_strb_i);
        end
      end
      for (int k = 0; k < NumBanks; k++) begin
        if (wr_addr_i == AddrCrcExpected + CfgAddrWidth'(k) && !locked[k]) begin
          crc_expected_q[k] <= merge_word(crc_expected_q[k], wr_data_i, wr_strb_i);
        end
      end
    end
  end

  // pairing rules, the last two only with pairing enabled
  localparam int unsigned RuleWidth = 35;

  logic pair_fields_ok;
  logic pair_timing_ok;
  logic [RuleWidth-1:0] paired_span;
  logic [RuleWidth-1:0] pair_wdog_clocks;
  logic [RuleWidth-1:0] three_periods;

  assign pair_fields_ok = (shadow_pair[PairCtrl][15:8] >= 8'd2) &&
      (shadow_pair[PairCtrl][23:16] != '0) && (shadow_pair[PairCtrl][31:24] != '0) &&
      (shadow_pair[PairWdog] >= 32'd1) && (shadow_pair[PairWdog] < (32'd1 << PairWdogWidth)) &&
      (shadow_pair[PairLatency] < (32'd1 << PairTickWidth)) &&
      (shadow_pair[PairSlew] >= 32'd1) && (shadow_pair[PairSlew] < (32'd1 << PairTickWidth)) &&
      (shadow_pair[PairLock] >= 32'd1) && (shadow_pair[PairLock] < (32'd1 << PairTickWidth)) &&
      (shadow_pair[PairDecideLimit] >= 32'd1) &&
      (shadow_pair[PairDecideLimit] < (32'd1 << PairLimitWidth));

  assign paired_span = RuleWidth'(shadow_core.win_close) + RuleWidth'(shadow_pair[PairSlew]) +
      RuleWidth'(shadow_pair[PairDecideLimit]) + RuleWidth'(WindowMin);
  assign pair_wdog_clocks = RuleWidth'(shadow_pair[PairWdog]) << $clog2(ClkPerUs);
  assign three_periods = (RuleWidth'(shadow_core.period) << 1) + RuleWidth'(shadow_core.period);
  assign pair_timing_ok = !shadow_pair[PairCtrl][0] || ((paired_span < RuleWidth'(
      shadow_core.period)) && (pair_wdog_clocks >= three_periods + RuleWidth'(4_096)));

  // the rules read only some of the core words
  logic unused_shadow_fields;
  assign unused_shadow_fields = ^shadow_core;

  // The rules are registered, which is safe because a locked shadow bank is stable long
  // before its 25 words have been checked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rules_ok_q <= 1'b1;
    end else begin
      rules_ok_q <= (shadow_core.period >= PeriodMin) && (shadow_core.period <= PeriodMax) &&
          (shadow_core.win_open < shadow_core.win_close) &&
          (shadow_core.win_close < shadow_core.period) &&
          (shadow_core.win_close - shadow_core.win_open >= WindowMin - 1) &&
          (shadow_core.persist_limit >= 32'd1) && (shadow_core.persist_limit <= 32'd255) &&
          (shadow_core.xcheck_filter >= 32'd1) && (shadow_core.xcheck_filter <= 32'd15) &&
          (shadow_core.wdog_min < shadow_core.wdog_max) && (shadow_core.ack_window != '0) &&
          (shadow_core.peer_wdog >= 32'd1) &&
          (shadow_core.peer_wdog < (32'd1 << PeerWdogWidth)) &&
          (shadow_core.peer_ctrl[15:8] != '0) && pair_fields_ok && pair_timing_ok;
    end
  end

  // The word views are padded with zeros to a power of two so that no index reads past
  // the end.
  assign shadow_words = CoreTableBits'(shadow_q);
  assign active_words = CoreTableBits'(active_q);

  // core check
  assign core_crc_next = crc32c_word(core_crc_q, shadow_words[core_index_q]);
  assign core_done = state_q[BankCore] == CS_CHECK && 32'(core_index_q) == CoreBankWords - 1;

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

  assign check_done = {check_done_i, core_done};
  assign check_crc  = {check_crc_i, ~core_crc_next};

  // commit state per bank
  // While paired, a matched bank is swapped only when the pairing control allows it, and
  // may be rejected there instead. The active bank decides, so the commit that enables
  // pairing is swapped as without it.
  logic paired;
  logic [NumBanks-1:0] matched;
  logic [NumBanks-1:0] swap;
  logic [NumBanks-1:0] reject;
  logic [NumBanks-1:0] pair_reject;

  assign paired = active_pair[PairCtrl][0];

  always_comb begin
    swap        = '0;
    reject      = '0;
    pair_reject = '0;
    for (int k = 0; k < NumBanks; k++) begin
      matched[k] = state_q[k] == CS_WAIT;
      swap[k] = matched[k] && cfg_boundary_i && (!paired || swap_allow_i[k]);
      pair_reject[k] = matched[k] && cfg_boundary_i && paired && !swap_allow_i[k] &&
          swap_reject_i[k];
      reject[k] = check_done[k] && ((check_crc[k] != crc_expected_q[k]) ||
          (k == BankCore && !rules_ok_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= {NumBanks{CS_IDLE}};
      result_q          <= {NumBanks{CR_NONE}};
      crc_calc_q        <= '0;
      crc_ref_q         <= {JobsResetCrc, AnalogResetCrc, CoreResetCrc};
      active_q          <= BankReset;
      analog_active_q   <= 1'b0;
      jobs_active_q     <= 1'b0;
      jobs_commit_q     <= 1'b0;
      commit_done_o     <= 1'b0;
      commit_rejected_o <= 1'b0;
    end else begin
      commit_done_o     <= swap != '0;
      commit_rejected_o <= (reject | pair_reject) != '0;
      jobs_commit_q     <= swap[BankJobs];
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
          state_q[k]   <= CS_IDLE;
          result_q[k]  <= CR_COMMITTED;
          crc_ref_q[k] <= crc_calc_q[k];
        end else if (pair_reject[k]) begin
          state_q[k]  <= CS_IDLE;
          result_q[k] <= CR_CRC;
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

  assign lock_o         = locked;
  assign commit_start_o = commit_start;
  assign core_cfg_o     = active_core;
  assign core_words_o   = active_q;
  assign crc_pending_o  = crc_calc_q;
  assign matched_o      = matched;

  always_comb begin
    pair_cfg_o               = '0;
    pair_cfg_o.enable        = active_pair[PairCtrl][0];
    pair_cfg_o.startup_count = active_pair[PairCtrl][15:8];
    pair_cfg_o.ready_count   = active_pair[PairCtrl][23:16];
    pair_cfg_o.commit_wait   = active_pair[PairCtrl][31:24];
    pair_cfg_o.wdog          = active_pair[PairWdog][PairWdogWidth-1:0];
    pair_cfg_o.id            = active_pair[PairId];
    pair_cfg_o.latency       = active_pair[PairLatency][PairTickWidth-1:0];
    pair_cfg_o.slew          = active_pair[PairSlew][PairTickWidth-1:0];
    pair_cfg_o.lock          = active_pair[PairLock][PairTickWidth-1:0];
    pair_cfg_o.decide_limit  = active_pair[PairDecideLimit][PairLimitWidth-1:0];
  end
  assign analog_active_o = analog_active_q;
  assign jobs_active_o   = jobs_active_q;
  assign crc_ref_o       = crc_ref_q;
  assign jobs_commit_o   = jobs_commit_q;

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
    if (in_block(rd_addr_i, AddrCoreShadow, CoreBankWords)) begin
      rd_data_o = shadow_words[CoreIndexWidth'(rd_addr_i-AddrCoreShadow)];
    end
    if (in_block(rd_addr_i, AddrCoreActive, CoreBankWords)) begin
      rd_data_o = active_words[CoreIndexWidth'(rd_addr_i-AddrCoreActive)];
    end
  end

  `ERY_ASSERT(SwapOnlyAtBoundary_A, swap != '0 |-> cfg_boundary_i, clk_i, rst_ni)
  `ERY_ASSERT(PairRejectOnlyMatched_A,
              pair_reject != '0 |-> paired && (pair_reject & ~matched) == '0, clk_i, rst_ni)
  `ERY_ASSERT(SwapGatedWhilePaired_A, paired && swap != '0 |-> (swap & ~swap_allow_i) == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(CheckOnlyWhenLocked_A, check_done != '0 |-> (check_done & ~locked) == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(RefMatchesExpected_A,
              swap[BankJobs] |=> crc_ref_o[BankJobs] == crc_expected_q[BankJobs], clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(StateKnown_A, {state_q, lock_o, jobs_commit_o}, clk_i, rst_ni)

endmodule
