module ery_pb_om
  import ery_pkg::*;
  import ery_pb_pkg::*;
(
  input  logic                                clk_ref_i,
  input  logic [NumSides-1:0]                 clk_i,

  // output frames of each hub
  input  logic [NumSides-1:0]                 tx_tvalid_i,
  output logic [NumSides-1:0]                 tx_tready_o,
  input  logic [NumSides-1:0][WordWidth-1:0]  tx_tdata_i,
  input  logic [NumSides-1:0]                 tx_tlast_i,

  // readback frames to each hub
  output logic [NumSides-1:0]                 rx_tvalid_o,
  input  logic [NumSides-1:0]                 rx_tready_i,
  output logic [NumSides-1:0][WordWidth-1:0]  rx_tdata_o,
  output logic [NumSides-1:0]                 rx_tlast_o,

  // enable pair of each hub
  input  logic [NumSides-1:0]                 enable_i,
  input  logic [NumSides-1:0]                 enable_n_i,

  // the plant as the module drives it
  output logic [NumOutputs-1:0]               plant_o,
  output logic                                plant_enable_o,
  output logic                                following_o,
  output logic                                followed_side_o,
  output logic                                acted_o,
  output logic                                acted_trip_o,
  output logic [31:0]                         acted_cycle_o,
  output logic [NumOutputs-1:0]               acted_image_o,
  output logic                                hold_expired_o
);

  localparam int unsigned AnswerClocks = 16;
  localparam int unsigned StaleClocks = 20_000;
  localparam int unsigned RxMaxWords = 64;

  typedef struct packed {
    logic [1:0]             role;
    logic [15:0]            epoch;
    logic [31:0]            cycle;
    logic                   trip;
    logic                   pulse;
    logic [NumOutputs-1:0]  image;
    int unsigned            count;
  } frame_seen_t;

  typedef struct packed {
    logic [31:0]     cycle;
    logic            trip;
    logic            pulse;
    longint unsigned due;
  } answer_t;

  frame_seen_t latest[NumSides] = '{default: '0};
  int unsigned taken_count[NumSides] = '{default: 0};
  logic [NumOutputs-1:0] applied = '0;
  bit energized = 1'b0;
  bit holding = 1'b0;
  longint unsigned last_acted = 0;
  bit acted_before = 1'b0;

  // hold time, set from the takeover time of the configuration in force
  longint unsigned hold_clocks = 0;

  // takeovers as the module saw them
  int unsigned takeovers = 0;
  longint unsigned takeover_clocks = 0;
  longint unsigned takeover_max = 0;
  int unsigned frames_acted[NumSides] = '{default: 0};

  initial begin
    tx_tready_o = '1;
    rx_tvalid_o = '0;
    rx_tdata_o = '0;
    rx_tlast_o = '0;
    plant_o <= '0;
    plant_enable_o <= 1'b0;
    following_o <= 1'b0;
    followed_side_o <= 1'b0;
    acted_o <= 1'b0;
    acted_trip_o <= 1'b0;
    acted_cycle_o <= '0;
    acted_image_o <= '0;
    hold_expired_o <= 1'b0;
  end

  for (genvar s = 0; s < NumSides; s++) begin : g_side
    logic [31:0] words[RxMaxWords];
    int unsigned size = 0;
    int unsigned rb_seq = 0;
    answer_t answers[$];
    logic [31:0] frame[ReadbackWords];

    // output frames; a cut frame has the wrong length and is discarded
    always @(posedge clk_i[s]) begin
      if (tx_tvalid_i[s] && tx_tready_o[s]) begin
        if (size < RxMaxWords) words[size] = tx_tdata_i[s];
        size++;
        if (tx_tlast_i[s]) begin
          if (size == OutWords && words[0][31:16] == {FT_OUTPUT, 8'h00} &&
              words[2][15:0] == OutPayloadWords) begin
            logic [31:0] crc;
            answer_t answer;
            crc = '1;
            for (int i = 0; i < OutWords - 1; i++) crc = crc32c_next(crc, words[i]);
            if (~crc == words[OutWords-1]) begin
              latest[s].role = words[2][25:24];
              latest[s].epoch = words[HeaderWords][31:16];
              latest[s].cycle = words[1];
              latest[s].trip = words[HeaderWords][0];
              latest[s].pulse = words[HeaderWords][1];
              for (int w = 0; w < DemandWords; w++) latest[s].image[32*w+:32] = words[HeaderWords+2+w];
              latest[s].count++;
              answer.cycle = words[1];
              answer.trip = words[HeaderWords][0];
              answer.pulse = words[HeaderWords][1];
              answer.due = ref_clock + AnswerClocks;
              answers.push_back(answer);
            end
          end
          size = 0;
        end
      end
    end

    // readback with the outputs as measured after the frame was acted on
    initial begin
      answer_t answer;
      logic [31:0] crc;
      forever begin
        @(posedge clk_i[s]);
        if (answers.size() == 0 || answers[0].due > ref_clock) continue;
        answer = answers.pop_front();
        if (ref_clock > answer.due + StaleClocks) continue;
        frame[0] = {FT_READBACK, 8'h00, 16'(rb_seq)};
        frame[1] = answer.cycle;
        frame[2] = OutPayloadWords;
        frame[HeaderWords] = {29'b0, answer.pulse && following_o && followed_side_o == s,
                              answer.pulse && following_o && followed_side_o == s, answer.trip};
        frame[HeaderWords+1] = '0;
        for (int w = 0; w < DemandWords; w++) frame[HeaderWords+2+w] = plant_o[32*w+:32];
        crc = '1;
        for (int i = 0; i < ReadbackWords - 1; i++) crc = crc32c_next(crc, frame[i]);
        frame[ReadbackWords-1] = ~crc;
        rb_seq++;
        for (int i = 0; i < ReadbackWords; i++) begin
          rx_tvalid_o[s] <= 1'b1;
          rx_tdata_o[s] <= frame[i];
          rx_tlast_o[s] <= (i == ReadbackWords - 1);
          do @(posedge clk_i[s]); while (!rx_tready_i[s]);
        end
        rx_tvalid_o[s] <= 1'b0;
        rx_tlast_o[s] <= 1'b0;
      end
    end
  end

  // state of the module; the ports show it from the next reference clock
  bit following = 1'b0;
  int unsigned followed = SideA;
  bit acted = 1'b0;
  bit hold_expired = 1'b0;

  function automatic void act(int unsigned side);
    if (acted_before && (!following || followed != side)) begin
      takeovers++;
      takeover_clocks = ref_clock - last_acted;
      if (takeover_clocks > takeover_max) takeover_max = takeover_clocks;
      $display("%0d: output module follows side %s (%s epoch %0d) after %0d clocks", ref_clock,
               side_name(side), role_name(latest[side].role), latest[side].epoch, takeover_clocks);
    end
    following = 1'b1;
    followed = side;
    holding = 1'b0;
    applied = latest[side].trip ? '0 : latest[side].image;
    last_acted = ref_clock;
    acted_before = 1'b1;
    frames_acted[side]++;
    acted = 1'b1;
    acted_trip_o <= latest[side].trip;
    acted_cycle_o <= latest[side].cycle;
    acted_image_o <= latest[side].image;
  endfunction

  // which hub to follow, and the hold after a loss
  always @(posedge clk_ref_i) begin
    bit fresh[NumSides];
    acted = 1'b0;
    hold_expired = 1'b0;
    for (int s = 0; s < NumSides; s++) begin
      fresh[s] = latest[s].count != taken_count[s];
      taken_count[s] = latest[s].count;
    end

    // the followed hub stops claiming PRIMARY or shows a broken enable pair
    if (following) begin
      if ((fresh[followed] && latest[followed].role != ROLE_PRIMARY) ||
          enable_i[followed] == enable_n_i[followed]) begin
        following = 1'b0;
        holding = 1'b1;
      end
    end

    // PRIMARY claims, the highest epoch wins
    for (int s = 0; s < NumSides; s++) begin
      if (fresh[s] && latest[s].role == ROLE_PRIMARY) begin
        if (!following || s == followed || latest[s].epoch > latest[followed].epoch ||
            latest[followed].role != ROLE_PRIMARY) begin
          act(s);
        end
      end
    end

    if ((following || holding) && ref_clock > last_acted + hold_clocks) begin
      $display("%0d: output module hold time expired, de-energized", ref_clock);
      following = 1'b0;
      holding = 1'b0;
      applied = '0;
      energized = 1'b0;
      hold_expired = 1'b1;
    end

    if (following) energized = enable_i[followed] && !enable_n_i[followed];
    following_o <= following;
    followed_side_o <= 1'(followed);
    acted_o <= acted;
    hold_expired_o <= hold_expired;
    plant_enable_o <= energized;
    plant_o <= energized ? applied : '0;
  end

endmodule
