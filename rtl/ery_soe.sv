`include "ery_assert.svh"

module ery_soe
  import ery_pkg::*;
  import ery_ecc_pkg::*;
#(
    localparam int unsigned RingAddrWidth = $clog2(SoeDepth),
    localparam int unsigned RingRawWidth  = ECC72_WIDTH
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic       [NumEventSources-1:0] event_valid_i,
    input  event_req_t [NumEventSources-1:0] event_i,
    input  logic       [               19:0] usec_i,
    input  logic       [               31:0] sec_i,
    input  logic       [               31:0] posttrip_records_i,
    input  logic                             no_voter_i,
    input  win_req_t                         win_req_i,
    output win_rsp_t                         win_rsp_o,
    output logic                             irq_frozen_o,
    output logic                             irq_lost_o,
    output logic                             init_done_o,
    output logic                             ecc_uncorr_o,
    input  logic                             mt_req_i,
    output logic                             mt_gnt_o,
    input  logic                             mt_access_i,
    input  logic                             mt_we_i,
    input  logic       [  RingAddrWidth-1:0] mt_addr_i,
    input  logic       [   RingRawWidth-1:0] mt_wdata_i,
    output logic       [   RingRawWidth-1:0] mt_rdata_o
);

  // fifo geometry
  localparam int unsigned FifoBanks = 2 ** $clog2(NumEventSources + 1);
  localparam int unsigned BankDepth = SoeFifoDepth / FifoBanks;
  localparam int unsigned BankSelWidth = $clog2(FifoBanks);
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned FifoPtrWidth = $clog2(SoeFifoDepth);
  localparam int unsigned FifoCountWidth = FifoPtrWidth + 1;
  localparam int unsigned SlotCountWidth = $clog2(NumEventSources + 2);

  // ring and read-ahead
  localparam int unsigned UnreadWidth = RingAddrWidth + 1;
  localparam int unsigned AheadDepth = 4;
  localparam int unsigned AheadCountWidth = $clog2(AheadDepth + 1);

  // window registers
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegStatus = 1;
  localparam int unsigned RegDataLo = 2;
  localparam int unsigned RegDataHi = 3;
  localparam int unsigned RegDropped = 4;
  localparam int unsigned RegOverwritten = 5;
  localparam int unsigned RegEcc = 6;
  localparam int unsigned CtrlUnfreeze = 0;
  localparam int unsigned CtrlDiscard = 1;

  typedef struct packed {
    event_t record;
    logic   corrected;
    logic   uncorrectable;
  } ahead_t;

  function automatic logic [31:0] add_sat32(logic [31:0] value, logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // intake

  logic   [NumEventSources-1:0]                     event_valid;
  logic                                             frozen_q;
  logic                                             armed_q;
  logic   [ FifoCountWidth-1:0]                     fifo_count_q;
  logic   [ FifoCountWidth-1:0]                     fifo_count_d;
  logic   [ FifoCountWidth-1:0]                     fifo_free;
  logic   [   FifoPtrWidth-1:0]                     fifo_wr_q;
  logic   [   FifoPtrWidth-1:0]                     fifo_rd_q;
  logic                                             marked_valid_q;
  logic   [               31:0]                     marked_sec_q;

  logic                                             marker_due;
  logic                                             push_marker;
  logic   [ FifoCountWidth-1:0]                     room;
  logic   [NumEventSources-1:0]                     take;
  logic   [NumEventSources-1:0][SlotCountWidth-1:0] slot_of;
  logic   [ SlotCountWidth-1:0]                     push_count;
  logic   [ SlotCountWidth-1:0]                     offered_count;
  logic   [ SlotCountWidth-1:0]                     intake_drop;
  event_t                                           marker_record;
  event_t [NumEventSources-1:0]                     source_record;

  assign fifo_free = FifoCountWidth'(SoeFifoDepth) - fifo_count_q;
  assign marker_due = (|event_valid) && !frozen_q && (!marked_valid_q || sec_i != marked_sec_q);
  assign push_marker = marker_due && fifo_free >= FifoCountWidth'(2);

  assign marker_record.etype = EV_SECOND;
  assign marker_record.aux = '0;
  assign marker_record.usec = usec_i;
  assign marker_record.data = sec_i;

  // reset causes
  // A trip record that holds only the causes latched by reset is left out, so the ring is not
  // armed at power-up. TC_NO_VOTER counts as such until the first channel has voted.
  logic                     voted_q;
  logic [NumTripCauses-1:0] reset_causes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      voted_q <= 1'b0;
    end else if (!no_voter_i) begin
      voted_q <= 1'b1;
    end
  end

  always_comb begin
    reset_causes              = '0;
    reset_causes[TC_RESET]    = 1'b1;
    reset_causes[TC_NO_VOTER] = !voted_q;
  end

  for (genvar s = 0; s < NumEventSources; s++) begin : g_offer
    logic reset_trip;

    assign reset_trip = event_i[s].etype == EV_TRIP &&
        (event_i[s].data[NumTripCauses-1:0] & ~reset_causes) == '0;
    assign event_valid[s] = event_valid_i[s] && !reset_trip;
  end

  for (genvar s = 0; s < NumEventSources; s++) begin : g_source_record
    assign source_record[s].etype = event_i[s].etype;
    assign source_record[s].aux   = event_i[s].aux;
    assign source_record[s].usec  = usec_i;
    assign source_record[s].data  = event_i[s].data;
  end

  // A marker is pushed only together with the event that needs it, so a full fifo never holds
  // a marker whose event was lost.
  always_comb begin
    logic [SlotCountWidth-1:0] rank;
    if (frozen_q || (marker_due && !push_marker)) begin
      room = '0;
    end else begin
      room = fifo_free;
    end
    rank          = SlotCountWidth'(push_marker);
    push_count    = SlotCountWidth'(push_marker);
    offered_count = '0;
    for (int s = 0; s < NumEventSources; s++) begin
      slot_of[s] = rank;
      take[s]    = event_valid[s] && (FifoCountWidth'(rank) < room);
      if (event_valid[s]) begin
        rank          = rank + 1'b1;
        offered_count = offered_count + 1'b1;
      end
      if (take[s]) begin
        push_count = push_count + 1'b1;
      end
    end
    intake_drop = offered_count - (push_count - SlotCountWidth'(push_marker));
  end

  // Slot r of a clock goes to bank (write pointer + r) mod FifoBanks, so the entries of one
  // clock, every source and a marker, land in different banks and each bank needs one write
  // port.
  logic   [FifoBanks-1:0]                    bank_we;
  logic   [FifoBanks-1:0][BankAddrWidth-1:0] bank_addr;
  event_t [FifoBanks-1:0]                    bank_wdata;

  always_comb begin
    for (int b = 0; b < FifoBanks; b++) begin
      logic [BankSelWidth-1:0] slot;
      slot          = BankSelWidth'(b) - fifo_wr_q[BankSelWidth-1:0];
      bank_we[b]    = SlotCountWidth'(slot) < push_count;
      bank_addr[b]  = BankAddrWidth'((fifo_wr_q + FifoPtrWidth'(slot)) >> BankSelWidth);
      bank_wdata[b] = '0;
      if (push_marker && slot == '0) begin
        bank_wdata[b] = marker_record;
      end
      for (int s = 0; s < NumEventSources; s++) begin
        if (take[s] && slot_of[s] == SlotCountWidth'(slot)) begin
          bank_wdata[b] = bank_wdata[b] | source_record[s];
        end
      end
    end
  end

  // fifo storage, one array per bank so that each stays in flops; control state alone is reset
  event_t [FifoBanks-1:0] bank_head;

  for (genvar b = 0; b < FifoBanks; b++) begin : g_bank
    event_t bank_q[BankDepth];

    always_ff @(posedge clk_i) begin
      if (bank_we[b]) begin
        bank_q[bank_addr[b]] <= bank_wdata[b];
      end
    end

    assign bank_head[b] = bank_q[fifo_rd_q[FifoPtrWidth-1:BankSelWidth]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_valid_q <= 1'b0;
      marked_sec_q   <= '0;
    end else if (push_marker) begin
      marked_valid_q <= 1'b1;
      marked_sec_q   <= sec_i;
    end
  end

  // ring writer

  logic                       init_done;
  logic                       gnt;
  logic                       gnt_next;
  logic                       port_own;
  logic   [RingAddrWidth-1:0] ring_wr_q;
  logic   [  UnreadWidth-1:0] unread_q;
  logic   [  UnreadWidth-1:0] unread_d;
  logic                       ring_full;
  logic                       held_valid_q;
  logic   [             31:0] held_sec_q;
  logic   [             31:0] post_count_q;
  logic   [             31:0] post_count_d;
  logic                       frozen_d;
  logic                       armed_d;
  logic                       freeze_now;

  logic                       fifo_empty;
  event_t                     head;
  logic                       head_marker;
  logic                       ring_wants;
  logic                       ring_write;
  logic                       write_held;
  event_t                     ring_record;
  logic                       fifo_pop;
  logic                       ring_drop;
  logic                       overwrite;

  logic                       fetch_issue;
  logic                       fetch_wanted;
  logic                       unfreeze;
  logic                       discard;
  logic                       remove;

  assign fifo_empty = fifo_count_q == '0;
  assign head = bank_head[fifo_rd_q[BankSelWidth-1:0]];
  assign head_marker = head.etype == EV_SECOND;
  assign ring_full = unread_q == UnreadWidth'(SoeDepth);

  // New ring work stops as soon as the march engine asks, and read-ahead reads may still finish.
  assign port_own = init_done && !gnt;
  assign ring_wants = !fifo_empty && !frozen_q;
  assign ring_write = port_own && !mt_req_i && ring_wants && !fetch_issue;
  assign write_held = ring_write && held_valid_q && !head_marker;
  assign ring_record.etype = write_held ? EV_SECOND : head.etype;
  assign ring_record.aux = write_held ? '0 : head.aux;
  assign ring_record.usec = head.usec;
  assign ring_record.data = write_held ? held_sec_q : head.data;
  assign fifo_pop = (ring_write && !write_held) || (!fifo_empty && frozen_q);
  assign ring_drop = !fifo_empty && frozen_q && !head_marker;
  assign overwrite = ring_write && ring_full && !remove && !discard;

  always_comb begin
    fifo_count_d = fifo_count_q + FifoCountWidth'(push_count) - FifoCountWidth'(fifo_pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
    end else begin
      fifo_count_q <= fifo_count_d;
      fifo_wr_q    <= fifo_wr_q + FifoPtrWidth'(push_count);
      fifo_rd_q    <= fifo_rd_q + FifoPtrWidth'(fifo_pop);
    end
  end

  // A marker discarded while frozen is held and written ahead of the next event of its second.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_sec_q   <= '0;
    end else if (!fifo_empty && frozen_q && head_marker) begin
      held_valid_q <= 1'b1;
      held_sec_q   <= head.data;
    end else if (ring_write) begin
      held_valid_q <= 1'b0;
    end
  end

  // freeze
  always_comb begin
    logic armed_now;
    armed_now    = armed_q && !unfreeze;
    frozen_d     = frozen_q && !unfreeze;
    armed_d      = armed_now;
    post_count_d = post_count_q;
    freeze_now   = 1'b0;
    if (ring_write) begin
      if (armed_now) begin
        post_count_d = post_count_q + 1'b1;
        if (post_count_d >= posttrip_records_i) begin
          freeze_now = 1'b1;
          armed_d    = 1'b0;
        end
      end else if (ring_record.etype == EV_TRIP) begin
        post_count_d = '0;
        if (posttrip_records_i == '0) begin
          freeze_now = 1'b1;
        end else begin
          armed_d = 1'b1;
        end
      end
    end
    if (freeze_now) begin
      frozen_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q     <= 1'b0;
      armed_q      <= 1'b0;
      post_count_q <= '0;
    end else begin
      frozen_q     <= frozen_d;
      armed_q      <= armed_d;
      post_count_q <= post_count_d;
    end
  end

  // unread records
  always_comb begin
    if (discard) begin
      unread_d = UnreadWidth'(ring_write);
    end else begin
      unread_d = unread_q + UnreadWidth'(ring_write && !overwrite) - UnreadWidth'(remove);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q <= '0;
      unread_q  <= '0;
    end else begin
      ring_wr_q <= ring_wr_q + RingAddrWidth'(ring_write);
      unread_q  <= unread_d;
    end
  end

  // read-ahead of the oldest unread records

  ahead_t [     AheadDepth-1:0] ahead_q;
  logic   [AheadCountWidth-1:0] ahead_count_q;
  logic   [AheadCountWidth-1:0] ahead_base;
  logic                         fetch_inflight_q;
  logic   [AheadCountWidth-1:0] fetched;
  logic   [  RingAddrWidth-1:0] head_addr;
  logic   [  RingAddrWidth-1:0] fetch_addr;
  logic                         ahead_pop;
  logic                         arrive_keep;
  logic   [               63:0] ram_rdata;
  logic                         ram_corr;
  logic                         ram_uncorr;
  ahead_t                       arrival;

  assign fetched = ahead_count_q + AheadCountWidth'(fetch_inflight_q);
  assign head_addr = ring_wr_q - RingAddrWidth'(unread_q);
  assign fetch_addr = head_addr + RingAddrWidth'(fetched);
  assign fetch_wanted = fetched < AheadCountWidth'(AheadDepth) &&
      UnreadWidth'(fetched) < unread_q && !discard;

  // The oldest record is fetched first when nothing is held for a reader, and otherwise the
  // ring writer goes first so that the fifo keeps draining.
  assign fetch_issue = port_own && fetch_wanted && (ahead_count_q == '0 || !ring_wants || mt_req_i);

  // An overwrite takes the oldest record, which may still be on its way from the RAM.
  assign ahead_pop = remove || overwrite;
  assign arrive_keep = fetch_inflight_q && !discard && !(ahead_pop && ahead_count_q == '0);
  assign ahead_base = ahead_count_q - AheadCountWidth'(ahead_pop && ahead_count_q != '0);

  assign arrival.record = ram_rdata;
  assign arrival.corrected = ram_corr;
  assign arrival.uncorrectable = ram_uncorr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q          <= '0;
      ahead_count_q    <= '0;
      fetch_inflight_q <= 1'b0;
    end else begin
      fetch_inflight_q <= fetch_issue;
      if (discard) begin
        ahead_count_q <= '0;
      end else begin
        if (ahead_pop && ahead_count_q != '0) begin
          for (int i = 0; i < AheadDepth - 1; i++) begin
            ahead_q[i] <= ahead_q[i+1];
          end
        end
        if (arrive_keep) begin
          ahead_q[ahead_base] <= arrival;
        end
        ahead_count_q <= ahead_base + AheadCountWidth'(arrive_keep);
      end
    end
  end

  // ring RAM and march port
  logic [RingAddrWidth-1:0] ram_addr;

  assign ram_addr = ring_write ? ring_wr_q : fetch_addr;

  // The grant waits for the read-ahead to settle, so a reader is served during the step.
  ery_ram_yield #(
      .Depth    (SoeDepth),
      .DataWidth(64),
      .Ecc      (1'b1)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (init_done),
      .re_i         (fetch_issue),
      .raddr_i      (ram_addr),
      .rdata_o      (ram_rdata),
      .ecc_corr_o   (ram_corr),
      .ecc_uncorr_o (ram_uncorr),
      .we_i         (ring_write),
      .waddr_i      (ram_addr),
      .wdata_i      (ring_record),
      .yield_i      (!fetch_issue && !fetch_wanted),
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

  // window

  logic          access;
  logic          mapped;
  logic          read_lo;
  logic          lo_wait;
  logic          access_err;
  logic   [31:0] hi_q;
  logic   [31:0] dropped_q;
  logic   [31:0] overwritten_q;
  logic   [15:0] ecc_corr_q;
  logic   [15:0] ecc_uncorr_q;
  logic   [31:0] reg_rdata;
  ahead_t        oldest;
  logic   [63:0] oldest_record;

  assign oldest     = ahead_q[0];
  assign mapped     = 32'(win_req_i.index) <= RegEcc;
  assign access_err = !mapped || (win_req_i.write && 32'(win_req_i.index) != RegCtrl);
  assign read_lo    = !win_req_i.write && 32'(win_req_i.index) == RegDataLo;
  assign lo_wait    = read_lo && unread_q != '0 && ahead_count_q == '0;
  assign access     = win_req_i.valid && !lo_wait && !access_err;

  assign remove     = access && read_lo && unread_q != '0;
  assign unfreeze   = access && win_req_i.write && win_req_i.wdata[CtrlUnfreeze];
  assign discard    = access && win_req_i.write && win_req_i.wdata[CtrlDiscard];

  // Icarus ignores a part select of a struct member that is itself a struct, so the record is
  // read as a plain vector.
  always_comb oldest_record = oldest.record;

  always_comb begin
    reg_rdata = '0;
    case (32'(win_req_i.index))
      RegStatus: begin
        reg_rdata[0]     = frozen_q;
        reg_rdata[1]     = armed_q;
        reg_rdata[28:16] = unread_q;
      end
      RegDataLo:      reg_rdata = remove ? oldest_record[31:0] : '0;
      RegDataHi:      reg_rdata = hi_q;
      RegDropped:     reg_rdata = dropped_q;
      RegOverwritten: reg_rdata = overwritten_q;
      RegEcc:         reg_rdata = {ecc_uncorr_q, ecc_corr_q};
      default:        reg_rdata = '0;
    endcase
  end

  assign win_rsp_o.ready = win_req_i.valid && !lo_wait;
  assign win_rsp_o.rdata = access_err ? '0 : reg_rdata;
  assign win_rsp_o.err   = access_err || (remove && oldest.uncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_q <= '0;
    end else if (access && read_lo) begin
      hi_q <= remove ? oldest_record[63:32] : '0;
    end
  end

  // counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q     <= '0;
      overwritten_q <= '0;
      ecc_corr_q    <= '0;
      ecc_uncorr_q  <= '0;
    end else begin
      dropped_q <= add_sat32(dropped_q, 32'(intake_drop) + 32'(ring_drop));
      if (overwrite && overwritten_q != '1) begin
        overwritten_q <= overwritten_q + 1'b1;
      end
      if (remove && oldest.corrected && ecc_corr_q != '1) begin
        ecc_corr_q <= ecc_corr_q + 1'b1;
      end
      if (remove && oldest.uncorrectable && ecc_uncorr_q != '1) begin
        ecc_uncorr_q <= ecc_uncorr_q + 1'b1;
      end
    end
  end

  // interrupts and trip
  logic irq_frozen_q;
  logic irq_lost_q;
  logic read_uncorr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_frozen_q  <= 1'b0;
      irq_lost_q    <= 1'b0;
      read_uncorr_q <= 1'b0;
    end else begin
      irq_frozen_q  <= freeze_now;
      irq_lost_q    <= intake_drop != '0 || ring_drop;
      read_uncorr_q <= remove && oldest.uncorrectable;
    end
  end

  assign irq_frozen_o = irq_frozen_q;
  assign irq_lost_o   = irq_lost_q;
  assign ecc_uncorr_o = read_uncorr_q;

  // checks
  `ERY_ASSERT_INIT(OneBankPerSlot_A, NumEventSources + 1 <= FifoBanks)
  `ERY_ASSERT_KNOWN(EventValidKnown_A, event_valid_i, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(WindowValidKnown_A, win_req_i.valid, clk_i, rst_ni)
  `ERY_ASSERT(FifoNoOverflow_A, FifoCountWidth'(push_count) <= fifo_free, clk_i, rst_ni)
  `ERY_ASSERT(FifoCountInRange_A, fifo_count_q <= FifoCountWidth'(SoeFifoDepth), clk_i, rst_ni)
  `ERY_ASSERT(FifoNoUnderflow_A, fifo_pop |-> !fifo_empty, clk_i, rst_ni)
  `ERY_ASSERT(
      LossOnlyWhenFull_A,
      intake_drop != '0 |-> frozen_q || fifo_free < FifoCountWidth'(offered_count) + FifoCountWidth'(marker_due),
      clk_i, rst_ni)
  `ERY_ASSERT(PopAccounted_A, fifo_pop && !head_marker |-> ring_write || ring_drop, clk_i, rst_ni)
  `ERY_ASSERT(LossCounted_A, intake_drop != '0 || ring_drop |=> dropped_q != $past(dropped_q)
                             || &dropped_q, clk_i, rst_ni)
  `ERY_ASSERT(OverwriteCounted_A, overwrite |=> overwritten_q != $past(overwritten_q)
                                  || &overwritten_q, clk_i, rst_ni)
  `ERY_ASSERT(NoWriteAtGrant_A, gnt_next |-> !ring_write, clk_i, rst_ni)
  `ERY_ASSERT(FrozenNeverWritten_A, frozen_q |-> !ring_write, clk_i, rst_ni)
  `ERY_ASSERT(UnreadInRange_A, unread_q <= UnreadWidth'(SoeDepth), clk_i, rst_ni)
  `ERY_ASSERT(
      AheadInRange_A,
      ahead_count_q <= AheadCountWidth'(AheadDepth) && UnreadWidth'(ahead_count_q) <= unread_q,
      clk_i, rst_ni)
  `ERY_ASSERT(RemoveHasRecord_A, remove |-> ahead_count_q != '0, clk_i, rst_ni)
  `ERY_ASSERT(WindowHeld_A, win_req_i.valid && !win_rsp_o.ready |=> win_req_i.valid && $stable
                            (win_req_i), clk_i, rst_ni)
  `ERY_COVER(FifoFull_C, fifo_count_q == FifoCountWidth'(SoeFifoDepth), clk_i, rst_ni)
  `ERY_COVER(HeldMarker_C, write_held, clk_i, rst_ni)
  `ERY_COVER(ArrivalKilled_C, fetch_inflight_q && !arrive_keep, clk_i, rst_ni)

endmodule
