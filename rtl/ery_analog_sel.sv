`include "ery_assert.svh"

module ery_analog_sel
  import ery_pkg::*;
  import ery_ecc_pkg::ECC39_WIDTH;
#(
    localparam int unsigned MtAddrWidth = $clog2(AnalogWords)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    output logic                                    init_done_o,
    input  logic                                    word_valid_i,
    input  sweep_word_t                             word_i,
    input  logic          [            NumChan-1:0] compare_set_i,
    input  logic          [            NumChan-1:0] agreed_set_i,
    output logic                                    tab_re_o,
    output logic          [$clog2(AnalogWords)-1:0] tab_addr_o,
    input  analog_entry_t [                    1:0] tab_rdata_i,
    input  logic                                    tab_uncorr_i,
    output logic          [            NumChan-1:0] analog_attr_o,
    output logic          [                   15:0] alarms_o,
    output logic                                    done_o,
    output logic                                    agreed_valid_o,
    output agreed_word_t                            agreed_o,
    output logic          [          NumGroups-1:0] group_trip_o,
    output logic          [          NumAnalog-1:0] trip_o,
    input  logic                                    trip_load_i,
    input  logic          [          NumAnalog-1:0] trip_load_state_i,
    output logic                                    ecc_uncorr_o,
    input  logic                                    idle_i,
    input  logic                                    mt_req_i,
    output logic                                    mt_gnt_o,
    input  logic                                    mt_access_i,
    input  logic                                    mt_we_i,
    input  logic          [        MtAddrWidth-1:0] mt_addr_i,
    input  logic          [        ECC39_WIDTH-1:0] mt_wdata_i,
    output logic          [        ECC39_WIDTH-1:0] mt_rdata_o
);

  localparam int unsigned Points = 2;
  localparam int unsigned IndexWidth = $clog2(AnalogWords);
  localparam int unsigned CountWidth = 4;
  localparam int unsigned CountWordWidth = Points * NumChan * CountWidth;
  localparam int unsigned KeyWidth = AnalogWidth + 1;
  localparam int unsigned MemberWidth = $clog2(NumChan + 1);
  localparam int unsigned AlarmCountWidth = $clog2(NumAnalog + 1);
  localparam logic [CountWidth-1:0] CountMax = '1;

  typedef logic signed [AnalogWidth-1:0] sample_t;
  typedef logic [KeyWidth-1:0] sort_key_t;
  typedef sort_key_t [NumChan-1:0] key_set_t;
  typedef sample_t [NumChan-1:0] sample_set_t;
  typedef logic [CountWidth-1:0] count_t;

  // Non-members get the top key bit so they sort above every member, and the flipped sign bit
  // lets an unsigned compare order the signed samples.
  function automatic sort_key_t make_key(sample_t sample, logic member);
    return {~member, ~sample[AnalogWidth-1], sample[AnalogWidth-2:0]};
  endfunction

  function automatic key_set_t exchange(key_set_t keys, int unsigned low, int unsigned high);
    key_set_t result;
    result = keys;
    if (keys[low] > keys[high]) begin
      result[low]  = keys[high];
      result[high] = keys[low];
    end
    return result;
  endfunction

  // members sort first, so rank r of the members is keys[r]
  function automatic sample_t select_sample(sort_key_t first, sort_key_t second, sort_key_t third,
                                            logic [MemberWidth-1:0] members, logic high_trip);
    sort_key_t chosen;
    case (members)
      MemberWidth'(4): chosen = high_trip ? third : second;
      MemberWidth'(3): chosen = second;
      MemberWidth'(2): chosen = high_trip ? second : first;
      MemberWidth'(1): chosen = first;
      default:         return '0;
    endcase
    return {~chosen[AnalogWidth-1], chosen[AnalogWidth-2:0]};
  endfunction

  function automatic logic [MemberWidth-1:0] member_count(logic [NumChan-1:0] set);
    logic [MemberWidth-1:0] total;
    total = '0;
    for (int c = 0; c < NumChan; c++) begin
      total = total + MemberWidth'(set[c]);
    end
    return total;
  endfunction

  // word entry
  logic in_analog;
  logic in_token;
  logic [NumChan-1:0] unused_uncorr;

  // fetch stage, table read in flight
  logic fetch_valid_q;
  logic fetch_analog_q;
  logic fetch_last_q;
  pass_e fetch_pass_q;
  logic [IndexWidth-1:0] fetch_index_q;
  logic [NumChan-1:0] fetch_set_q;
  sample_set_t [Points-1:0] word_sample;
  sample_set_t [Points-1:0] fetch_sample_q;
  key_set_t [Points-1:0] fetch_keys;

  // order stage, counters read in flight
  logic order_valid_q;
  logic order_analog_q;
  logic order_last_q;
  pass_e order_pass_q;
  logic [IndexWidth-1:0] order_index_q;
  logic [NumChan-1:0] order_set_q;
  sample_set_t [Points-1:0] order_sample_q;
  key_set_t [Points-1:0] order_keys_q;
  analog_entry_t [Points-1:0] order_entry_q;
  key_set_t [Points-1:0] order_sorted;
  sample_t [Points-1:0] order_selected;

  // check stage
  logic check_valid_q;
  logic check_analog_q;
  logic check_last_q;
  pass_e check_pass_q;
  logic [IndexWidth-1:0] check_index_q;
  logic [NumChan-1:0] check_set_q;
  sample_set_t [Points-1:0] check_sample_q;
  analog_entry_t [Points-1:0] check_entry_q;
  sample_t [Points-1:0] check_selected_q;
  logic [CountWordWidth-1:0] check_count_old;
  logic [CountWordWidth-1:0] check_count_new;
  logic [Points-1:0][NumChan-1:0] check_outside;
  logic [Points-1:0][NumChan-1:0] check_alarm;
  logic [Points-1:0] check_trip;
  logic [Points-1:0] check_group_hit;
  logic [Points-1:0][GroupWidth-1:0] check_group;

  // commit stage
  logic commit_valid_q;
  logic commit_analog_q;
  logic commit_last_q;
  pass_e commit_pass_q;
  logic [IndexWidth-1:0] commit_index_q;
  logic [NumChan-1:0] commit_set_q;
  logic [CountWordWidth-1:0] commit_count_q;
  logic [Points-1:0][NumChan-1:0] commit_outside_q;
  logic [Points-1:0][NumChan-1:0] commit_alarm_q;
  logic [Points-1:0] commit_group_hit_q;
  logic [Points-1:0][GroupWidth-1:0] commit_group_q;
  logic commit_write;
  logic commit_end;
  logic [Points-1:0][NumChan-1:0] commit_point_attr;
  logic [NumChan-1:0] commit_attr;
  logic [1:0] commit_alarm_points;
  logic [NumGroups-1:0] commit_groups;

  // previous counter write, one clock older than the commit stage
  logic last_write_q;
  logic [IndexWidth-1:0] last_write_index_q;
  logic [CountWordWidth-1:0] last_write_count_q;

  // counter memory
  logic count_re;
  logic [CountWordWidth-1:0] count_rdata;
  logic count_uncorr;
  logic count_init_done;
  logic unused_count_corr;
  logic mt_gnt;

  // trip state and results
  logic [NumAnalog-1:0] trip_q;
  logic [NumAnalog-1:0] trip_d;
  logic [NumChan-1:0] attr_acc_q;
  logic [AlarmCountWidth-1:0] alarm_acc_q;
  logic [NumGroups-1:0] group_acc_q;
  logic [NumChan-1:0] attr_q;
  logic [AlarmCountWidth-1:0] alarms_q;
  logic [NumGroups-1:0] group_trip_q;
  logic done_q;
  logic ecc_uncorr_q;

  // word entry and table read
  assign in_analog = word_valid_i && word_i.pass != PASS_VOTE &&
                     32'(word_i.addr) >= AnalogBase && 32'(word_i.addr) < HashBase;
  assign in_token = word_valid_i && word_i.pass != PASS_VOTE && (in_analog || word_i.last);

  // the sweep has already acted on image errors
  assign unused_uncorr = word_i.uncorr;

  assign tab_re_o = in_analog;
  assign tab_addr_o = IndexWidth'(32'(word_i.addr) - AnalogBase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q  <= 1'b0;
      fetch_analog_q <= 1'b0;
      fetch_last_q   <= 1'b0;
      fetch_pass_q   <= PASS_COMPARE;
    end else begin
      fetch_valid_q  <= in_token;
      fetch_analog_q <= in_analog;
      fetch_last_q   <= in_token && word_i.last;
      if (in_token) begin
        fetch_pass_q <= word_i.pass;
      end
    end
  end

  logic [NumChan-1:0][WordWidth-1:0] word_data;

  assign word_data = word_i.data;

  for (genvar p = 0; p < Points; p++) begin : g_word_point
    for (genvar c = 0; c < NumChan; c++) begin : g_word_chan
      assign word_sample[p][c] = word_data[c][p*AnalogWidth+:AnalogWidth];
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_analog) begin
      fetch_index_q  <= tab_addr_o;
      fetch_set_q    <= (word_i.pass == PASS_COMPARE) ? compare_set_i : agreed_set_i;
      fetch_sample_q <= word_sample;
    end
  end

  // sort layers one and two
  for (genvar p = 0; p < Points; p++) begin : g_fetch_sort
    key_set_t keys;

    for (genvar c = 0; c < NumChan; c++) begin : g_key
      assign keys[c] = make_key(fetch_sample_q[p][c], fetch_set_q[c]);
    end

    always_comb begin
      fetch_keys[p] = keys;
      fetch_keys[p] = exchange(fetch_keys[p], 0, 1);
      fetch_keys[p] = exchange(fetch_keys[p], 2, 3);
      fetch_keys[p] = exchange(fetch_keys[p], 0, 2);
      fetch_keys[p] = exchange(fetch_keys[p], 1, 3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q  <= 1'b0;
      order_analog_q <= 1'b0;
      order_last_q   <= 1'b0;
      order_pass_q   <= PASS_COMPARE;
    end else begin
      order_valid_q  <= fetch_valid_q;
      order_analog_q <= fetch_analog_q;
      order_last_q   <= fetch_last_q;
      if (fetch_valid_q) begin
        order_pass_q <= fetch_pass_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_analog_q) begin
      order_index_q  <= fetch_index_q;
      order_set_q    <= fetch_set_q;
      order_sample_q <= fetch_sample_q;
      order_keys_q   <= fetch_keys;
      order_entry_q  <= tab_rdata_i;
    end
  end

  // sort layer three and selection
  for (genvar p = 0; p < Points; p++) begin : g_order_select
    assign order_sorted[p] = exchange(order_keys_q[p], 1, 2);
    assign order_selected[p] = select_sample(
        order_sorted[p][0],
        order_sorted[p][1],
        order_sorted[p][2],
        member_count(
            order_set_q
        ),
        order_entry_q[p].high_trip
    );
  end

  assign count_re = order_analog_q && order_pass_q == PASS_COMPARE && count_init_done;

  // the counters serve the compare pass only, so idle time yields them to the march engine
  assign mt_gnt   = idle_i && mt_req_i && count_init_done;
  assign mt_gnt_o = mt_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      check_analog_q <= 1'b0;
      check_last_q   <= 1'b0;
      check_pass_q   <= PASS_COMPARE;
    end else begin
      check_valid_q  <= order_valid_q;
      check_analog_q <= order_analog_q;
      check_last_q   <= order_last_q;
      if (order_valid_q) begin
        check_pass_q <= order_pass_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_analog_q) begin
      check_index_q    <= order_index_q;
      check_set_q      <= order_set_q;
      check_sample_q   <= order_sample_q;
      check_entry_q    <= order_entry_q;
      check_selected_q <= order_selected;
    end
  end

  // The two counter words written last have not reached the memory when this word was read,
  // so they are taken from the pipeline instead.
  always_comb begin
    if (commit_write && commit_index_q == check_index_q) begin
      check_count_old = commit_count_q;
    end else if (last_write_q && last_write_index_q == check_index_q) begin
      check_count_old = last_write_count_q;
    end else begin
      check_count_old = count_rdata;
    end
  end

  // band check and filter counters
  for (genvar p = 0; p < Points; p++) begin : g_check_point
    count_t filter;

    assign filter = (check_entry_q[p].filter[CountWidth-1:0] == '0) ? count_t'(1) :
                    check_entry_q[p].filter[CountWidth-1:0];

    for (genvar c = 0; c < NumChan; c++) begin : g_check_chan
      localparam int unsigned CountBase = (p * NumChan + c) * CountWidth;
      logic signed [AnalogWidth:0] difference;
      logic [AnalogWidth:0] distance;
      count_t old_count;
      count_t new_count;

      assign difference = $signed(
          {check_sample_q[p][c][AnalogWidth-1], check_sample_q[p][c]}
      ) - $signed(
          {check_selected_q[p][AnalogWidth-1], check_selected_q[p]}
      );
      assign distance = difference[AnalogWidth] ? $unsigned(-difference) : $unsigned(difference);
      assign check_outside[p][c] = check_set_q[c] && check_entry_q[p].enable &&
                                   distance > {1'b0, check_entry_q[p].band};
      assign old_count = check_count_old[CountBase+:CountWidth];

      always_comb begin
        if (!check_outside[p][c]) begin
          new_count = '0;
        end else if (old_count == CountMax) begin
          new_count = CountMax;
        end else begin
          new_count = old_count + count_t'(1);
        end
      end

      assign check_count_new[CountBase+:CountWidth] = new_count;
      assign check_alarm[p][c] = new_count >= filter;
    end
  end

  // trip comparison with hysteresis
  for (genvar p = 0; p < Points; p++) begin : g_trip_point
    logic signed [AnalogWidth+1:0] value;
    logic signed [AnalogWidth+1:0] setpoint;
    logic signed [AnalogWidth+1:0] hysteresis;
    logic old_trip;

    assign value = $signed({{2{check_selected_q[p][AnalogWidth-1]}}, check_selected_q[p]});
    assign setpoint = $signed(
        {{2{check_entry_q[p].setpoint[AnalogWidth-1]}}, check_entry_q[p].setpoint}
    );
    assign hysteresis = $signed({2'b00, check_entry_q[p].hysteresis});
    assign old_trip = trip_q[{check_index_q, 1'(p)}];

    always_comb begin
      if (!check_entry_q[p].enable) begin
        check_trip[p] = 1'b0;
      end else if (check_set_q == '0) begin
        check_trip[p] = old_trip;
      end else if (check_entry_q[p].high_trip) begin
        check_trip[p] = old_trip ? value >= setpoint - hysteresis : value >= setpoint;
      end else begin
        check_trip[p] = old_trip ? value <= setpoint + hysteresis : value <= setpoint;
      end
    end

    assign check_group_hit[p] = check_trip[p] && check_entry_q[p].group_en;
    assign check_group[p] = check_entry_q[p].group;
  end

  // a load replaces the states that the next agreed pass starts from
  always_comb begin
    trip_d = trip_q;
    if (trip_load_i) begin
      trip_d = trip_load_state_i;
    end else if (check_analog_q && check_pass_q == PASS_AGREED) begin
      for (int p = 0; p < Points; p++) begin
        trip_d[{check_index_q, 1'(p)}] = check_trip[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q <= '0;
    end else begin
      trip_q <= trip_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q  <= 1'b0;
      commit_analog_q <= 1'b0;
      commit_last_q   <= 1'b0;
      commit_pass_q   <= PASS_COMPARE;
    end else begin
      commit_valid_q  <= check_valid_q;
      commit_analog_q <= check_analog_q;
      commit_last_q   <= check_last_q;
      if (check_valid_q) begin
        commit_pass_q <= check_pass_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_analog_q) begin
      commit_index_q     <= check_index_q;
      commit_set_q       <= check_set_q;
      commit_count_q     <= check_count_new;
      commit_outside_q   <= check_outside;
      commit_alarm_q     <= check_alarm;
      commit_group_hit_q <= check_group_hit;
      commit_group_q     <= check_group;
    end
  end

  // counter write back
  assign commit_write = commit_analog_q && commit_pass_q == PASS_COMPARE;
  assign commit_end   = commit_valid_q && commit_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q <= 1'b0;
    end else begin
      last_write_q <= commit_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_write) begin
      last_write_index_q <= commit_index_q;
      last_write_count_q <= commit_count_q;
    end
  end

  ery_ram_1r1w #(
      .Depth    (AnalogWords),
      .DataWidth(CountWordWidth)
  ) u_counters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (count_init_done),
      .re_i        (count_re),
      .raddr_i     (order_index_q),
      .rdata_o     (count_rdata),
      .ecc_corr_o  (unused_count_corr),
      .ecc_uncorr_o(count_uncorr),
      .we_i        (commit_write),
      .waddr_i     (commit_index_q),
      .wdata_i     (commit_count_q),
      .test_en_i   (mt_gnt),
      .test_req_i  (mt_gnt && mt_access_i),
      .test_we_i   (mt_we_i),
      .test_addr_i (mt_addr_i),
      .test_wdata_i(mt_wdata_i),
      .test_rdata_o(mt_rdata_o)
  );

  // attribution needs two other members, all within band
  for (genvar p = 0; p < Points; p++) begin : g_attr_point
    for (genvar c = 0; c < NumChan; c++) begin : g_attr_chan
      logic [NumChan-1:0] others;

      assign others = commit_set_q & ~(NumChan'(1) << c);
      assign commit_point_attr[p][c] = commit_alarm_q[p][c] && member_count(
          others
      ) >= MemberWidth'(2) && (commit_outside_q[p] & others) == '0;
    end
  end

  always_comb begin
    commit_attr = '0;
    commit_alarm_points = '0;
    commit_groups = '0;
    for (int p = 0; p < Points; p++) begin
      commit_attr = commit_attr | commit_point_attr[p];
      commit_alarm_points = commit_alarm_points + 2'(|commit_alarm_q[p]);
      if (commit_group_hit_q[p]) begin
        commit_groups[commit_group_q[p]] = 1'b1;
      end
    end
    if (!(commit_analog_q && commit_pass_q == PASS_COMPARE)) begin
      commit_attr = '0;
      commit_alarm_points = '0;
    end
    if (!(commit_analog_q && commit_pass_q == PASS_AGREED)) begin
      commit_groups = '0;
    end
  end

  // pass results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attr_acc_q   <= '0;
      alarm_acc_q  <= '0;
      group_acc_q  <= '0;
      attr_q       <= '0;
      alarms_q     <= '0;
      group_trip_q <= '0;
      done_q       <= 1'b0;
      ecc_uncorr_q <= 1'b0;
    end else begin
      done_q       <= commit_end;
      ecc_uncorr_q <= (fetch_analog_q && tab_uncorr_i) || count_uncorr;
      if (commit_end) begin
        attr_acc_q  <= '0;
        alarm_acc_q <= '0;
        group_acc_q <= '0;
        if (commit_pass_q == PASS_COMPARE) begin
          attr_q   <= attr_acc_q | commit_attr;
          alarms_q <= alarm_acc_q + AlarmCountWidth'(commit_alarm_points);
        end else begin
          group_trip_q <= group_acc_q | commit_groups;
        end
      end else begin
        attr_acc_q  <= attr_acc_q | commit_attr;
        alarm_acc_q <= alarm_acc_q + AlarmCountWidth'(commit_alarm_points);
        group_acc_q <= group_acc_q | commit_groups;
      end
    end
  end

  assign init_done_o    = count_init_done;
  assign analog_attr_o  = attr_q;
  assign alarms_o       = 16'(alarms_q);
  assign group_trip_o   = group_trip_q;
  assign trip_o         = trip_q;
  assign done_o         = done_q;
  assign ecc_uncorr_o   = ecc_uncorr_q;
  assign agreed_valid_o = check_analog_q && check_pass_q == PASS_AGREED;

  always_comb begin
    agreed_o                              = '0;
    agreed_o.index                        = $bits(agreed_o.index)'(check_index_q);
    agreed_o.data[Points*AnalogWidth-1:0] = check_selected_q;
  end

  `ERY_ASSERT_KNOWN(ControlKnown_A, {word_valid_i, tab_uncorr_i, idle_i, mt_req_i}, clk_i, rst_ni)
  `ERY_ASSERT(MarchAccessGranted_A, mt_access_i |-> mt_gnt, clk_i, rst_ni)
  `ERY_ASSERT(MarchOnlyUser_A, mt_gnt |-> !count_re && !commit_write, clk_i, rst_ni)
  `ERY_ASSERT(WordKnown_A, word_valid_i |-> !$isunknown({word_i.pass, word_i.addr, word_i.last}),
              clk_i, rst_ni)
  `ERY_ASSERT(AnalogAfterInit_A, in_analog |-> count_init_done, clk_i, rst_ni)
  `ERY_ASSERT(TableErrorAfterRead_A, tab_uncorr_i |-> $past(tab_re_o), clk_i, rst_ni)
  `ERY_ASSERT(DonePulse_A, done_o |=> !done_o, clk_i, rst_ni)
  `ERY_ASSERT(GroupTripHeld_A, !done_o |-> $stable(group_trip_o), clk_i, rst_ni)
  `ERY_ASSERT(AttrHeld_A, !done_o |-> $stable(analog_attr_o) && $stable(alarms_o), clk_i, rst_ni)
  `ERY_ASSERT(AlarmCountRange_A, alarms_q <= AlarmCountWidth'(NumAnalog), clk_i, rst_ni)
  `ERY_ASSERT(AttrInSet_A, (commit_attr & ~commit_set_q) == '0, clk_i, rst_ni)
  `ERY_ASSERT(AttrOneMember_A, commit_analog_q |-> member_count(commit_attr) <= MemberWidth'(2),
              clk_i, rst_ni)
  `ERY_ASSERT(TokenOrder_A, commit_valid_q && !commit_last_q |=> !done_o, clk_i, rst_ni)
  `ERY_ASSERT(LoadOutsideAgreedPass_A,
              trip_load_i |-> !(check_analog_q && check_pass_q == PASS_AGREED), clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(LoadKnown_A, trip_load_i, clk_i, rst_ni)
  `ERY_COVER(
      CountForward_C,
      check_analog_q && check_pass_q == PASS_COMPARE && commit_write && commit_index_q == check_index_q,
      clk_i, rst_ni)

endmodule
