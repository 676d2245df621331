`include "ery_assert.svh"

module ery_sweep
  import ery_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  pass_e                                           pass_i,
    input  logic                                            bank_i,
    input  logic        [       NumChan-1:0]                read_set_i,
    output logic        [       NumChan-1:0]                rd_en_o,
    output logic                                            rd_bank_o,
    output logic        [ImageAddrWidth-1:0]                rd_addr_o,
    input  logic        [       NumChan-1:0][WordWidth-1:0] rd_data_i,
    input  logic        [       NumChan-1:0]                rd_corr_i,
    input  logic        [       NumChan-1:0]                rd_uncorr_i,
    output logic                                            word_valid_o,
    output sweep_word_t                                     word_o,
    output logic                                            done_o,
    output logic        [              15:0]                ecc_corrected_o,
    output logic        [              15:0]                ecc_uncorrectable_o,
    output logic                                            ecc_trip_o
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned FlagCountWidth = $clog2(NumChan + 1);

  localparam logic [CountWidth-1:0] CountMax = '1;

  typedef logic [ImageAddrWidth-1:0] addr_t;

  typedef struct packed {
    addr_t first;
    addr_t last;
  } range_t;

  typedef struct packed {
    logic               valid;
    pass_e              pass;
    logic [NumChan-1:0] set;
    addr_t              addr;
    logic               last;
  } read_t;

  function automatic range_t pass_range(pass_e pass);
    range_t range;
    case (pass)
      PASS_AGREED: begin
        range.first = addr_t'(InputBase);
        range.last  = addr_t'(HashBase - 1);
      end
      PASS_VOTE: begin
        range.first = addr_t'(DemandBase);
        range.last  = addr_t'(DemandBase + DemandWords - 1);
      end
      default: begin
        range.first = addr_t'(DemandBase);
        range.last  = addr_t'(CyclePayloadWords - 1);
      end
    endcase
    return range;
  endfunction

  function automatic logic [FlagCountWidth-1:0] count_flags(logic [NumChan-1:0] flags);
    logic [FlagCountWidth-1:0] count;
    count = '0;
    for (int c = 0; c < NumChan; c++) begin
      count += FlagCountWidth'(flags[c]);
    end
    return count;
  endfunction

  function automatic logic [CountWidth-1:0] add_saturating(logic [CountWidth-1:0] count,
                                                           logic [FlagCountWidth-1:0] increment);
    logic [CountWidth:0] sum;
    sum = {1'b0, count} + (CountWidth + 1)'(increment);
    return sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
  endfunction

  // address issue
  logic                 active_q;
  pass_e                pass_q;
  logic                 bank_q;
  logic   [NumChan-1:0] set_q;
  addr_t                addr_q;
  addr_t                last_addr_q;
  logic                 accept;
  logic                 issue_last;
  range_t               start_range;

  assign accept      = start_i && !active_q;
  assign issue_last  = active_q && addr_q == last_addr_q;
  assign start_range = pass_range(pass_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      pass_q      <= PASS_COMPARE;
      bank_q      <= 1'b0;
      set_q       <= '0;
      addr_q      <= '0;
      last_addr_q <= '0;
    end else if (accept) begin
      active_q    <= 1'b1;
      pass_q      <= pass_i;
      bank_q      <= bank_i;
      set_q       <= read_set_i;
      addr_q      <= start_range.first;
      last_addr_q <= start_range.last;
    end else if (active_q) begin
      active_q <= !issue_last;
      if (!issue_last) begin
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  assign rd_en_o   = active_q ? set_q : '0;
  assign rd_bank_o = bank_q;
  assign rd_addr_o = addr_q;

  // read in flight
  read_t read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q.valid <= active_q;
      if (active_q) begin
        read_q.pass <= pass_q;
        read_q.set  <= set_q;
        read_q.addr <= addr_q;
        read_q.last <= issue_last;
      end
    end
  end

  // word register
  logic                                     word_valid_q;
  sweep_word_t                              word_d;
  sweep_word_t                              word_q;
  logic        [NumChan-1:0]                corr_q;
  logic                                     trip_q;
  logic                                     done_q;
  logic        [NumChan-1:0][WordWidth-1:0] masked_data;
  logic        [NumChan-1:0]                read_set;

  assign read_set = read_q.set;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      masked_data[c] = read_set[c] ? rd_data_i[c] : '0;
    end
    word_d.pass   = read_q.pass;
    word_d.addr   = read_q.addr;
    word_d.data   = masked_data;
    word_d.uncorr = rd_uncorr_i & read_set;
    word_d.last   = read_q.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_q       <= '0;
      corr_q       <= '0;
      trip_q       <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      word_valid_q <= read_q.valid;
      trip_q       <= read_q.valid && word_d.uncorr != '0;
      done_q       <= word_valid_q && word_q.last;
      if (read_q.valid) begin
        word_q <= word_d;
        corr_q <= rd_corr_i & read_set;
      end
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o       = word_q;
  assign done_o       = done_q;
  assign ecc_trip_o   = trip_q;

  // error counters
  logic [CountWidth-1:0] corrected_q;
  logic [CountWidth-1:0] uncorrectable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q     <= '0;
      uncorrectable_q <= '0;
    end else if (word_valid_q) begin
      corrected_q     <= add_saturating(corrected_q, count_flags(corr_q));
      uncorrectable_q <= add_saturating(uncorrectable_q, count_flags(word_q.uncorr));
    end
  end

  assign ecc_corrected_o     = corrected_q;
  assign ecc_uncorrectable_o = uncorrectable_q;

  `ERY_ASSERT_KNOWN(StartKnown_A, start_i, clk_i, rst_ni)
  `ERY_ASSERT(StartWhenIdle_A, start_i |-> !active_q, clk_i, rst_ni)
  `ERY_ASSERT(StartPassLegal_A, start_i |-> pass_i inside {PASS_COMPARE, PASS_AGREED, PASS_VOTE},
              clk_i, rst_ni)
  `ERY_ASSERT(AddressInRange_A, active_q |-> 32'(addr_q) < CyclePayloadWords, clk_i, rst_ni)
  `ERY_ASSERT(AddressStep_A, active_q && !issue_last |=> active_q && addr_q == $past(addr_q) + 1'b1,
              clk_i, rst_ni)
  `ERY_ASSERT(ReadOnlyReadSet_A, (rd_en_o & ~set_q) == '0, clk_i, rst_ni)
  `ERY_ASSERT(FixedLatency_A, active_q |-> ##2 word_valid_o && word_o.addr == $past(addr_q, 2),
              clk_i, rst_ni)
  `ERY_ASSERT(DoneAfterLast_A, word_valid_o && word_o.last |=> done_o, clk_i, rst_ni)
  `ERY_ASSERT(DonePulse_A, done_o |=> !done_o, clk_i, rst_ni)
  `ERY_ASSERT(TripOnlyWithWord_A, ecc_trip_o |-> word_valid_o && |word_o.uncorr, clk_i, rst_ni)

endmodule
