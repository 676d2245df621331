module ery_pb_chan
  import ery_pkg::*;
  import ery_pb_pkg::*;
#(
  parameter int unsigned Chan = 0
) (
  input  logic                                clk_ref_i,
  input  logic [NumSides-1:0]                 clk_i,

  // channel to each hub
  output logic [NumSides-1:0]                 tx_tvalid_o,
  input  logic [NumSides-1:0]                 tx_tready_i,
  output logic [NumSides-1:0][WordWidth-1:0]  tx_tdata_o,
  output logic [NumSides-1:0]                 tx_tlast_o,

  // each hub to channel
  input  logic [NumSides-1:0]                 rx_tvalid_i,
  output logic [NumSides-1:0]                 rx_tready_o,
  input  logic [NumSides-1:0][WordWidth-1:0]  rx_tdata_i,
  input  logic [NumSides-1:0]                 rx_tlast_i
);

  // Locked hubs send the SYNC frames of one tick within this many clocks of each other. The
  // cycle frame goes out SendClocks after the SYNC frame it follows, once the window is open.
  localparam int unsigned DecideClocks = 1600;
  localparam int unsigned SendClocks = 3000;
  localparam int unsigned StaleClocks = 20_000;
  localparam int unsigned RxMaxWords = 512;

  typedef struct packed {
    int unsigned     cycle;
    logic [1:0]      role;
    logic [15:0]     epoch;
    longint unsigned arrival;
    int unsigned     count;
  } sync_seen_t;

  sync_seen_t seen[NumSides] = '{default: '0};
  int unsigned taken_count[NumSides] = '{default: 0};
  bit deciding = 1'b0;
  longint unsigned decide_at = 0;
  int unsigned last_cycle = 0;
  int unsigned followed_side = SideA;
  logic [1:0] followed_role = '0;
  logic [15:0] followed_epoch = '0;
  longint unsigned followed_arrival = 0;

  // frame content, the same to both hubs but for the link sequence number
  logic [31:0] payload[CyclePayloadWords];
  int unsigned payload_cycle = 0;
  longint unsigned payload_due = 0;
  int unsigned payload_count = 0;

  // frames of cycles from..to sent to one hub with a payload bit flipped, 0 for none
  int unsigned corrupt_from[NumSides] = '{default: 0};
  int unsigned corrupt_to[NumSides] = '{default: 0};

  bit verbose;

  initial begin
    verbose = $test$plusargs("verbose");
    rx_tready_o = '1;
    tx_tvalid_o = '0;
    tx_tdata_o = '0;
    tx_tlast_o = '0;
  end

  for (genvar s = 0; s < NumSides; s++) begin : g_side
    logic [31:0] words[RxMaxWords];
    int unsigned size = 0;
    int unsigned seq = 0;
    int unsigned sent_count = 0;
    logic [31:0] frame[CycleFrameWords];

    // SYNC frames
    always @(posedge clk_i[s]) begin
      if (rx_tvalid_i[s] && rx_tready_o[s]) begin
        if (size < RxMaxWords) words[size] = rx_tdata_i[s];
        size++;
        if (rx_tlast_i[s]) begin
          if (verbose && Chan == 0 && words[0][31:24] != FT_SYNC) begin
            $display("%0d: side %s frame type %02h of %0d words", ref_clock, side_name(s),
                     words[0][31:24], size);
          end
          if (size == SyncWords && words[0][31:24] == FT_SYNC) begin
            logic [31:0] crc;
            crc = '1;
            for (int i = 0; i < SyncWords - 1; i++) crc = crc32c_next(crc, words[i]);
            if (~crc == words[SyncWords-1]) begin
              seen[s].cycle = words[1];
              seen[s].role = words[2][25:24];
              seen[s].epoch = words[HeaderWords][31:16];
              seen[s].arrival = ref_clock;
              seen[s].count++;
              if (verbose && Chan == 0) begin
                $display("%0d: side %s SYNC of cycle %0d, %s/%0d", ref_clock, side_name(s),
                         words[1], role_name(words[2][25:24]), words[HeaderWords][31:16]);
              end
            end
          end
          size = 0;
        end
      end
    end

    // cycle frames; one that a stopped clock held back past its window is dropped
    initial begin
      forever begin
        @(posedge clk_i[s]);
        if (sent_count == payload_count || ref_clock < payload_due) continue;
        sent_count = payload_count;
        if (ref_clock > payload_due + StaleClocks) continue;
        if (payload_cycle >= drop_from[s][Chan] && payload_cycle <= drop_to[s][Chan]) continue;
        begin
          logic [31:0] crc;
          frame[0] = {FT_CYCLE, 8'(Chan), 16'(seq)};
          frame[1] = payload_cycle;
          frame[2] = CyclePayloadWords;
          for (int i = 0; i < CyclePayloadWords; i++) frame[HeaderWords+i] = payload[i];
          crc = '1;
          for (int i = 0; i < CycleFrameWords - 1; i++) crc = crc32c_next(crc, frame[i]);
          frame[CycleFrameWords-1] = ~crc;
          if (corrupt_from[s] != 0 && payload_cycle >= corrupt_from[s] && payload_cycle <= corrupt_to[s]) begin
            frame[HeaderWords+InputBase] ^= 32'h0000_0100;
          end
        end
        seq++;
        for (int i = 0; i < CycleFrameWords; i++) begin
          tx_tvalid_o[s] <= 1'b1;
          tx_tdata_o[s] <= frame[i];
          tx_tlast_o[s] <= (i == CycleFrameWords - 1);
          do @(posedge clk_i[s]); while (!tx_tready_i[s]);
        end
        tx_tvalid_o[s] <= 1'b0;
        tx_tlast_o[s] <= 1'b0;
      end
    end
  end

  // rank of a SYNC frame: PRIMARY claims by epoch, then the others by epoch
  function automatic longint rank(int unsigned side);
    longint base;
    base = (seen[side].role == 2'd1) ? 64'h1_0000_0000 : 0;
    return base + 2 * longint'(seen[side].epoch) + (side == SideA ? 1 : 0);
  endfunction

  // a PRIMARY claim at or above the followed epoch is taken as soon as its window closes
  function automatic bit preferred(int unsigned side);
    return seen[side].role == ROLE_PRIMARY && seen[side].epoch >= followed_epoch;
  endfunction

  // Which SYNC frame to follow this cycle. A hub whose ticks are not yet locked can send its
  // SYNC frame thousands of clocks before the primary's, so any other frame waits for a PRIMARY
  // claim until the followed hub's next SYNC frame is overdue by the window, and the cycle
  // frame is timed from the frame that is followed, never from an earlier one.
  always @(posedge clk_ref_i) begin
    bit fresh;
    bit claim;
    longint unsigned claim_at;
    longint unsigned standby_deadline;
    fresh = 1'b0;
    claim = 1'b0;
    claim_at = 0;
    for (int s = 0; s < NumSides; s++) begin
      if (seen[s].count != taken_count[s] && seen[s].cycle > last_cycle) begin
        fresh = 1'b1;
        if (preferred(s) && (!claim || seen[s].arrival < claim_at)) begin
          claim = 1'b1;
          claim_at = seen[s].arrival;
        end
      end
    end
    if (!fresh) for (int s = 0; s < NumSides; s++) taken_count[s] = seen[s].count;
    if (fresh && !deciding) begin
      deciding = 1'b1;
      decide_at = ref_clock + DecideClocks;
    end
    standby_deadline = followed_arrival + core_words[CorePeriod] + DecideClocks;
    if (deciding && (claim ? ref_clock >= claim_at + DecideClocks :
                             ref_clock >= decide_at && ref_clock >= standby_deadline)) begin
      int best;
      deciding = 1'b0;
      best = -1;
      for (int s = 0; s < NumSides; s++) begin
        if (seen[s].count != taken_count[s] && seen[s].cycle > last_cycle &&
            (best < 0 || rank(s) > rank(best))) best = s;
      end
      for (int s = 0; s < NumSides; s++) taken_count[s] = seen[s].count;
      last_cycle = seen[best].cycle;
      followed_side = best;
      followed_role = seen[best].role;
      followed_epoch = seen[best].epoch;
      followed_arrival = seen[best].arrival;
      build(last_cycle, seen[best].arrival + SendClocks + 250 * Chan);
      if (verbose && Chan == 0) begin
        $display("%0d: channels follow side %s (%s/%0d) in cycle %0d", ref_clock, side_name(best),
                 role_name(seen[best].role), seen[best].epoch, last_cycle);
      end
    end
  end

  function automatic void build(int unsigned cycle, longint unsigned due);
    logic [63:0] hash;
    for (int w = 0; w < DemandWords; w++) payload[DemandBase+w] = demand_word(cycle, w);
    for (int w = 0; w < InputWords; w++) payload[InputBase+w] = 32'h5A5A_0000 ^ (w * 32'h0101_0011);
    for (int w = 0; w < AnalogWords; w++) payload[AnalogBase+w] = 32'h0100_0100;
    hash = {32'(cycle * 32'h2545_F491), 32'(cycle ^ 32'hC0DE_0000)};
    payload[HashBase] = hash[31:0];
    payload[HashBase+1] = hash[63:32];
    payload_cycle = cycle;
    payload_due = due;
    payload_count++;
  endfunction

endmodule
