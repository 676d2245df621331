`include "ery_assert.svh"

module ery_proof_track
  import ery_pkg::*;
  import ery_ecc_pkg::*;
#(
    localparam int unsigned EntryAddrWidth = $clog2(ProofEntries),
    localparam int unsigned EntryRawWidth  = ECC72_WIDTH
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic        [              31:0] cycle_i,
    input  logic                             jobs_commit_i,
    input  job_report_t                      job_report_i,
    input  job_plan_t                        job_plan_i,
    input  logic                             plan_done_i,
    input  win_req_t                         win_req_i,
    output win_rsp_t                         win_rsp_o,
    output logic                             irq_overdue_o,
    output logic                             ecc_corr_o,
    output logic                             ecc_uncorr_o,
    output logic                             init_done_o,
    input  logic                             mt_req_i,
    output logic                             mt_gnt_o,
    input  logic                             mt_access_i,
    input  logic                             mt_we_i,
    input  logic        [EntryAddrWidth-1:0] mt_addr_i,
    input  logic        [ EntryRawWidth-1:0] mt_wdata_i,
    output logic        [ EntryRawWidth-1:0] mt_rdata_o
);

  // queues
  localparam int unsigned ReportDepth = 8;
  localparam int unsigned PlanDepth = 16;
  localparam int unsigned ReportPtrWidth = $clog2(ReportDepth);
  localparam int unsigned PlanPtrWidth = $clog2(PlanDepth);

  // record
  localparam int unsigned CrcWords = ProofRecordWords - 1;
  localparam int unsigned CrcIndexWidth = $clog2(CrcWords + 1);
  localparam int unsigned OverdueWords = NumJobs / 32;
  localparam int unsigned OverdueSelWidth = $clog2(OverdueWords);
  localparam logic [31:0] ProofIntervalReset = 32'd3_600_000;

  // window registers
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegStatus = 1;
  localparam int unsigned RegInterval = 2;
  localparam int unsigned RegCover = 3;
  localparam int unsigned RegSel = 4;
  localparam int unsigned RegEntryLo = 5;
  localparam int unsigned RegEntryHi = 6;
  localparam int unsigned RegEcc = 7;
  localparam int unsigned RegOverdue = 8;
  localparam int unsigned RegRecord = 16;

  typedef struct packed {
    logic [15:0] fails;
    logic [15:0] passes;
    logic [31:0] pass_cycle;
  } entry_t;

  typedef struct packed {
    logic [JobIndexWidth-1:0] job;
    logic [ChanIdWidth-1:0]   chan;
    logic                     fail;
    logic [31:0]              cycle;
  } report_item_t;

  typedef struct packed {
    logic                     done;
    logic [JobIndexWidth-1:0] job;
    logic                     planned;
    logic [3:0]               weight;
    logic [15:0]              interval;
    logic [ChanIdWidth-1:0]   home;
  } plan_item_t;

  typedef struct packed {
    logic [31:0]        cycle;
    logic [15:0]        covered;
    logic [15:0]        planned;
    logic [7:0]         overdue_count;
    logic [NumJobs-1:0] overdue;
    logic [31:0]        pass_sum;
    logic [31:0]        fail_sum;
  } summary_t;

  typedef enum logic [1:0] {
    SW_IDLE,
    SW_SUM,
    SW_CRC
  } sweep_state_e;

  function automatic logic [31:0] summary_word(summary_t summary, int unsigned word);
    case (word)
      0: return summary.cycle;
      1: return 32'(summary.covered);
      2: return 32'(summary.planned);
      3: return 32'(summary.overdue_count);
      4: return summary.overdue[31:0];
      5: return summary.overdue[63:32];
      6: return summary.overdue[95:64];
      7: return summary.overdue[127:96];
      8: return summary.pass_sum;
      9: return summary.fail_sum;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] add_sat32(logic [31:0] value, logic [15:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  function automatic logic [31:0] merge_strb(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  logic          init_done;
  logic          gnt;
  logic          gnt_next;
  logic          port_own;
  logic          port_fresh;
  logic   [63:0] ram_rdata;
  logic          ram_corr;
  logic          ram_uncorr;
  entry_t        read_entry;

  logic          w_issue;
  logic          h_issue;
  logic          f_issue;
  logic          r_issue;
  logic          s_issue;

  assign read_entry = ram_rdata;
  assign port_own   = init_done && !gnt;
  assign port_fresh = port_own && !mt_req_i;

  // result queue

  report_item_t                      report_q       [ReportDepth];
  logic         [  ReportPtrWidth:0] report_count_q;
  logic         [ReportPtrWidth-1:0] report_wr_q;
  logic         [ReportPtrWidth-1:0] report_rd_q;
  logic                              report_push;
  report_item_t                      report_head;
  report_item_t                      report_item;

  // a not-run result changes nothing and is not queued
  assign report_push = job_report_i.valid && job_report_i.result != JR_NOT_RUN;
  assign report_head = report_q[report_rd_q];

  assign report_item.job = job_report_i.job;
  assign report_item.chan = job_report_i.chan;
  assign report_item.fail = job_report_i.result != JR_PASS;
  assign report_item.cycle = cycle_i;

  always_ff @(posedge clk_i) begin
    if (report_push) begin
      report_q[report_wr_q] <= report_item;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_count_q <= '0;
      report_wr_q    <= '0;
      report_rd_q    <= '0;
    end else begin
      report_count_q <= report_count_q + (ReportPtrWidth + 1)'(report_push) -
          (ReportPtrWidth + 1)'(r_issue);
      report_wr_q <= report_wr_q + ReportPtrWidth'(report_push);
      report_rd_q <= report_rd_q + ReportPtrWidth'(r_issue);
    end
  end

  // plan queue

  plan_item_t                    plan_q       [PlanDepth];
  logic       [  PlanPtrWidth:0] plan_count_q;
  logic       [PlanPtrWidth-1:0] plan_wr_q;
  logic       [PlanPtrWidth-1:0] plan_rd_q;
  logic                          plan_push;
  logic                          plan_pop;
  plan_item_t                    plan_head;
  plan_item_t                    plan_item;

  assign plan_push = job_plan_i.valid || plan_done_i;
  assign plan_head = plan_q[plan_rd_q];

  assign plan_item.done = !job_plan_i.valid;
  assign plan_item.job = job_plan_i.job;
  assign plan_item.planned = job_plan_i.planned;
  assign plan_item.weight = job_plan_i.weight;
  assign plan_item.interval = job_plan_i.interval;
  assign plan_item.home = job_plan_i.home;

  always_ff @(posedge clk_i) begin
    if (plan_push) begin
      plan_q[plan_wr_q] <= plan_item;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_count_q <= '0;
      plan_wr_q    <= '0;
      plan_rd_q    <= '0;
    end else begin
      plan_count_q <= plan_count_q + (PlanPtrWidth + 1)'(plan_push) - (PlanPtrWidth + 1)'(plan_pop);
      plan_wr_q <= plan_wr_q + PlanPtrWidth'(plan_push);
      plan_rd_q <= plan_rd_q + PlanPtrWidth'(plan_pop);
    end
  end

  // RAM port, one access per clock

  sweep_state_e                      state_q;
  logic                              rmw_valid_q;
  report_item_t                      rmw_item_q;
  logic                              entry_stale_q;
  logic                              fetch_inflight_q;
  logic         [EntryAddrWidth-1:0] fetch_addr_q;
  logic         [EntryAddrWidth-1:0] sel_q;
  logic         [EntryAddrWidth-1:0] sum_addr_q;
  logic                              sum_issued_q;
  logic                              home_valid_q;
  logic                              fetch_needed;
  logic                              plan_ready;
  entry_t                            updated;
  logic         [EntryAddrWidth-1:0] ram_addr;

  // The done item of a sweep waits for the last home entry and for the sum pass of the sweep
  // before, because the home pass of a sweep may run while the previous sweep is summed.
  assign plan_ready = plan_count_q != '0 &&
      (!plan_head.done || (state_q == SW_IDLE && !home_valid_q));
  assign fetch_needed = entry_stale_q && !fetch_inflight_q;

  // The write of a read-modify-write always follows its read, and the plan stream goes next
  // because it has no backpressure.
  assign w_issue = rmw_valid_q && !ram_uncorr;
  assign plan_pop = plan_ready && (plan_head.done || (port_fresh && !rmw_valid_q));
  assign h_issue = plan_pop && !plan_head.done;
  assign f_issue = port_own && !rmw_valid_q && !h_issue && fetch_needed;
  assign r_issue = port_fresh && !rmw_valid_q && !h_issue && !f_issue && report_count_q != '0;
  assign s_issue      = port_fresh && !rmw_valid_q && !h_issue && !f_issue && !r_issue &&
      state_q == SW_SUM && !sum_issued_q;

  always_comb begin
    updated = read_entry;
    if (rmw_item_q.fail) begin
      if (updated.fails != '1) begin
        updated.fails = updated.fails + 1'b1;
      end
    end else begin
      updated.pass_cycle = rmw_item_q.cycle;
      if (updated.passes != '1) begin
        updated.passes = updated.passes + 1'b1;
      end
    end
  end

  always_comb begin
    ram_addr = sum_addr_q;
    if (w_issue) begin
      ram_addr = {rmw_item_q.job, rmw_item_q.chan};
    end else if (h_issue) begin
      ram_addr = {plan_head.job, plan_head.home};
    end else if (f_issue) begin
      ram_addr = sel_q;
    end else if (r_issue) begin
      ram_addr = {report_head.job, report_head.chan};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_valid_q <= 1'b0;
      rmw_item_q  <= '0;
    end else begin
      rmw_valid_q <= r_issue;
      if (r_issue) begin
        rmw_item_q <= report_head;
      end
    end
  end

  // The entry fetch may still go while the march request waits, so a selected entry is ready
  // before the step holds the RAM.
  ery_ram_yield #(
      .Depth    (ProofEntries),
      .DataWidth(64),
      .Ecc      (1'b1)
  ) u_entries (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (init_done),
      .re_i         (h_issue || f_issue || r_issue || s_issue),
      .raddr_i      (ram_addr),
      .rdata_o      (ram_rdata),
      .ecc_corr_o   (ram_corr),
      .ecc_uncorr_o (ram_uncorr),
      .we_i         (w_issue),
      .waddr_i      (ram_addr),
      .wdata_i      (updated),
      .yield_i      (!f_issue && !fetch_needed),
      .mt_req_i     (mt_req_i),
      .mt_gnt_o     (gnt),
      .mt_gnt_next_o(gnt_next),
      .mt_access_i  (mt_access_i),
      .mt_we_i      (mt_we_i),
      .mt_addr_i    (mt_addr_i),
      .mt_wdata_i   (mt_wdata_i),
      .mt_rdata_o   (mt_rdata_o)
  );

  assign mt_gnt_o    = gnt;
  assign init_done_o = init_done;

  // sweep

  logic     [             31:0] commit_cycle_q;
  logic     [             31:0] interval_q;
  summary_t                     home_work_q;
  summary_t                     home_result;
  summary_t                     work_q;
  summary_t                     latest_q;
  summary_t                     record_q;
  logic     [             31:0] latest_crc_q;
  logic     [             31:0] record_crc_q;
  logic                         sweep_done_q;
  logic                         record_valid_q;
  logic                         home_open_q;
  logic     [JobIndexWidth-1:0] home_job_q;
  logic                         home_planned_q;
  logic     [              3:0] home_weight_q;
  logic     [             15:0] home_interval_q;
  logic                         sum_valid_q;
  logic                         sum_last_q;
  logic     [CrcIndexWidth-1:0] crc_index_q;
  logic     [             31:0] crc_value;
  logic                         publish;
  logic                         form;
  logic                         irq_overdue_q;

  // home entry test
  logic                         passed;
  logic     [             31:0] pass_age;
  logic     [             31:0] commit_age;
  logic     [             31:0] age;
  logic                         covered;
  logic                         overdue;

  assign passed     = read_entry.passes != '0;
  assign pass_age   = home_work_q.cycle - read_entry.pass_cycle;
  assign commit_age = home_work_q.cycle - commit_cycle_q;
  assign age        = (passed && pass_age < commit_age) ? pass_age : commit_age;
  assign covered    = home_planned_q && passed && pass_age <= interval_q;
  assign overdue    = home_planned_q && age > {15'd0, home_interval_q, 1'b0};
  assign publish    = state_q == SW_CRC && 32'(crc_index_q) == CrcWords;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_cycle_q <= '0;
    end else if (jobs_commit_i) begin
      commit_cycle_q <= cycle_i;
    end
  end

  // home pass result handed to the sum pass
  always_comb begin
    home_result = home_work_q;
    if (!home_open_q) begin
      home_result       = '0;
      home_result.cycle = cycle_i;
    end
    home_result.pass_sum = '0;
    home_result.fail_sum = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SW_IDLE;
      home_work_q     <= '0;
      work_q          <= '0;
      home_open_q     <= 1'b0;
      home_valid_q    <= 1'b0;
      home_job_q      <= '0;
      home_planned_q  <= 1'b0;
      home_weight_q   <= '0;
      home_interval_q <= '0;
      sum_valid_q     <= 1'b0;
      sum_last_q      <= 1'b0;
      sum_addr_q      <= '0;
      sum_issued_q    <= 1'b0;
      crc_index_q     <= '0;
    end else begin
      home_valid_q <= h_issue;
      if (h_issue) begin
        home_job_q      <= plan_head.job;
        home_planned_q  <= plan_head.planned;
        home_weight_q   <= plan_head.weight;
        home_interval_q <= plan_head.interval;
      end
      sum_valid_q <= s_issue;
      sum_last_q  <= s_issue && sum_addr_q == '1;

      // start of a home pass
      if (plan_pop && !home_open_q) begin
        home_work_q       <= '0;
        home_work_q.cycle <= cycle_i;
      end
      if (plan_pop) begin
        home_open_q <= !plan_head.done;
      end

      // end of a home pass, start of the sum pass
      if (plan_pop && plan_head.done) begin
        work_q       <= home_result;
        state_q      <= SW_SUM;
        sum_addr_q   <= '0;
        sum_issued_q <= 1'b0;
      end

      // home entries
      if (home_valid_q) begin
        if (home_planned_q) begin
          home_work_q.planned <= home_work_q.planned + 16'(home_weight_q);
        end
        if (covered) begin
          home_work_q.covered <= home_work_q.covered + 16'(home_weight_q);
        end
        if (overdue) begin
          // Icarus cannot index a struct member on the left, so the whole field is written,
          // cleared as the pass start above clears it.
          home_work_q.overdue <= ((plan_pop && !home_open_q) ? '0 : home_work_q.overdue) |
              (NumJobs'(1) << home_job_q);
          home_work_q.overdue_count <= home_work_q.overdue_count + 1'b1;
        end
      end

      // count sums over every entry
      if (s_issue) begin
        sum_addr_q <= sum_addr_q + 1'b1;
        if (sum_addr_q == '1) begin
          sum_issued_q <= 1'b1;
        end
      end
      if (sum_valid_q) begin
        work_q.pass_sum <= add_sat32(work_q.pass_sum, read_entry.passes);
        work_q.fail_sum <= add_sat32(work_q.fail_sum, read_entry.fails);
        if (sum_last_q) begin
          state_q     <= SW_CRC;
          crc_index_q <= '0;
        end
      end

      if (state_q == SW_CRC) begin
        crc_index_q <= crc_index_q + 1'b1;
        if (publish) begin
          state_q <= SW_IDLE;
        end
      end
    end
  end

  ery_crc32c u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(state_q == SW_CRC && crc_index_q == '0),
      .valid_i(state_q == SW_CRC && 32'(crc_index_q) < CrcWords),
      .data_i (summary_word(work_q, 32'(crc_index_q))),
      .crc_o  (crc_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q      <= '0;
      latest_crc_q  <= '0;
      sweep_done_q  <= 1'b0;
      irq_overdue_q <= 1'b0;
    end else begin
      irq_overdue_q <= publish && |(work_q.overdue & ~latest_q.overdue);
      if (publish) begin
        latest_q     <= work_q;
        latest_crc_q <= crc_value;
        sweep_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q       <= '0;
      record_crc_q   <= '0;
      record_valid_q <= 1'b0;
    end else if (form) begin
      record_q       <= latest_q;
      record_crc_q   <= latest_crc_q;
      record_valid_q <= sweep_done_q;
    end
  end

  // selected entry, kept current through every write to it

  entry_t entry_q;
  logic   sel_write;
  logic   interval_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q            <= '0;
      entry_q          <= '0;
      entry_stale_q    <= 1'b0;
      fetch_inflight_q <= 1'b0;
      fetch_addr_q     <= '0;
    end else begin
      fetch_inflight_q <= f_issue;
      if (f_issue) begin
        fetch_addr_q <= sel_q;
      end
      if (sel_write) begin
        sel_q         <= EntryAddrWidth'(merge_strb(32'(sel_q), win_req_i.wdata, win_req_i.strb));
        entry_stale_q <= 1'b1;
      end else if (w_issue && ram_addr == sel_q) begin
        entry_q       <= updated;
        entry_stale_q <= 1'b0;
      end else if (fetch_inflight_q && fetch_addr_q == sel_q) begin
        entry_q       <= read_entry;
        entry_stale_q <= 1'b0;
      end
    end
  end

  // error pulses and counts
  logic        ecc_corr_q;
  logic        ecc_uncorr_q;
  logic [15:0] ecc_corr_count_q;
  logic [15:0] ecc_uncorr_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q         <= 1'b0;
      ecc_uncorr_q       <= 1'b0;
      ecc_corr_count_q   <= '0;
      ecc_uncorr_count_q <= '0;
    end else begin
      ecc_corr_q   <= ram_corr;
      ecc_uncorr_q <= ram_uncorr;
      if (ram_corr && ecc_corr_count_q != '1) begin
        ecc_corr_count_q <= ecc_corr_count_q + 1'b1;
      end
      if (ram_uncorr && ecc_uncorr_count_q != '1) begin
        ecc_uncorr_count_q <= ecc_uncorr_count_q + 1'b1;
      end
    end
  end

  // window

  logic [ 5:0] index;
  logic        mapped;
  logic        writable;
  logic        access_err;
  logic        entry_wait;
  logic        access;
  logic [31:0] reg_rdata;

  assign index = win_req_i.index;

  always_comb begin
    mapped = 32'(index) <= RegEcc ||
        (32'(index) >= RegOverdue && 32'(index) < RegOverdue + OverdueWords) ||
        (32'(index) >= RegRecord && 32'(index) < RegRecord + ProofRecordWords);
    writable = 32'(index) == RegCtrl || 32'(index) == RegInterval || 32'(index) == RegSel;
    access_err = !mapped || (win_req_i.write && !writable) ||
        (win_req_i.write && 32'(index) == RegInterval && !win_req_i.safety_ok);
  end

  assign entry_wait = !win_req_i.write && entry_stale_q &&
      (32'(index) == RegEntryLo || 32'(index) == RegEntryHi);
  assign access = win_req_i.valid && !entry_wait && !access_err;
  assign form = access && win_req_i.write && 32'(index) == RegCtrl && win_req_i.wdata[0];
  assign sel_write = access && win_req_i.write && 32'(index) == RegSel;
  assign interval_write = access && win_req_i.write && 32'(index) == RegInterval;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= ProofIntervalReset;
    end else if (interval_write) begin
      interval_q <= merge_strb(interval_q, win_req_i.wdata, win_req_i.strb);
    end
  end

  logic [OverdueWords-1:0][31:0] latest_overdue;

  assign latest_overdue = latest_q.overdue;

  always_comb begin
    reg_rdata = '0;
    if (32'(index) >= RegRecord && 32'(index) < RegRecord + CrcWords) begin
      reg_rdata = summary_word(record_q, 32'(index) - RegRecord);
    end else if (32'(index) == RegRecord + CrcWords) begin
      reg_rdata = record_crc_q;
    end else if (32'(index) >= RegOverdue && 32'(index) < RegOverdue + OverdueWords) begin
      reg_rdata = latest_overdue[OverdueSelWidth'(index-6'(RegOverdue))];
    end else begin
      case (32'(index))
        RegStatus: reg_rdata = {29'd0, sweep_done_q, latest_q.overdue_count != '0, record_valid_q};
        RegInterval: reg_rdata = interval_q;
        RegCover: reg_rdata = {latest_q.planned, latest_q.covered};
        RegSel: reg_rdata = 32'(sel_q);
        RegEntryLo: reg_rdata = entry_q[31:0];
        RegEntryHi: reg_rdata = entry_q[63:32];
        RegEcc: reg_rdata = {ecc_uncorr_count_q, ecc_corr_count_q};
        default: reg_rdata = '0;
      endcase
    end
  end

  assign win_rsp_o.ready = win_req_i.valid && !entry_wait;
  assign win_rsp_o.rdata = (access_err || win_req_i.write) ? '0 : reg_rdata;
  assign win_rsp_o.err = access_err;

  assign ecc_corr_o = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;
  assign irq_overdue_o = irq_overdue_q;

  // checks

  `ERY_ASSERT_KNOWN(InputsKnown_A, {job_report_i.valid, job_plan_i.valid, plan_done_i,
                                    jobs_commit_i, win_req_i.valid, mt_req_i}, clk_i, rst_ni)
  `ERY_ASSERT(ReportQueueNoOverflow_A,
              report_push |-> report_count_q < (ReportPtrWidth + 1)'(ReportDepth) || r_issue,
              clk_i, rst_ni)
  `ERY_ASSERT(PlanQueueNoOverflow_A,
              plan_push |-> plan_count_q < (PlanPtrWidth + 1)'(PlanDepth) || plan_pop, clk_i,
              rst_ni)
  `ERY_ASSERT(PlanAndDoneApart_A, !(job_plan_i.valid && plan_done_i), clk_i, rst_ni)
  `ERY_ASSERT(HandoverToIdleSum_A, plan_pop && plan_head.done |-> state_q == SW_IDLE &&
                                   !home_valid_q, clk_i, rst_ni)
  `ERY_ASSERT(HomeReadInPass_A, home_valid_q |-> home_open_q, clk_i, rst_ni)
  `ERY_ASSERT(OneAccessPerClock_A, $onehot0({w_issue, h_issue, f_issue, r_issue, s_issue}), clk_i,
              rst_ni)
  `ERY_ASSERT(WriteFollowsRead_A, rmw_valid_q |-> $past(r_issue), clk_i, rst_ni)
  `ERY_ASSERT(NoWriteAtGrant_A, gnt_next |-> !r_issue, clk_i, rst_ni)
  `ERY_ASSERT(WindowHeld_A, win_req_i.valid && !win_rsp_o.ready |=> win_req_i.valid && $stable
                            (win_req_i), clk_i, rst_ni)
  `ERY_COVER(ReportQueueFull_C, report_count_q == (ReportPtrWidth + 1)'(ReportDepth), clk_i, rst_ni)
  `ERY_COVER(EntryWait_C, win_req_i.valid && entry_wait, clk_i, rst_ni)

endmodule
