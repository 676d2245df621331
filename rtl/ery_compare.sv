`include "ery_assert.svh"

module ery_compare
  import ery_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      word_valid_i,
    input  sweep_word_t               word_i,
    input  logic        [NumChan-1:0] compare_set_i,
    input  logic        [NumChan-1:0] voting_i,
    output logic        [NumChan-1:0] compared_o,
    output logic        [NumChan-1:0] hash_attr_o,
    output logic        [NumChan-1:0] hash_major_o,
    output logic                      hash_split_o,
    output logic        [NumChan-1:0] demand_attr_o,
    output logic        [NumChan-1:0] demand_major_o,
    output logic                      done_o
);

  localparam int unsigned HashWidth = HashWords * WordWidth;
  localparam int unsigned MemberWidth = $clog2(NumChan + 1);

  typedef logic [$clog2(WordWidth)-1:0] bit_index_t;
  typedef logic [NumChan-1:0] chan_set_t;
  typedef logic [MemberWidth-1:0] members_t;

  typedef struct packed {
    logic                              valid;
    logic                              first;
    logic                              last;
    logic [ImageAddrWidth-1:0]         addr;
    logic [NumChan-1:0][WordWidth-1:0] data;
    chan_set_t                         compared;
    chan_set_t                         reference_set;
    logic                              voted;
  } stage_t;

  // bit p of every channel
  function automatic chan_set_t column(logic [NumChan-1:0][WordWidth-1:0] data, bit_index_t p);
    chan_set_t                 value;
    logic      [WordWidth-1:0] lane;
    for (int c = 0; c < NumChan; c++) begin
      lane     = data[c];
      value[c] = lane[p];
    end
    return value;
  endfunction

  function automatic members_t count_members(chan_set_t set);
    members_t count;
    count = '0;
    for (int c = 0; c < NumChan; c++) begin
      count += MemberWidth'(set[c]);
    end
    return count;
  endfunction

  // input register, sets taken with the first word of the pass and carried with every word
  stage_t                                 in_d;
  stage_t                                 in_q;
  logic                                   in_pass_q;
  logic                                   take;
  logic                                   first;
  chan_set_t                              compared_hold_q;
  chan_set_t                              reference_hold_q;
  logic                                   voted_hold_q;
  logic      [NumChan-1:0][WordWidth-1:0] in_data;
  chan_set_t                              compared;
  chan_set_t                              reference_set;
  logic                                   unused_uncorr;

  // the sweep has already acted on the ecc flags
  assign unused_uncorr = ^word_i.uncorr;
  assign take = word_valid_i && word_i.pass == PASS_COMPARE;
  assign first = take && !in_pass_q;

  always_comb begin
    in_d.valid         = 1'b1;
    in_d.first         = first;
    in_d.last          = word_i.last;
    in_d.addr          = word_i.addr;
    in_d.data          = word_i.data;
    in_d.compared      = compared_hold_q;
    in_d.reference_set = reference_hold_q;
    in_d.voted         = voted_hold_q;
    if (first) begin
      in_d.compared      = compare_set_i;
      in_d.reference_set = (voting_i != '0) ? voting_i : compare_set_i;
      in_d.voted         = voting_i != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q             <= '0;
      in_pass_q        <= 1'b0;
      compared_hold_q  <= '0;
      reference_hold_q <= '0;
      voted_hold_q     <= 1'b0;
    end else begin
      in_q.valid <= 1'b0;
      if (take) begin
        in_q             <= in_d;
        in_pass_q        <= !word_i.last;
        compared_hold_q  <= in_d.compared;
        reference_hold_q <= in_d.reference_set;
        voted_hold_q     <= in_d.voted;
      end
    end
  end

  assign in_data = in_q.data;
  assign compared = in_q.compared;
  assign reference_set = in_q.reference_set;

  // demand bits, one word per clock
  logic      demand_word;
  logic      lone_possible;
  chan_set_t dissent_word;
  chan_set_t mismatch_word;
  chan_set_t dissent_q;
  chan_set_t mismatch_q;

  assign demand_word   = in_q.valid && 32'(in_q.addr) - DemandBase < DemandWords;
  assign lone_possible = count_members(reference_set) >= members_t'(3);

  always_comb begin
    dissent_word  = '0;
    mismatch_word = '0;
    for (int b = 0; b < WordWidth; b++) begin
      chan_set_t value;
      members_t  ones;
      members_t  zeros;
      logic      has_reference;
      logic      reference_value;

      value = column(in_data, bit_index_t'(b));
      ones = count_members(value & reference_set);
      zeros = count_members(~value & reference_set);
      reference_value = ones > zeros;
      has_reference = (ones >= members_t'(2) && ones > zeros) ||
                      (zeros >= members_t'(2) && zeros > ones);
      if (has_reference) begin
        mismatch_word |= compared & (value ^ {NumChan{reference_value}});
      end

      for (int c = 0; c < NumChan; c++) begin
        chan_set_t others;
        others = reference_set & ~(chan_set_t'(1) << c);
        if (lone_possible && reference_set[c] && (value & others) == (value[c] ? '0 : others)) begin
          dissent_word[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dissent_q  <= '0;
      mismatch_q <= '0;
    end else if (in_q.valid) begin
      if (in_q.first) begin
        dissent_q  <= demand_word ? dissent_word : '0;
        mismatch_q <= demand_word ? mismatch_word : '0;
      end else if (demand_word) begin
        dissent_q  <= dissent_q | dissent_word;
        mismatch_q <= mismatch_q | mismatch_word;
      end
    end
  end

  // state hash equality, taken with the upper hash word, and the sets of the pass that ends
  logic      [NumChan-1:0][WordWidth-1:0] hash_low_q;
  logic      [NumChan-1:0][HashWidth-1:0] hash;
  chan_set_t [NumChan-1:0]                same_q;
  chan_set_t [NumChan-1:0]                same_d;
  logic                                   final_q;
  chan_set_t                              compared_q;
  chan_set_t                              reference_q;
  logic                                   voted_q;

  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      hash[c] = {in_data[c], hash_low_q[c]};
    end
    for (int c = 0; c < NumChan; c++) begin
      chan_set_t row;
      for (int d = 0; d < NumChan; d++) begin
        row[d] = hash[c] == hash[d];
      end
      same_d[c] = row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_low_q  <= '0;
      same_q      <= '0;
      final_q     <= 1'b0;
      compared_q  <= '0;
      reference_q <= '0;
      voted_q     <= 1'b0;
    end else begin
      final_q <= in_q.valid && in_q.last;
      if (in_q.valid && in_q.last) begin
        compared_q  <= in_q.compared;
        reference_q <= in_q.reference_set;
        voted_q     <= in_q.voted;
      end
      if (in_q.valid && 32'(in_q.addr) == HashBase) begin
        hash_low_q <= in_data;
      end
      if (in_q.valid && 32'(in_q.addr) == HashBase + 1) begin
        same_q <= same_d;
      end
    end
  end

  // majority group: larger than every other group of the reference set, at least two members
  members_t  [NumChan-1:0] group_size;
  chan_set_t               majority;
  logic                    has_majority;
  chan_set_t               hash_major;

  always_comb begin
    majority   = '0;
    hash_major = '0;
    for (int c = 0; c < NumChan; c++) begin
      group_size[c] = count_members(same_q[c] & reference_q);
    end
    for (int c = 0; c < NumChan; c++) begin
      chan_set_t row;
      logic      largest;
      row     = same_q[c];
      largest = reference_q[c] && group_size[c] >= members_t'(2);
      for (int d = 0; d < NumChan; d++) begin
        if (reference_q[d] && !row[d] && group_size[d] >= group_size[c]) begin
          largest = 1'b0;
        end
      end
      majority[c] = largest;
    end
    has_majority = majority != '0;
    for (int c = 0; c < NumChan; c++) begin
      hash_major[c] = compared_q[c] && (same_q[c] & majority) != '0;
    end
  end

  // results
  chan_set_t compared_out_q;
  chan_set_t hash_attr_q;
  chan_set_t hash_major_q;
  logic      hash_split_q;
  chan_set_t demand_attr_q;
  chan_set_t demand_major_q;
  logic      done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_out_q <= '0;
      hash_attr_q    <= '0;
      hash_major_q   <= '0;
      hash_split_q   <= 1'b0;
      demand_attr_q  <= '0;
      demand_major_q <= '0;
      done_q         <= 1'b0;
    end else begin
      done_q <= final_q;
      if (final_q) begin
        compared_out_q <= compared_q;
        hash_attr_q    <= (voted_q && has_majority) ? reference_q & ~majority : '0;
        hash_major_q   <= hash_major;
        hash_split_q   <= voted_q && !has_majority && count_members(reference_q) >= members_t'(3);
        demand_attr_q  <= voted_q ? dissent_q : '0;
        demand_major_q <= compared_q & ~mismatch_q;
      end
    end
  end

  assign compared_o     = compared_out_q;
  assign hash_attr_o    = hash_attr_q;
  assign hash_major_o   = hash_major_q;
  assign hash_split_o   = hash_split_q;
  assign demand_attr_o  = demand_attr_q;
  assign demand_major_o = demand_major_q;
  assign done_o         = done_q;

  `ERY_ASSERT_KNOWN(WordValidKnown_A, word_valid_i, clk_i, rst_ni)
  `ERY_ASSERT(VotingInCompareSet_A, first |-> (voting_i & ~compare_set_i) == '0, clk_i, rst_ni)
  `ERY_ASSERT(ReferenceInCompared_A, in_q.valid |-> (in_q.reference_set & ~in_q.compared) == '0,
              clk_i, rst_ni)
  `ERY_ASSERT(DonePulse_A, done_o |=> !done_o, clk_i, rst_ni)
  `ERY_ASSERT(HashAttrInReference_A, (hash_attr_o & ~compared_o) == '0, clk_i, rst_ni)
  `ERY_ASSERT(SplitWithoutAttr_A, hash_split_o |-> hash_attr_o == '0 && hash_major_o == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(MajorityOrAttr_A, (hash_attr_o & hash_major_o) == '0, clk_i, rst_ni)
  `ERY_ASSERT(DemandResultsInSet_A, ((demand_attr_o | demand_major_o) & ~compared_o) == '0, clk_i,
              rst_ni)
  `ERY_ASSERT(MajorityIsOneGroup_A, final_q && has_majority |-> count_members(majority
                                    ) >= members_t'(2), clk_i, rst_ni)
  `ERY_COVER(HashSplit_C, done_o && hash_split_o, clk_i, rst_ni)
  `ERY_COVER(TwoHashAttr_C, done_o && count_members(hash_attr_o) == members_t'(2), clk_i, rst_ni)

endmodule
