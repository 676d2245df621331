module ery_pb_model
  import ery_pkg::*;
  import ery_pb_pkg::*;
(
  input  logic                                clk_ref_i,
  input  logic [NumSides-1:0]                 clk_i,
  input  logic [NumSides-1:0]                 rst_ni,

  // SYNC frames on channel link 0, output frames and pair telegrams of each hub
  input  logic [NumSides-1:0]                 sync_tvalid_i,
  input  logic [NumSides-1:0]                 sync_tready_i,
  input  logic [NumSides-1:0][WordWidth-1:0]  sync_tdata_i,
  input  logic [NumSides-1:0]                 sync_tlast_i,
  input  logic [NumSides-1:0]                 om_tvalid_i,
  input  logic [NumSides-1:0]                 om_tready_i,
  input  logic [NumSides-1:0][WordWidth-1:0]  om_tdata_i,
  input  logic [NumSides-1:0]                 om_tlast_i,
  input  logic [NumSides-1:0]                 pair_tvalid_i,
  input  logic [NumSides-1:0]                 pair_tready_i,
  input  logic [NumSides-1:0][WordWidth-1:0]  pair_tdata_i,
  input  logic [NumSides-1:0]                 pair_tlast_i,

  // the plant as the output module drives it
  input  logic [NumOutputs-1:0]               plant_i,
  input  logic                                plant_enable_i,
  input  logic                                following_i,
  input  logic                                followed_side_i,
  input  logic                                acted_i,
  input  logic                                acted_trip_i,
  input  logic [31:0]                         acted_cycle_i,
  input  logic [NumOutputs-1:0]               acted_image_i,
  input  logic                                hold_expired_i
);

  localparam int unsigned MaxExpected = 8;

  typedef struct packed {
    logic [1:0]  role;
    logic [15:0] epoch;
  } role_epoch_t;

  // roles and epochs: the one seen last and the ones still to come, in order
  role_epoch_t current[NumSides] = '{default: '0};
  role_epoch_t expected[NumSides][MaxExpected];
  int unsigned expected_count[NumSides] = '{default: 0};
  int unsigned highest_epoch[NumSides] = '{default: 0};
  longint unsigned sync_clock[NumSides] = '{default: 0};
  int unsigned sync_cycle[NumSides] = '{default: 0};
  bit sync_tripped[NumSides] = '{default: 1'b0};
  int unsigned syncs[NumSides] = '{default: 0};
  int unsigned telegrams[NumSides][4] = '{default: '{default: 0}};

  // plant
  bit plant_tripped = 1'b1;
  logic [NumOutputs-1:0] plant_before = '0;
  bit enable_before = 1'b0;
  int unsigned last_cycle = 0;
  int unsigned frames_checked = 0;

  // expectations set by the tests

  function automatic void expect_next(int unsigned side, pair_role_e role, int unsigned epoch);
    if (expected_count[side] == MaxExpected) begin
      pb_fail("model: too many expected roles");
      return;
    end
    expected[side][expected_count[side]] = {role, 16'(epoch)};
    expected_count[side]++;
  endfunction

  function automatic bit reached(int unsigned side);
    return expected_count[side] == 0;
  endfunction

  function automatic pair_role_e role_of(int unsigned side);
    return pair_role_e'(current[side].role);
  endfunction

  function automatic int unsigned epoch_of(int unsigned side);
    return current[side].epoch;
  endfunction

  // a trip expected on the followed hub keeps the plant de-energized until acknowledged
  function automatic void release_plant();
    plant_tripped = 1'b0;
  endfunction

  function automatic string show(role_epoch_t value);
    return $sformatf("%s/%0d", role_name(value.role), value.epoch);
  endfunction

  // role and epoch of a SYNC frame, against the claim rules and the expected sequence
  function automatic void take_sync(int unsigned side, logic [31:0] word2, logic [31:0] status,
                                    logic [31:0] cycle);
    role_epoch_t seen;
    int unsigned other;
    seen.role = word2[25:24];
    seen.epoch = status[31:16];
    other = 1 - side;
    syncs[side]++;
    sync_clock[side] = ref_clock;
    sync_cycle[side] = cycle;
    sync_tripped[side] = status[3];

    if (seen.role == ROLE_ALONE && (seen.epoch != 0 || word2[26])) begin
      pb_fail($sformatf("side %s: ALONE SYNC with epoch %0d side bit %0b", side_name(side),
                        seen.epoch, word2[26]));
    end
    if (seen.role != ROLE_ALONE && word2[26] != side_strap[side]) begin
      pb_fail($sformatf("side %s: SYNC shows side bit %0b", side_name(side), word2[26]));
    end
    if (seen.role == ROLE_PRIMARY &&
        (seen.epoch == 0 || !epoch_of_side(side_strap[side], seen.epoch))) begin
      pb_fail($sformatf("side %s: PRIMARY with epoch %0d of the other side", side_name(side),
                        seen.epoch));
    end
    if (seen.role != ROLE_ALONE && seen.epoch < highest_epoch[side]) begin
      pb_fail($sformatf("side %s: epoch fell from %0d to %0d", side_name(side),
                        highest_epoch[side], seen.epoch));
    end
    if (seen.epoch > highest_epoch[side]) highest_epoch[side] = seen.epoch;

    // Two claims of one epoch never, two PRIMARY claims of one cycle only during a split. The
    // ticks of the two hubs differ by a few clocks, so a claim is compared with the other
    // hub's SYNC of the same cycle or a later one.
    if (seen.role == ROLE_PRIMARY && current[other].role == ROLE_PRIMARY &&
        sync_cycle[other] >= cycle && ref_clock < sync_clock[other] + 2 * core_words[CorePeriod]) begin
      // hubs strapped to one side can claim one epoch, and the test expects that
      if (seen.epoch == current[other].epoch) begin
        if (side_strap[side] != side_strap[other]) begin
          pb_fail($sformatf("both sides claim PRIMARY with epoch %0d", seen.epoch));
        end
      end else if (!split_allowed) begin
        pb_fail($sformatf("two PRIMARY claims, A %s and B %s",
                          show(side == SideA ? seen : current[other]),
                          show(side == SideA ? current[other] : seen)));
      end
    end

    if (seen != current[side]) begin
      int match;
      match = -1;
      for (int i = 0; i < expected_count[side] && match < 0; i++) begin
        if (expected[side][i] == seen) match = i;
      end
      if (match < 0) begin
        pb_fail($sformatf("side %s: SYNC of cycle %0d shows %s after %s, expected %s",
                          side_name(side), cycle, show(seen), show(current[side]),
                          expected_count[side] ? show(expected[side][0]) : "no change"));
      end else begin
        for (int i = 0; i + match + 1 < expected_count[side]; i++) begin
          expected[side][i] = expected[side][i+match+1];
        end
        expected_count[side] -= match + 1;
      end
      $display("%0d: side %s %s from cycle %0d", ref_clock, side_name(side), show(seen), cycle);
      current[side] = seen;
    end
  endfunction

  // output frames claim PRIMARY only once the SYNC frames do, with the same epoch
  function automatic void take_output(int unsigned side, logic [31:0] word2, logic [31:0] flags);
    if (word2[25:24] == ROLE_PRIMARY &&
        (current[side].role != ROLE_PRIMARY || current[side].epoch != flags[31:16])) begin
      pb_fail($sformatf("side %s: output frame claims PRIMARY/%0d while its SYNC shows %s",
                        side_name(side), flags[31:16], show(current[side])));
    end
  endfunction

  function automatic void take_telegram(int unsigned side, logic [31:0] header);
    logic [1:0] role;
    int unsigned kind;
    role = header[7:6];
    kind = header[31:24] - TgDecision;
    if (kind < 4) telegrams[side][kind]++;
    if (header[5] != side_strap[side]) pb_fail($sformatf("side %s: telegram with side bit %0b", side_name(side), header[5]));
    if ((header[31:24] == TgDecision || header[31:24] == TgTrip) && role != ROLE_PRIMARY) begin
      pb_fail($sformatf("side %s: telegram %02h sent as %s", side_name(side), header[31:24], role_name(role)));
    end
    if (header[31:24] == TgStatus && role != ROLE_STANDBY) begin
      pb_fail($sformatf("side %s: status telegram sent as %s", side_name(side), role_name(role)));
    end
    if (role == ROLE_PRIMARY && !epoch_of_side(side_strap[side], header[23:8])) begin
      pb_fail($sformatf("side %s: PRIMARY telegram with epoch %0d", side_name(side), header[23:8]));
    end
  endfunction

  for (genvar s = 0; s < NumSides; s++) begin : g_side
    logic [31:0] sync_words[HeaderWords+1];
    int unsigned sync_size = 0;
    logic [31:0] om_words[HeaderWords+1];
    int unsigned om_size = 0;
    bit pair_first = 1'b0;

    always @(posedge clk_i[s]) begin
      if (!rst_ni[s]) begin
        sync_size = 0;
        om_size = 0;
        pair_first = 1'b0;
      end else if (sync_tvalid_i[s] && sync_tready_i[s]) begin
        if (sync_size <= HeaderWords) sync_words[sync_size] = sync_tdata_i[s];
        sync_size++;
        if (sync_tlast_i[s]) begin
          if (sync_size == SyncWords && sync_words[0][31:24] == FT_SYNC) begin
            take_sync(s, sync_words[2], sync_words[HeaderWords], sync_words[1]);
          end
          sync_size = 0;
        end
      end
      if (rst_ni[s] && om_tvalid_i[s] && om_tready_i[s]) begin
        if (om_size <= HeaderWords) om_words[om_size] = om_tdata_i[s];
        om_size++;
        if (om_tlast_i[s]) begin
          if (om_size == OutWords) take_output(s, om_words[2], om_words[HeaderWords]);
          om_size = 0;
        end
      end
      if (rst_ni[s] && pair_tvalid_i[s] && pair_tready_i[s]) begin
        if (!pair_first) take_telegram(s, pair_tdata_i[s]);
        pair_first = !pair_tlast_i[s];
      end
    end
  end

  // followed outputs, every clock
  always @(posedge clk_ref_i) begin
    if (acted_i) begin
      frames_checked++;
      if (acted_trip_i) begin
        if (!trip_allowed) pb_fail($sformatf("followed hub sent a trip frame in cycle %0d", acted_cycle_i));
        plant_tripped = 1'b1;
      end else begin
        if (acted_image_i != demand_image(acted_cycle_i)) begin
          pb_fail($sformatf("followed side %s: output image of cycle %0d differs from the demand",
                            side_name(followed_side_i), acted_cycle_i));
        end
        if (acted_cycle_i <= last_cycle) begin
          pb_fail($sformatf("followed side %s: cycle %0d after %0d", side_name(followed_side_i),
                            acted_cycle_i, last_cycle));
        end
        last_cycle = acted_cycle_i;
      end
    end
    if (hold_expired_i && !hold_allowed) pb_fail("output module lost its hub for the hold time");
    if (enable_before && !plant_enable_i) begin
      if (!trip_allowed && !hold_allowed) pb_fail("outputs de-energized by the enable pair without a trip");
      if (trip_allowed) plant_tripped = 1'b1;
    end
    if (plant_tripped && plant_enable_i && plant_i != '0) begin
      pb_fail("trip lost: outputs energized again before the acknowledge");
      plant_tripped = 1'b0;
    end
    if (plant_i != plant_before && !acted_i && plant_enable_i == enable_before) begin
      pb_fail("outputs changed without a frame of the followed hub");
    end
    plant_before = plant_i;
    enable_before = plant_enable_i;
  end

endmodule
