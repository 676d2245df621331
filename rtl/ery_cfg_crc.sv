`include "ery_assert.svh"

module ery_cfg_crc
  import ery_pkg::*;
  import ery_crc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // scheduler
    input  logic                          start_i,
    input  job_entry_t                    entry_i,
    input  logic        [           11:0] budget_left_i,
    output logic                          done_o,
    output job_result_e                   result_o,
    output logic        [ChanIdWidth-1:0] chan_o,

    // configuration read port
    output logic              cfg_re_o,
    output logic [ 1:0]       cfg_bank_o,
    output logic [ 8:0]       cfg_addr_o,
    input  logic              cfg_rvalid_i,
    input  logic [31:0]       cfg_rdata_i,
    input  logic              cfg_uncorr_i,
    input  logic [ 2:0][31:0] cfg_crc_ref_i,

    output logic cfg_crc_trip_o
);

  localparam int unsigned NumBanks = 3;
  localparam int unsigned AddrWidth = 9;
  localparam int unsigned BudgetWidth = 12;

  // A word step is one read, answered within four clocks, and the answer clock already
  // belongs to the next step or to the final compare.
  localparam logic [BudgetWidth-1:0] StepClocks = 12'd4;

  localparam logic [AddrWidth-1:0] CoreLast = AddrWidth'(CoreBankWords - 1);
  localparam logic [AddrWidth-1:0] AnalogLast = AddrWidth'(2 * NumAnalog - 1);
  localparam logic [AddrWidth-1:0] JobsLast = AddrWidth'(2 * NumJobs - 1);

  typedef enum logic [1:0] {
    BANK_CORE   = 2'd0,
    BANK_ANALOG = 2'd1,
    BANK_JOBS   = 2'd2
  } bank_e;

  logic busy_q;
  logic busy_d;
  bank_e bank_q;
  bank_e bank_d;
  logic [AddrWidth-1:0] addr_q;
  logic [AddrWidth-1:0] addr_d;
  logic [AddrWidth-1:0] last_addr_q;
  logic [AddrWidth-1:0] last_addr_d;
  logic [31:0] crc_q;
  logic [31:0] crc_d;
  logic uncorr_q;
  logic uncorr_d;
  logic step_fits;
  logic issue;
  logic finish;
  job_result_e finish_result;
  logic finish_trip;
  logic [31:0] crc_word;
  logic [31:0] reference;

  assign step_fits = budget_left_i >= StepClocks;
  assign crc_word  = crc32c_word(crc_q, cfg_rdata_i);

  always_comb begin
    unique case (bank_q)
      BANK_CORE: reference = cfg_crc_ref_i[BANK_CORE];
      BANK_ANALOG: reference = cfg_crc_ref_i[BANK_ANALOG];
      BANK_JOBS: reference = cfg_crc_ref_i[BANK_JOBS];
      default: reference = '0;
    endcase
  end

  always_comb begin
    busy_d        = busy_q;
    bank_d        = bank_q;
    addr_d        = addr_q;
    last_addr_d   = last_addr_q;
    crc_d         = crc_q;
    uncorr_d      = uncorr_q;
    issue         = 1'b0;
    finish        = 1'b0;
    finish_result = JR_FAIL;
    finish_trip   = 1'b0;

    if (!busy_q) begin
      if (start_i) begin
        bank_d   = bank_e'(entry_i.target[1:0]);
        addr_d   = '0;
        crc_d    = CRC32C_INIT;
        uncorr_d = 1'b0;
        unique case (entry_i.target)
          8'd0: last_addr_d = CoreLast;
          8'd1: last_addr_d = AnalogLast;
          default: last_addr_d = JobsLast;
        endcase
        if (entry_i.target >= 8'(NumBanks)) begin
          finish = 1'b1;
        end else if (!step_fits) begin
          finish        = 1'b1;
          finish_result = JR_OVERRUN;
        end else begin
          issue  = 1'b1;
          busy_d = 1'b1;
        end
      end
    end else if (cfg_rvalid_i) begin
      crc_d    = crc_word;
      uncorr_d = uncorr_q || cfg_uncorr_i;
      addr_d   = addr_q + 1'b1;

      // An uncorrectable word counts as a mismatch, because the bank in use no longer holds
      // what was committed.
      if (addr_q == last_addr_q) begin
        finish      = 1'b1;
        busy_d      = 1'b0;
        finish_trip = uncorr_d || (~crc_word != reference);
        if (finish_trip) begin
          finish_result = JR_FAIL;
        end else begin
          finish_result = JR_PASS;
        end
      end else if (!step_fits) begin
        finish        = 1'b1;
        busy_d        = 1'b0;
        finish_result = JR_OVERRUN;
      end else begin
        issue = 1'b1;
      end
    end
  end

  logic read_pending_q;
  logic done_q;
  job_result_e result_q;
  logic trip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      bank_q         <= BANK_CORE;
      addr_q         <= '0;
      last_addr_q    <= '0;
      crc_q          <= CRC32C_INIT;
      uncorr_q       <= 1'b0;
      read_pending_q <= 1'b0;
      done_q         <= 1'b0;
      result_q       <= JR_PASS;
      trip_q         <= 1'b0;
    end else begin
      busy_q         <= busy_d;
      bank_q         <= bank_d;
      addr_q         <= addr_d;
      last_addr_q    <= last_addr_d;
      crc_q          <= crc_d;
      uncorr_q       <= uncorr_d;
      read_pending_q <= issue || (read_pending_q && !cfg_rvalid_i);
      done_q         <= finish;
      result_q       <= finish_result;
      trip_q         <= finish && finish_trip;
    end
  end

  assign cfg_re_o       = issue;
  assign cfg_bank_o     = bank_d;
  assign cfg_addr_o     = addr_d;
  assign done_o         = done_q;
  assign result_o       = result_q;
  assign chan_o         = '0;
  assign cfg_crc_trip_o = trip_q;

  logic unused_entry;
  assign unused_entry = ^{entry_i.weight, entry_i.budget, entry_i.interval, entry_i.param,
                          entry_i.reserved, entry_i.jtype};

  `ERY_ASSERT(StartWhenFree_A, start_i |-> !busy_q, clk_i, rst_ni)
  `ERY_ASSERT(OneReadOutstanding_A, cfg_re_o |-> !read_pending_q || cfg_rvalid_i, clk_i, rst_ni)
  `ERY_ASSERT(ReadAnswered_A, cfg_rvalid_i |-> read_pending_q, clk_i, rst_ni)
  `ERY_ASSERT(ReadsWhileBusy_A, read_pending_q |-> busy_q, clk_i, rst_ni)
  `ERY_ASSERT(StepInBudget_A, cfg_re_o |-> budget_left_i >= StepClocks, clk_i, rst_ni)
  `ERY_ASSERT(TripOnFail_A, cfg_crc_trip_o |-> done_o && result_o == JR_FAIL, clk_i, rst_ni)
  `ERY_ASSERT(AddrInBank_A, busy_q |-> addr_q <= last_addr_q, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(ControlKnown_A, {start_i, cfg_rvalid_i}, clk_i, rst_ni)
  `ERY_ASSERT(DataKnown_A, cfg_rvalid_i |-> !$isunknown({cfg_rdata_i, cfg_uncorr_i}), clk_i, rst_ni)

endmodule
