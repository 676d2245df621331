module tb_analog_sel;
  import ery_pkg::*;

  localparam int unsigned Seed = 32'h0a11_5e1d;
  localparam int unsigned RandomCycles = 60;
  localparam int unsigned WatchdogClocks = 200_000;
  localparam int unsigned DoneTimeout = 64;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int errors;
  int checks;
  int clocks;

  // unit under test
  logic init_done;
  logic word_valid;
  sweep_word_t word;
  logic [NumChan-1:0] compare_set;
  logic [NumChan-1:0] agreed_set;
  logic tab_re;
  logic [6:0] tab_addr;
  analog_entry_t [1:0] tab_rdata;
  logic tab_uncorr;
  logic [NumChan-1:0] analog_attr;
  logic [15:0] alarms;
  logic done;
  logic agreed_valid;
  agreed_word_t agreed;
  logic [NumGroups-1:0] group_trip;
  logic [NumAnalog-1:0] trip_states;
  logic trip_load;
  logic [NumAnalog-1:0] trip_load_state;
  logic ecc_uncorr;
  logic idle;
  logic mt_req;
  logic mt_gnt;
  logic mt_access;
  logic mt_we;
  logic [6:0] mt_addr;
  logic [ery_ecc_pkg::ECC39_WIDTH-1:0] mt_wdata;
  logic [ery_ecc_pkg::ECC39_WIDTH-1:0] mt_rdata;

  ery_analog_sel dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_o      (init_done),
      .word_valid_i     (word_valid),
      .word_i           (word),
      .compare_set_i    (compare_set),
      .agreed_set_i     (agreed_set),
      .tab_re_o         (tab_re),
      .tab_addr_o       (tab_addr),
      .tab_rdata_i      (tab_rdata),
      .tab_uncorr_i     (tab_uncorr),
      .analog_attr_o    (analog_attr),
      .alarms_o         (alarms),
      .done_o           (done),
      .agreed_valid_o   (agreed_valid),
      .agreed_o         (agreed),
      .group_trip_o     (group_trip),
      .trip_o           (trip_states),
      .trip_load_i      (trip_load),
      .trip_load_state_i(trip_load_state),
      .ecc_uncorr_o     (ecc_uncorr),
      .idle_i           (idle),
      .mt_req_i         (mt_req),
      .mt_gnt_o         (mt_gnt),
      .mt_access_i      (mt_access),
      .mt_we_i          (mt_we),
      .mt_addr_i        (mt_addr),
      .mt_wdata_i       (mt_wdata),
      .mt_rdata_o       (mt_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // point table, read one clock after the request
  analog_entry_t table_mem[NumAnalog];
  logic table_error;

  always @(posedge clk) begin
    if (tab_re) begin
      tab_rdata[0] <= table_mem[2*tab_addr];
      tab_rdata[1] <= table_mem[2*tab_addr+1];
    end
    tab_uncorr <= tab_re && table_error;
  end

  // channel values of the pass being driven
  logic signed [15:0] values[NumAnalog][NumChan];

  // reference model state
  int model_count[NumAnalog][NumChan];
  bit model_trip[NumAnalog];
  logic [NumChan-1:0] model_attr;
  int model_alarms;
  logic [NumGroups-1:0] model_groups;

  // expected pass results in order, and the results now on the outputs
  bit exp_compare_q[$];
  logic [NumChan-1:0] exp_attr_q[$];
  int exp_alarms_q[$];
  logic [NumGroups-1:0] exp_groups_q[$];
  logic [31:0] exp_word_q[$];
  int exp_index_q[$];
  logic [NumChan-1:0] pub_attr;
  int pub_alarms;
  logic [NumGroups-1:0] pub_groups;
  int done_count;
  int ecc_count;
  int attr_passes;
  int trip_changes;
  logic [31:0] seen_word[AnalogWords];

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic int members(logic [NumChan-1:0] set);
    int n;
    n = 0;
    for (int c = 0; c < NumChan; c++) begin
      if (set[c]) n++;
    end
    return n;
  endfunction

  // selection table of the specification
  function automatic int select_value(int point, logic [NumChan-1:0] set);
    int sorted[NumChan];
    int n;
    int t;
    bit high;
    analog_entry_t entry;
    entry = table_mem[point];
    n = 0;
    for (int c = 0; c < NumChan; c++) begin
      if (set[c]) begin
        sorted[n] = int'(values[point][c]);
        n++;
      end
    end
    for (int i = 1; i < n; i++) begin
      for (int j = i; j > 0 && sorted[j-1] > sorted[j]; j--) begin
        t = sorted[j];
        sorted[j] = sorted[j-1];
        sorted[j-1] = t;
      end
    end
    high = entry.high_trip;
    case (n)
      4: return high ? sorted[2] : sorted[1];
      3: return sorted[1];
      2: return high ? sorted[1] : sorted[0];
      1: return sorted[0];
      default: return 0;
    endcase
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // deviation filters of one word address
  function automatic void model_compare_word(int w, logic [NumChan-1:0] set);
    int point;
    int selected;
    int filter;
    bit outside[NumChan];
    bit alarm[NumChan];
    bit any_alarm;
    bit others_in_band;
    int others;
    analog_entry_t entry;
    for (int k = 0; k < 2; k++) begin
      point  = 2 * w + k;
      entry  = table_mem[point];
      filter = int'(entry.filter[3:0]);
      if (filter == 0) filter = 1;
      selected  = select_value(point, set);
      any_alarm = 0;
      for (int c = 0; c < NumChan; c++) begin
        outside[c] = entry.enable && set[c] &&
            abs_int(int'(values[point][c]) - selected) > int'(entry.band);
        if (!outside[c]) model_count[point][c] = 0;
        else if (model_count[point][c] < 15) model_count[point][c]++;
        alarm[c] = model_count[point][c] >= filter;
        if (alarm[c]) any_alarm = 1;
      end
      if (any_alarm) model_alarms++;
      for (int c = 0; c < NumChan; c++) begin
        others = 0;
        others_in_band = 1;
        for (int o = 0; o < NumChan; o++) begin
          if (o != c && set[o]) begin
            others++;
            if (outside[o]) others_in_band = 0;
          end
        end
        if (alarm[c] && others >= 2 && others_in_band) model_attr[c] = 1'b1;
      end
    end
  endfunction

  // agreed value and trip state of one word address
  function automatic void model_agreed_word(int w, logic [NumChan-1:0] set);
    int point;
    int selected;
    int setpoint;
    int hysteresis;
    logic [31:0] data;
    analog_entry_t entry;
    data = '0;
    for (int k = 0; k < 2; k++) begin
      point = 2 * w + k;
      entry = table_mem[point];
      selected = select_value(point, set);
      data[16*k+:16] = 16'(selected);
      setpoint = int'(entry.setpoint);
      hysteresis = int'(entry.hysteresis);
      if (!entry.enable) begin
        model_trip[point] = 0;
      end else if (set != '0) begin
        if (entry.high_trip) begin
          if (!model_trip[point] && selected >= setpoint) model_trip[point] = 1;
          else if (model_trip[point] && selected < setpoint - hysteresis) model_trip[point] = 0;
        end else begin
          if (!model_trip[point] && selected <= setpoint) model_trip[point] = 1;
          else if (model_trip[point] && selected > setpoint + hysteresis) model_trip[point] = 0;
        end
      end
      if (entry.enable && entry.group_en && model_trip[point]) begin
        model_groups[entry.group] = 1'b1;
      end
    end
    exp_word_q.push_back(data);
    exp_index_q.push_back(w);
  endfunction

  // word addresses of the next pass, in driving order
  localparam int unsigned PassAddrMax = 512;

  int pass_addrs  [PassAddrMax];
  int pass_length;

  function automatic void addrs_clear();
    pass_length = 0;
  endfunction

  function automatic void addrs_push(int addr);
    pass_addrs[pass_length] = addr;
    pass_length++;
  endfunction

  // one pass over the word addresses above, the model runs as each word is driven
  task automatic drive_pass(input pass_e pass, input logic [NumChan-1:0] set,
                            input int gap_percent);
    int addr;
    int w;
    logic [NumChan-1:0][WordWidth-1:0] data;
    model_attr   = '0;
    model_alarms = 0;
    model_groups = '0;
    for (int i = 0; i < pass_length; i++) begin
      @(negedge clk);
      while (rand_range(
          1, 100
      ) <= gap_percent) begin
        word_valid = 1'b0;
        @(negedge clk);
      end
      addr = pass_addrs[i];
      word_valid = 1'b1;
      word.pass = pass;
      word.addr = 8'(addr);
      word.last = (i == pass_length - 1);
      word.uncorr = '0;
      compare_set = (pass == PASS_COMPARE) ? set : 4'($urandom);
      agreed_set = (pass == PASS_AGREED) ? set : 4'($urandom);
      for (int c = 0; c < NumChan; c++) begin
        data[c] = $urandom;
      end
      if (addr >= int'(AnalogBase) && addr < int'(HashBase)) begin
        w = addr - int'(AnalogBase);
        for (int c = 0; c < NumChan; c++) begin
          data[c] = {values[2*w+1][c], values[2*w][c]};
        end
        if (pass == PASS_COMPARE) model_compare_word(w, set);
        else model_agreed_word(w, set);
      end
      word.data = data;
    end
    @(negedge clk);
    word_valid = 1'b0;
    exp_compare_q.push_back(pass == PASS_COMPARE);
    exp_attr_q.push_back(model_attr);
    exp_alarms_q.push_back(model_alarms);
    exp_groups_q.push_back(model_groups);
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (exp_compare_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DoneTimeout) begin
        errors++;
        $error("pass result not seen within %0d clocks", DoneTimeout);
        exp_compare_q.delete();
        exp_attr_q.delete();
        exp_alarms_q.delete();
        exp_groups_q.delete();
      end
    end
    @(negedge clk);
  endtask

  task automatic run_cycle(input logic [NumChan-1:0] compare, input logic [NumChan-1:0] voting,
                           input int gap_percent);
    addrs_clear();
    for (int a = 0; a < int'(CyclePayloadWords); a++) addrs_push(a);
    drive_pass(PASS_COMPARE, compare, gap_percent);
    wait_done();
    addrs_clear();
    for (int a = int'(InputBase); a < int'(HashBase); a++) addrs_push(a);
    drive_pass(PASS_AGREED, voting, gap_percent);
    wait_done();
    check_trip_states();
  endtask

  // trip states after the agreed pass, as the pairing control reads them
  function automatic logic [NumAnalog-1:0] model_trip_states();
    logic [NumAnalog-1:0] states;
    for (int p = 0; p < int'(NumAnalog); p++) states[p] = model_trip[p];
    return states;
  endfunction

  task automatic check_trip_states();
    expect_true(trip_states == model_trip_states(), $sformatf(
                "trip states %h, expected %h", trip_states, model_trip_states()));
  endtask

  // the pairing control loads the primary's trip states between two cycles
  task automatic load_trip_states(input logic [NumAnalog-1:0] states);
    @(negedge clk);
    trip_load = 1'b1;
    trip_load_state = states;
    @(negedge clk);
    trip_load = 1'b0;
    trip_load_state = {8{$urandom}};
    for (int p = 0; p < int'(NumAnalog); p++) model_trip[p] = states[p];
    check_trip_states();
  endtask

  // result monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if (done) begin
        done_count++;
        if (exp_compare_q.size() == 0) begin
          errors++;
          $error("unexpected done");
        end else begin
          if (exp_compare_q[0]) begin
            pub_attr   = exp_attr_q[0];
            pub_alarms = exp_alarms_q[0];
            if (pub_attr != '0) attr_passes++;
          end else begin
            if (pub_groups != exp_groups_q[0]) trip_changes++;
            pub_groups = exp_groups_q[0];
          end
          void'(exp_compare_q.pop_front());
          void'(exp_attr_q.pop_front());
          void'(exp_alarms_q.pop_front());
          void'(exp_groups_q.pop_front());
        end
      end
      checks++;
      if (analog_attr !== pub_attr || int'(alarms) != pub_alarms || group_trip !== pub_groups) begin
        errors++;
        $error("results attr %b/%b alarms %0d/%0d groups %h/%h", analog_attr, pub_attr, alarms,
               pub_alarms, group_trip, pub_groups);
      end
      if (agreed_valid) begin
        checks++;
        if (exp_word_q.size() == 0) begin
          errors++;
          $error("unexpected agreed word %0d", agreed.index);
        end else begin
          if (agreed.data !== exp_word_q[0] || int'(agreed.index) != exp_index_q[0]) begin
            errors++;
            $error("agreed word %0d data %h, expected word %0d data %h", agreed.index, agreed.data,
                   exp_index_q[0], exp_word_q[0]);
          end
          void'(exp_word_q.pop_front());
          void'(exp_index_q.pop_front());
        end
        seen_word[agreed.index[6:0]] = agreed.data;
      end
      if (ecc_uncorr) ecc_count++;
    end
  end

  // stimulus helpers
  function automatic analog_entry_t random_entry(int centre);
    analog_entry_t entry;
    entry = '0;
    entry.enable = rand_range(1, 100) <= 85;
    entry.high_trip = 1'($urandom);
    entry.group_en = rand_range(1, 100) <= 70;
    entry.group = 5'($urandom);
    entry.filter = (rand_range(1, 100) <= 80) ? 8'(rand_range(0, 4)) : 8'($urandom);
    entry.band = 16'(rand_range(0, 600));
    entry.hysteresis = (rand_range(1, 100) <= 90) ? 16'(rand_range(0, 400)) : 16'($urandom);
    entry.setpoint = 16'(centre + int'(rand_range(0, 1000)) - 500);
    return entry;
  endfunction

  function automatic logic signed [15:0] clamp16(int value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return 16'(value);
  endfunction

  int centre  [NumAnalog];
  bit drifting[NumAnalog] [NumChan];

  function automatic void new_table();
    for (int p = 0; p < int'(NumAnalog); p++) begin
      centre[p] = int'(rand_range(0, 60000)) - 30000;
      if (rand_range(1, 100) <= 5) centre[p] = (rand_range(0, 1) != 0) ? 32767 : -32768;
      table_mem[p] = random_entry(centre[p]);
    end
  endfunction

  // channels near each centre, a few drifting outside the band for several cycles
  function automatic void new_values();
    int spread;
    analog_entry_t entry;
    for (int p = 0; p < int'(NumAnalog); p++) begin
      centre[p] = centre[p] + int'(rand_range(0, 400)) - 200;
      entry = table_mem[p];
      spread = int'(entry.band);
      for (int c = 0; c < NumChan; c++) begin
        if (rand_range(1, 100) <= 4) drifting[p][c] = !drifting[p][c];
        if (drifting[p][c]) begin
          values[p][c] = clamp16(centre[p] + spread + int'(rand_range(1, 3000)));
        end else begin
          values[p][c] = clamp16(centre[p] + int'(rand_range(0, spread)) - spread / 2);
        end
        if (rand_range(1, 1000) <= 3)
          values[p][c] = (rand_range(0, 1) != 0) ? 16'sh7fff : 16'sh8000;
      end
    end
  endfunction

  function automatic logic [NumChan-1:0] random_set();
    case (rand_range(
        0, 9
    ))
      0: return '0;
      1: return 4'b0001 << rand_range(0, 3);
      2, 3: return ~(4'b0001 << rand_range(0, 3));
      4: return 4'($urandom);
      default: return '1;
    endcase
  endfunction

  function automatic void clear_model();
    for (int p = 0; p < int'(NumAnalog); p++) begin
      model_trip[p] = 0;
      for (int c = 0; c < NumChan; c++) model_count[p][c] = 0;
    end
    pub_attr   = '0;
    pub_alarms = 0;
    pub_groups = '0;
    exp_compare_q.delete();
    exp_attr_q.delete();
    exp_alarms_q.delete();
    exp_groups_q.delete();
    exp_word_q.delete();
    exp_index_q.delete();
  endfunction

  task automatic reset_dut(input int hold);
    rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(negedge clk);
      waited++;
      if (waited > 200) begin
        errors++;
        $error("counter memory not cleared after reset");
        break;
      end
    end
  endtask

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic void set_point(int point, int v0, int v1, int v2, int v3);
    values[point][0] = 16'(v0);
    values[point][1] = 16'(v1);
    values[point][2] = 16'(v2);
    values[point][3] = 16'(v3);
  endfunction

  function automatic analog_entry_t directed_entry(bit high, int setpoint, int hysteresis,
                                                   int group);
    analog_entry_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.high_trip = high;
    entry.group_en = 1'b1;
    entry.group = 5'(group);
    entry.filter = 8'd1;
    entry.band = 16'd100;
    entry.hysteresis = 16'(hysteresis);
    entry.setpoint = 16'(setpoint);
    return entry;
  endfunction

  localparam analog_entry_t Enable = analog_entry_t'(1) << ($bits(analog_entry_t) - 1);

  function automatic analog_entry_t with_filter(analog_entry_t entry, logic [7:0] filter);
    entry.filter = filter;
    return entry;
  endfunction

  function automatic void quiet_table();
    for (int p = 0; p < int'(NumAnalog); p++) begin
      table_mem[p] = '0;
      for (int c = 0; c < NumChan; c++) values[p][c] = '0;
    end
  endfunction

  // two equal full-scale outliers
  task automatic test_outliers();
    quiet_table();
    table_mem[10] = directed_entry(1'b1, 1000, 0, 3);
    set_point(10, 900, 990, 32767, 32767);
    table_mem[11] = directed_entry(1'b0, -1000, 0, 4);
    set_point(11, -32768, -900, -32768, -990);
    run_cycle('1, '1, 0);
    expect_true(seen_word[5] == {16'sh8000, 16'sh7fff}, "full-scale outliers not selected");
    expect_true(group_trip[3] && group_trip[4], "full-scale outliers did not trip");
    expect_true(group_trip == 32'h18, "groups other than 3 and 4 tripped");
    expect_true(alarms == 16'd2, "outlier points not in alarm");
    expect_true(analog_attr == '0, "outlier pair attributed");
  endtask

  // enter at the setpoint, leave only past the hysteresis
  task automatic test_hysteresis();
    int high_seq [10];
    bit high_trip[10];
    int low_seq  [10];
    high_seq  = '{999, 1000, 950, 901, 900, 899, 950, 1000, 32767, -32768};
    high_trip = '{0, 1, 1, 1, 1, 0, 0, 1, 1, 0};
    low_seq   = '{-999, -1000, -950, -901, -900, -899, -950, -1000, -32768, 32767};
    quiet_table();
    table_mem[20] = directed_entry(1'b1, 1000, 100, 7);
    table_mem[21] = directed_entry(1'b0, -1000, 100, 8);
    table_mem[30] = directed_entry(1'b1, -32768, 65535, 9);
    table_mem[31] = directed_entry(1'b0, 32767, 65535, 10);
    for (int i = 0; i < 10; i++) begin
      set_point(20, high_seq[i], high_seq[i], high_seq[i], high_seq[i]);
      set_point(21, low_seq[i], low_seq[i], low_seq[i], low_seq[i]);
      set_point(30, high_seq[i], high_seq[i], high_seq[i], high_seq[i]);
      set_point(31, low_seq[i], low_seq[i], low_seq[i], low_seq[i]);
      run_cycle('1, '1, 0);
      expect_true(group_trip[7] == high_trip[i], $sformatf("high hysteresis step %0d", i));
      expect_true(group_trip[8] == high_trip[i], $sformatf("low hysteresis step %0d", i));
      expect_true(group_trip[9] && group_trip[10], $sformatf("wide hysteresis step %0d", i));
    end

    // no voter holds, disabling clears
    set_point(20, 2000, 2000, 2000, 2000);
    run_cycle('1, '1, 0);
    expect_true(group_trip[7], "high point not tripped");
    set_point(20, 0, 0, 0, 0);
    run_cycle('0, '0, 0);
    expect_true(group_trip[7], "trip not held without a voter");
    table_mem[20] = directed_entry(1'b1, 1000, 100, 7) & ~Enable;
    set_point(20, 2000, 2000, 2000, 2000);
    run_cycle('0, '0, 0);
    expect_true(!group_trip[7], "disabled point kept its trip");
  endtask

  // a filter count of 0 acts as 1, and a lone drifting channel is attributed
  task automatic test_filter();
    quiet_table();
    for (int p = 40; p < 44; p++) begin
      table_mem[p] = directed_entry(1'b1, 20000, 0, 1);
      set_point(p, 100, 100, 100, 100);
    end
    table_mem[40] = with_filter(table_mem[40], 8'd0);
    table_mem[41] = with_filter(table_mem[41], 8'd3);
    table_mem[42] = with_filter(table_mem[42], 8'h12);
    table_mem[43] = table_mem[43] & ~Enable;
    for (int i = 0; i < 4; i++) begin
      set_point(40, 100, 100, 100, 500);
      set_point(41, 100, 100, 100, 500);
      set_point(42, 100, 100, 500, 100);
      set_point(43, 900, 100, 100, 100);
      run_cycle('1, '1, 0);
      expect_true(analog_attr[3], $sformatf("filter 0 step %0d not attributed", i));
      expect_true(analog_attr[2] == (i >= 1), $sformatf("filter 2 step %0d", i));
      expect_true(!analog_attr[0], "disabled point attributed");
    end
    expect_true(alarms == 16'd3, "filtered points not in alarm");

    // two voters raise the alarm but attribute nothing
    run_cycle(4'b1001, 4'b1001, 0);
    expect_true(analog_attr == '0, "attributed with two voters");
    expect_true(alarms == 16'd1, "two-voter alarm missing");
  endtask

  // the counter stops at 15, so a filter of 15 stays in alarm
  task automatic test_saturation();
    quiet_table();
    table_mem[60] = directed_entry(1'b0, -20000, 0, 1);
    table_mem[60] = with_filter(table_mem[60], 8'd15);
    set_point(60, 100, -5000, 100, 100);
    for (int i = 0; i < 18; i++) begin
      run_cycle('1, '1, 0);
      expect_true(analog_attr == ((i >= 14) ? 4'b0010 : 4'b0000), $sformatf("filter 15 step %0d", i
                  ));
    end
  endtask

  // the same address again within the write-back distance
  task automatic test_forwarding();
    quiet_table();
    table_mem[200] = directed_entry(1'b1, 20000, 0, 2);
    table_mem[200] = with_filter(table_mem[200], 8'd5);
    set_point(200, 100, 100, 100, 700);
    addrs_clear();
    for (int a = 0; a < 100 + int'(AnalogBase); a++) addrs_push(a);
    for (int r = 0; r < 4; r++) addrs_push(100 + int'(AnalogBase));
    addrs_push(101 + int'(AnalogBase));
    addrs_push(100 + int'(AnalogBase));
    addrs_push(102 + int'(AnalogBase));
    addrs_push(103 + int'(AnalogBase));
    addrs_push(100 + int'(AnalogBase));
    for (int a = 104 + int'(AnalogBase); a < int'(CyclePayloadWords); a++) addrs_push(a);
    drive_pass(PASS_COMPARE, '1, 0);
    wait_done();
    expect_true(model_count[200][3] == 6, "forwarding model count");
    expect_true(analog_attr[3], "forwarded counts did not reach the filter");
    drive_pass(PASS_COMPARE, '1, 30);
    wait_done();
  endtask

  task automatic test_ecc();
    int previous;
    int waited;
    previous = ecc_count;
    table_error = 1'b1;
    run_cycle('1, '1, 0);
    table_error = 1'b0;
    expect_true(ecc_count == previous + 2 * int'(AnalogWords), "table errors not passed on");

    // Two check bits of one counter word are flipped through the test port in idle time. The
    // data bits are kept, so the counts stay as the model has them, and the next compare
    // pass reads the word once.
    previous = ecc_count;
    @(negedge clk);
    idle   = 1'b1;
    mt_req = 1'b1;
    waited = 0;
    while (!mt_gnt && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    expect_true(mt_gnt, "test port not granted in idle time");
    mt_access = 1'b1;
    mt_addr   = 7'd9;
    @(negedge clk);
    mt_access = 1'b0;
    @(negedge clk);
    mt_wdata = mt_rdata ^ (39'b11 << ery_ecc_pkg::ECC39_DATA_WIDTH);
    mt_access = 1'b1;
    mt_we = 1'b1;
    @(negedge clk);
    mt_access = 1'b0;
    mt_we = 1'b0;
    mt_req = 1'b0;
    idle = 1'b0;
    repeat (2) @(negedge clk);
    expect_true(ecc_count == previous, "counter memory error reported before it was read");
    run_cycle('1, '1, 0);
    expect_true(ecc_count == previous + 1, "counter memory error not passed on");
  endtask

  // A loaded state is the start of the next agreed pass. Inside the hysteresis band a loaded
  // trip holds and a loaded clear stays clear, and the group trip word follows.
  task automatic test_trip_load();
    logic [NumAnalog-1:0] states;
    quiet_table();
    table_mem[20] = directed_entry(1'b1, 1000, 100, 7);
    table_mem[21] = directed_entry(1'b0, -1000, 100, 8);
    set_point(20, 2000, 2000, 2000, 2000);
    set_point(21, -2000, -2000, -2000, -2000);
    run_cycle('1, '1, 0);
    expect_true(trip_states[20] && trip_states[21], "points not tripped before the load");
    expect_true(group_trip[7] && group_trip[8], "groups not tripped before the load");

    // clear point 20, keep point 21, set a disabled point
    states = trip_states;
    states[20] = 1'b0;
    states[200] = 1'b1;
    load_trip_states(states);
    expect_true(group_trip[7] && group_trip[8], "group trip word changed by a load");
    set_point(20, 950, 950, 950, 950);
    set_point(21, -950, -950, -950, -950);
    run_cycle('1, '1, 0);
    expect_true(!trip_states[20] && !group_trip[7], "loaded clear did not hold in the band");
    expect_true(trip_states[21] && group_trip[8], "loaded trip did not hold in the band");
    expect_true(!trip_states[200], "disabled point kept a loaded trip");

    // set point 20 inside the band, and a load with no voter after it holds
    states = trip_states;
    states[20] = 1'b1;
    load_trip_states(states);
    run_cycle('0, '0, 0);
    expect_true(trip_states[20] && group_trip[7], "loaded trip not held without a voter");
    run_cycle('1, '1, 0);
    expect_true(trip_states[20] && group_trip[7], "loaded trip did not hold in the band");
  endtask

  // reset in the middle of a pass, then a pass at once after the memory is cleared
  task automatic test_reset();
    new_table();
    new_values();
    run_cycle('1, '1, 0);
    addrs_clear();
    for (int a = 0; a < 150; a++) addrs_push(a);
    fork
      drive_pass(PASS_COMPARE, '1, 0);
      begin
        repeat (120) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    expect_true(!done && !agreed_valid && group_trip == '0 && analog_attr == '0 && alarms == '0,
                "outputs not cleared in reset");
    reset_dut(1);
    expect_true(!init_done, "memory reported cleared at reset");
    wait_init();
    run_cycle('1, '1, 0);
  endtask

  initial begin : watchdog
    clocks = 0;
    forever begin
      @(posedge clk);
      clocks++;
      if (clocks > WatchdogClocks) begin
        $error("watchdog expired after %0d clocks", clocks);
        $fatal(1, "TEST FAILED");
      end
    end
  end

  initial begin
    seed = Seed;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    done_count = 0;
    ecc_count = 0;
    attr_passes = 0;
    trip_changes = 0;
    table_error = 1'b0;
    idle = 1'b0;
    mt_req = 1'b0;
    mt_access = 1'b0;
    mt_we = 1'b0;
    mt_addr = '0;
    mt_wdata = '0;
    word_valid = 1'b0;
    word = '0;
    compare_set = '0;
    agreed_set = '0;
    trip_load = 1'b0;
    trip_load_state = '0;
    for (int p = 0; p < int'(NumAnalog); p++) begin
      for (int c = 0; c < NumChan; c++) drifting[p][c] = 0;
    end
    clear_model();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    test_outliers();
    test_hysteresis();
    test_filter();
    test_saturation();
    test_forwarding();
    test_ecc();
    test_trip_load();

    new_table();
    for (int cycle = 0; cycle < int'(RandomCycles); cycle++) begin
      logic [NumChan-1:0] compare;
      logic [NumChan-1:0] voting;
      if (rand_range(1, 100) <= 10) begin
        for (int p = 0; p < int'(NumAnalog); p++) begin
          if (rand_range(1, 100) <= 20) table_mem[p] = random_entry(centre[p]);
        end
      end
      new_values();
      compare = random_set();
      voting  = (rand_range(1, 100) <= 70) ? compare : compare & 4'($urandom);
      run_cycle(compare, voting, (cycle % 4 == 3) ? 20 : 0);
    end

    test_reset();

    repeat (4) @(negedge clk);
    expect_true(exp_word_q.size() == 0, "agreed words missing");
    $display("checks %0d, errors %0d, passes %0d, attributed %0d, group changes %0d", checks,
             errors, done_count, attr_passes, trip_changes);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
