`include "ery_assert.svh"

module ery_regfile_cfg
  import ery_pkg::*;
  import ery_ecc_pkg::*;
#(
    localparam int unsigned NumBanks = 3,
    localparam int unsigned CfgAddrWidth = 8,
    localparam int unsigned TabWordWidth = 9,
    localparam int unsigned TabIndexWidth = 7,
    localparam int unsigned CfgWordWidth = 9,
    localparam int unsigned AtabTestAddrWidth = TabIndexWidth + 2,
    localparam int unsigned JtabTestAddrWidth = TabIndexWidth + 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  wr_valid_i,
    input  logic          [     CfgAddrWidth-1:0] wr_addr_i,
    input  logic          [        WordWidth-1:0] wr_data_i,
    input  logic          [                  3:0] wr_strb_i,
    input  logic          [     CfgAddrWidth-1:0] rd_addr_i,
    output logic          [        WordWidth-1:0] rd_data_o,
    output logic          [         NumBanks-1:0] lock_o,
    output logic                                  commit_done_o,
    output logic                                  commit_rejected_o,
    input  logic                                  tab_start_i,
    input  logic                                  tab_we_i,
    input  logic                                  tab_jobs_i,
    input  logic          [     TabWordWidth-1:0] tab_word_i,
    input  logic          [        WordWidth-1:0] tab_wdata_i,
    input  logic          [                  3:0] tab_strb_i,
    output logic                                  tab_idle_o,
    output logic                                  tab_done_o,
    output logic          [        WordWidth-1:0] tab_rdata_o,
    input  logic                                  cfg_boundary_i,
    input  logic                                  idle_i,
    output core_cfg_t                             core_cfg_o,
    output pair_cfg_t                             pair_cfg_o,
    output logic          [NumBanks-1:0][WordWidth-1:0] crc_pending_o,
    output logic          [         NumBanks-1:0] matched_o,
    input  logic          [         NumBanks-1:0] swap_allow_i,
    input  logic          [         NumBanks-1:0] swap_reject_i,
    input  logic                                  atab_re_i,
    input  logic          [    TabIndexWidth-1:0] atab_addr_i,
    output analog_entry_t [                  1:0] atab_rdata_o,
    output logic                                  atab_uncorr_o,
    input  logic                                  jtab_re_i,
    input  logic          [    JobIndexWidth-1:0] jtab_addr_i,
    output logic                                  jtab_rvalid_o,
    output job_entry_t                            jtab_rdata_o,
    output logic                                  jtab_uncorr_o,
    input  logic                                  cfg_re_i,
    input  logic          [                  1:0] cfg_bank_i,
    input  logic          [     CfgWordWidth-1:0] cfg_addr_i,
    output logic                                  cfg_rvalid_o,
    output logic          [        WordWidth-1:0] cfg_rdata_o,
    output logic                                  cfg_uncorr_o,
    output logic          [NumBanks-1:0][WordWidth-1:0] cfg_crc_ref_o,
    output logic                                  jobs_commit_o,
    input  logic                                  atab_mt_req_i,
    output logic                                  atab_mt_gnt_o,
    input  logic                                  atab_mt_access_i,
    input  logic                                  atab_mt_we_i,
    input  logic          [AtabTestAddrWidth-1:0] atab_mt_addr_i,
    input  logic          [      ECC72_WIDTH-1:0] atab_mt_wdata_i,
    output logic          [      ECC72_WIDTH-1:0] atab_mt_rdata_o,
    input  logic                                  jtab_mt_req_i,
    output logic                                  jtab_mt_gnt_o,
    input  logic                                  jtab_mt_access_i,
    input  logic                                  jtab_mt_we_i,
    input  logic          [JtabTestAddrWidth-1:0] jtab_mt_addr_i,
    input  logic          [      ECC72_WIDTH-1:0] jtab_mt_wdata_i,
    output logic          [      ECC72_WIDTH-1:0] jtab_mt_rdata_o
);

  localparam int unsigned EntryWidth = 64;
  localparam int unsigned TabDepth = 1 << TabIndexWidth;
  localparam int unsigned AnalogEntries = 2 * TabDepth;
  localparam int unsigned CoreIndexWidth = $clog2(CoreBankWords);
  localparam int unsigned CoreTableWords = 1 << CoreIndexWidth;

  // bank numbers
  localparam int unsigned BankCore = 0;
  localparam int unsigned BankAnalog = 1;
  localparam int unsigned BankJobs = 2;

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

  // commit control and core bank
  logic [NumBanks-1:0] locked;
  logic [NumBanks-1:0] commit_start;
  logic [NumBanks-1:1] check_done;
  logic [NumBanks-1:1][WordWidth-1:0] check_crc;
  logic analog_active_q;
  logic jobs_active_q;
  logic [CoreBankWords-1:0][WordWidth-1:0] core_active;

  ery_regfile_commit u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid_i),
      .wr_addr_i        (wr_addr_i),
      .wr_data_i        (wr_data_i),
      .wr_strb_i        (wr_strb_i),
      .rd_addr_i        (rd_addr_i),
      .rd_data_o        (rd_data_o),
      .lock_o           (locked),
      .commit_start_o   (commit_start),
      .check_done_i     (check_done),
      .check_crc_i      (check_crc),
      .analog_active_o  (analog_active_q),
      .jobs_active_o    (jobs_active_q),
      .commit_done_o    (commit_done_o),
      .commit_rejected_o(commit_rejected_o),
      .cfg_boundary_i   (cfg_boundary_i),
      .core_cfg_o       (core_cfg_o),
      .core_words_o     (core_active),
      .pair_cfg_o       (pair_cfg_o),
      .crc_ref_o        (cfg_crc_ref_o),
      .crc_pending_o    (crc_pending_o),
      .matched_o        (matched_o),
      .swap_allow_i     (swap_allow_i),
      .swap_reject_i    (swap_reject_i),
      .jobs_commit_o    (jobs_commit_o)
  );

  assign lock_o = locked;

  // table RAMs, analog per bank and point parity, jobs per bank
  // analog RAM r holds the points of parity r[0] of bank r[1]
  logic [3:0] a_req;
  logic [3:0] a_we;
  logic [3:0][TabIndexWidth-1:0] a_addr;
  logic [3:0][EntryWidth-1:0] a_wdata;
  logic [3:0][EntryWidth-1:0] a_rdata;
  logic [3:0] a_uncorr;
  logic [3:0] unused_analog_corr;
  logic a_init;
  logic [1:0] j_req;
  logic [1:0] j_we;
  logic [1:0][TabIndexWidth-1:0] j_addr;
  logic [1:0][EntryWidth-1:0] j_wdata;
  logic [1:0][EntryWidth-1:0] j_rdata;
  logic [1:0] j_uncorr;
  logic [1:0] unused_jobs_corr;
  logic j_init;
  logic a_gnt;
  logic j_gnt;
  logic a_busy;
  logic j_busy;
  logic unused_a_gnt_next;
  logic unused_j_gnt_next;

  // The top march address bit picks the physical bank, whichever is active, and for the analog
  // table the next bit picks the point parity. The analog table is granted only in idle time
  // because the selector cannot wait.
  ery_ram_yield #(
      .Depth    (TabDepth),
      .DataWidth(EntryWidth),
      .NumRams  (4)
  ) u_analog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (a_init),
      .re_i         (a_req & ~a_we),
      .raddr_i      (a_addr),
      .rdata_o      (a_rdata),
      .ecc_corr_o   (unused_analog_corr),
      .ecc_uncorr_o (a_uncorr),
      .we_i         (a_we),
      .waddr_i      (a_addr),
      .wdata_i      (a_wdata),
      .yield_i      (!a_busy && idle_i),
      .mt_req_i     (atab_mt_req_i),
      .mt_gnt_o     (a_gnt),
      .mt_gnt_next_o(unused_a_gnt_next),
      .mt_access_i  (atab_mt_access_i),
      .mt_we_i      (atab_mt_we_i),
      .mt_addr_i    (atab_mt_addr_i),
      .mt_wdata_i   (atab_mt_wdata_i),
      .mt_rdata_o   (atab_mt_rdata_o)
  );

  ery_ram_yield #(
      .Depth    (TabDepth),
      .DataWidth(EntryWidth),
      .NumRams  (2)
  ) u_jobs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (j_init),
      .re_i         (j_req & ~j_we),
      .raddr_i      (j_addr),
      .rdata_o      (j_rdata),
      .ecc_corr_o   (unused_jobs_corr),
      .ecc_uncorr_o (j_uncorr),
      .we_i         (j_we),
      .waddr_i      (j_addr),
      .wdata_i      (j_wdata),
      .yield_i      (!j_busy),
      .mt_req_i     (jtab_mt_req_i),
      .mt_gnt_o     (j_gnt),
      .mt_gnt_next_o(unused_j_gnt_next),
      .mt_access_i  (jtab_mt_access_i),
      .mt_we_i      (jtab_mt_we_i),
      .mt_addr_i    (jtab_mt_addr_i),
      .mt_wdata_i   (jtab_mt_wdata_i),
      .mt_rdata_o   (jtab_mt_rdata_o)
  );

  assign atab_mt_gnt_o = a_gnt;
  assign jtab_mt_gnt_o = j_gnt;

  // The march engine owns a table from the grant until its request falls. Every other user
  // except the selector holds its work while the request is high, so the grant comes once
  // the reads in flight have landed.
  logic a_hold;
  logic j_hold;

  assign a_hold = atab_mt_req_i || a_gnt;
  assign j_hold = jtab_mt_req_i || j_gnt;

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
  assign tab_ready = tab_jobs ? (j_init && !j_hold) : (a_init && !a_hold);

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
  logic a_walk_read_q;
  logic a_walk_busy;
  logic [EntryWidth-1:0] a_walk_rdata;
  logic [EntryWidth-1:0] j_walk_rdata;
  logic j_walk_req;
  logic [TabIndexWidth-1:0] j_walk_index;
  logic j_walk_gnt;
  logic j_walk_read_q;
  logic j_walk_busy;
  logic tab_write;
  logic [1:0] tab_commit_bank;
  logic tab_active_bank;

  assign tab_write = tab_state_q == TAB_FINISH && tab_we_q;
  assign tab_commit_bank = tab_jobs_q ? 2'(BankJobs) : 2'(BankAnalog);
  assign tab_active_bank = tab_jobs_q ? jobs_active_q : analog_active_q;

  // Register accesses win the shadow RAM port and the checker waits for them.
  assign a_walk_gnt = !(tab_issue && !tab_jobs && tab_parity == a_walk_index[0]) &&
      !(tab_write && !tab_jobs_q && tab_word_q[1] == a_walk_index[0]) && a_init && !a_hold;
  assign j_walk_gnt = !(tab_issue && tab_jobs) && !(tab_write && tab_jobs_q) && j_init &&
      !j_hold;

  // shadow read data for the checkers
  always_comb begin
    a_walk_rdata = a_rdata[{!analog_active_q, a_walk_parity_q}];
    j_walk_rdata = j_rdata[!jobs_active_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_walk_parity_q <= 1'b0;
      a_walk_read_q   <= 1'b0;
      j_walk_read_q   <= 1'b0;
    end else begin
      a_walk_read_q <= a_walk_req && a_walk_gnt;
      j_walk_read_q <= j_walk_req && j_walk_gnt;
      if (a_walk_req && a_walk_gnt) begin
        a_walk_parity_q <= a_walk_index[0];
      end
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

  // job table reader of the scheduler
  // Reads wait in order while the march holds the table or the RAM clears after reset. The
  // scheduler keeps at most JobReadsInFlight reads outstanding, so the queue cannot overflow.
  localparam int unsigned JtPtrWidth = $clog2(JobReadsInFlight);

  logic [JobReadsInFlight-1:0][JobIndexWidth-1:0] jt_queue_q;
  logic [JtPtrWidth-1:0] jt_head_q;
  logic [JtPtrWidth-1:0] jt_tail_q;
  logic [JtPtrWidth:0] jt_count_q;
  logic jt_queued;
  logic jt_push;
  logic jt_pop;
  logic jt_want;
  logic [JobIndexWidth-1:0] jt_addr;
  logic jt_issue;
  logic jt_read_q;
  logic jt_bank_q;
  logic jt_rvalid_q;
  job_entry_t jt_rdata_q;
  logic jt_uncorr_q;

  assign jt_queued = jt_count_q != '0;
  assign jt_want   = jtab_re_i || jt_queued;
  assign jt_addr   = jt_queued ? jt_queue_q[jt_head_q] : jtab_addr_i;
  assign jt_issue  = jt_want && !j_hold && j_init;
  assign jt_pop    = jt_issue && jt_queued;
  assign jt_push   = jtab_re_i && !(jt_issue && !jt_queued);

  // configuration reader of the CRC job, one read pending at most
  logic cf_pend_q;
  logic [1:0] cf_bank_q;
  logic [CfgWordWidth-1:0] cf_addr_q;
  logic cf_want;
  logic [1:0] cf_bank;
  logic [CfgWordWidth-1:0] cf_addr;
  logic cf_issue_core;
  logic cf_issue_analog;
  logic cf_issue_jobs;
  logic cf_issue;
  logic cf_read_q;
  logic cf_jobs_q;
  logic [2:0] cf_ram_q;
  logic cf_rvalid_q;
  logic [WordWidth-1:0] cf_rdata_q;
  logic cf_uncorr_q;
  logic [CoreTableWords-1:0][WordWidth-1:0] core_words;
  logic [EntryWidth-1:0] cf_entry;
  logic cf_entry_uncorr;

  assign core_words = (CoreTableWords * WordWidth)'(core_active);

  // Word 2p of the analog bank is word 0 of point p, which sits in RAM parity p[0].
  assign cf_want = cfg_re_i || cf_pend_q;
  assign cf_bank = cf_pend_q ? cf_bank_q : cfg_bank_i;
  assign cf_addr = cf_pend_q ? cf_addr_q : cfg_addr_i;
  assign cf_issue_core = cf_want && cf_bank == 2'(BankCore);
  assign cf_issue_analog = cf_want && cf_bank == 2'(BankAnalog) && !atab_re_i && !a_hold &&
      a_init;
  assign cf_issue_jobs = cf_want && cf_bank == 2'(BankJobs) && !jt_issue && !j_hold &&
      j_init;
  assign cf_issue = cf_issue_core || cf_issue_analog || cf_issue_jobs ||
      (cf_want && cf_bank == 2'd3);

  always_comb begin
    if (cf_jobs_q) begin
      cf_entry        = j_rdata[cf_ram_q[0]];
      cf_entry_uncorr = j_uncorr[cf_ram_q[0]];
    end else begin
      cf_entry        = a_rdata[cf_ram_q[1:0]];
      cf_entry_uncorr = a_uncorr[cf_ram_q[1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jt_queue_q  <= '0;
      jt_head_q   <= '0;
      jt_tail_q   <= '0;
      jt_count_q  <= '0;
      jt_read_q   <= 1'b0;
      jt_bank_q   <= 1'b0;
      jt_rvalid_q <= 1'b0;
      jt_rdata_q  <= '0;
      jt_uncorr_q <= 1'b0;
      cf_pend_q   <= 1'b0;
      cf_bank_q   <= '0;
      cf_addr_q   <= '0;
      cf_read_q   <= 1'b0;
      cf_jobs_q   <= 1'b0;
      cf_ram_q    <= '0;
      cf_rvalid_q <= 1'b0;
      cf_rdata_q  <= '0;
      cf_uncorr_q <= 1'b0;
    end else begin
      // job reads
      if (jt_push) begin
        jt_queue_q[jt_tail_q] <= jtab_addr_i;
      end
      jt_head_q   <= jt_head_q + JtPtrWidth'(jt_pop);
      jt_tail_q   <= jt_tail_q + JtPtrWidth'(jt_push);
      jt_count_q  <= jt_count_q + (JtPtrWidth + 1)'(jt_push) - (JtPtrWidth + 1)'(jt_pop);
      jt_read_q   <= jt_issue;
      jt_rvalid_q <= jt_read_q;
      if (jt_issue) begin
        jt_bank_q <= jobs_active_q;
      end
      if (jt_read_q) begin
        jt_rdata_q  <= job_entry_t'(j_rdata[jt_bank_q]);
        jt_uncorr_q <= j_uncorr[jt_bank_q];
      end

      // configuration reads
      if (cfg_re_i && !cf_issue) begin
        cf_pend_q <= 1'b1;
        cf_bank_q <= cfg_bank_i;
        cf_addr_q <= cfg_addr_i;
      end else if (cf_issue) begin
        cf_pend_q <= 1'b0;
      end
      cf_read_q <= cf_issue_analog || cf_issue_jobs;
      if (cf_issue) begin
        cf_jobs_q <= cf_bank[1];
        cf_ram_q  <= cf_bank[1] ? {cf_addr[0], 1'b0, jobs_active_q} :
            {cf_addr[0], analog_active_q, cf_addr[1]};
      end
      cf_rvalid_q <= cf_read_q || (cf_issue && !cf_issue_analog && !cf_issue_jobs);
      if (cf_issue && !cf_issue_analog && !cf_issue_jobs) begin
        cf_rdata_q  <= (cf_issue_core && 32'(cf_addr) < CoreBankWords) ?
            core_words[CoreIndexWidth'(cf_addr)] : '0;
        cf_uncorr_q <= 1'b0;
      end else if (cf_read_q) begin
        cf_rdata_q  <= cf_ram_q[2] ? cf_entry[EntryWidth-1:WordWidth] : cf_entry[WordWidth-1:0];
        cf_uncorr_q <= cf_entry_uncorr;
      end
    end
  end

  assign jtab_rvalid_o = jt_rvalid_q;
  assign jtab_rdata_o  = jt_rdata_q;
  assign jtab_uncorr_o = jt_rvalid_q && jt_uncorr_q;
  assign cfg_rvalid_o  = cf_rvalid_q;
  assign cfg_rdata_o   = cf_rdata_q;
  assign cfg_uncorr_o  = cf_rvalid_q && cf_uncorr_q;

  // march yield
  assign a_busy = atab_re_i || a_walk_read_q || (a_walk_req && a_walk_gnt) ||
      (cf_read_q && !cf_jobs_q) || cf_issue_analog || (tab_issue && !tab_jobs) ||
      ((tab_state_q == TAB_CAPTURE || tab_state_q == TAB_FINISH) && !tab_jobs_q);
  assign j_busy = jt_issue || jt_read_q || j_walk_read_q || (j_walk_req && j_walk_gnt) ||
      (cf_read_q && cf_jobs_q) || cf_issue_jobs || (tab_issue && tab_jobs) ||
      ((tab_state_q == TAB_CAPTURE || tab_state_q == TAB_FINISH) && tab_jobs_q);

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
    if (cf_issue_analog) begin
      a_req[{analog_active_q, cf_addr[1]}]  = 1'b1;
      a_addr[{analog_active_q, cf_addr[1]}] = cf_addr[CfgWordWidth-1:2];
    end

    // the scheduler and the CRC job read the active job bank
    if (jt_issue) begin
      j_req[jobs_active_q]  = 1'b1;
      j_addr[jobs_active_q] = jt_addr;
    end
    if (cf_issue_jobs) begin
      j_req[jobs_active_q]  = 1'b1;
      j_addr[jobs_active_q] = cf_addr[TabIndexWidth:1];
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
  `ERY_ASSERT(WalkOnlyWhenLocked_A, a_walk_busy |-> locked[BankAnalog], clk_i, rst_ni)
  `ERY_ASSERT(JobsWalkOnlyWhenLocked_A, j_walk_busy |-> locked[BankJobs], clk_i, rst_ni)
  `ERY_ASSERT(ReaderReady_A, atab_re_i |-> a_init, clk_i, rst_ni)
  `ERY_ASSERT(ReaderNotInMarch_A, atab_re_i |-> !a_gnt, clk_i, rst_ni)
  `ERY_ASSERT(JobQueueNoOverflow_A, jt_push |-> 32'(jt_count_q) < JobReadsInFlight || jt_pop,
              clk_i, rst_ni)
  `ERY_ASSERT_INIT(JobQueuePowerOfTwo_A, JobReadsInFlight == 2 ** JtPtrWidth)
  `ERY_ASSERT(CfgReadOnePending_A, cfg_re_i |-> !cf_pend_q && !cf_read_q, clk_i, rst_ni)
  `ERY_ASSERT(MarchGrantHeld_A, atab_mt_gnt_o && atab_mt_req_i |=> atab_mt_gnt_o, clk_i, rst_ni)
  `ERY_ASSERT(JobsMarchGrantHeld_A, jtab_mt_gnt_o && jtab_mt_req_i |=> jtab_mt_gnt_o, clk_i,
              rst_ni)
  `ERY_ASSERT(NoUseInMarch_A, a_gnt |-> !a_busy, clk_i, rst_ni)
  `ERY_ASSERT(JobsNoUseInMarch_A, j_gnt |-> !j_busy, clk_i, rst_ni)
  `ERY_ASSERT(JobReadLatency_A, jtab_re_i && !j_hold && j_init |-> ##2 jtab_rvalid_o, clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(StateKnown_A, {tab_state_q, lock_o, a_gnt, j_gnt}, clk_i, rst_ni)
  `ERY_COVER(MarchWhilePending_C, a_hold && (tab_state_q == TAB_WAIT), clk_i, rst_ni)
  `ERY_COVER(JobReadsQueued_C, jt_count_q > (JtPtrWidth + 1)'(1), clk_i, rst_ni)

endmodule
