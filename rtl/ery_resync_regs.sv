`include "ery_assert.svh"

module ery_resync_regs
  import ery_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // engine view
    input logic                                 start_i,
    input logic                                 result_i,
    input resync_code_e                         code_i,
    input logic         [            1:0]       phase_i,
    input logic         [ChanIdWidth-1:0]       chan_i,
    input logic         [ChanIdWidth-1:0]       donor_i,
    input logic         [    NumChan-1:0]       queued_i,
    input logic         [           31:0]       cycle_i,
    input logic         [            7:0]       forwarded_i,
    input logic         [    NumChan-1:0][15:0] sync_skipped_i,
    input logic                                 ecc_corr_i,
    input logic                                 ecc_uncorr_i,

    // window, record and interrupt
    input  win_req_t   win_req_i,
    output win_rsp_t   win_rsp_o,
    output logic       irq_o,
    output logic       event_valid_o,
    output event_req_t event_o
);

  localparam int unsigned AbortCountWidth = 8;
  localparam int unsigned EccCountWidth = 16;

  logic         [               15:0]                      started_q;
  logic         [               15:0]                      committed_q;
  logic         [NumResyncAborts-1:0][AbortCountWidth-1:0] aborts_q;
  logic         [  EccCountWidth-1:0]                      ecc_corr_q;
  logic         [  EccCountWidth-1:0]                      ecc_uncorr_q;
  resync_code_e                                            latest_code_q;
  logic                                                    result_seen_q;
  logic                                                    event_valid_q;
  event_req_t                                              event_q;
  logic                                                    irq_q;
  win_rsp_t                                                rsp_q;
  logic         [      WordWidth-1:0]                      reg_rdata;
  logic                                                    reg_mapped;
  logic                                                    unused_request;

  // counters, record, interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= '0;
      committed_q   <= '0;
      aborts_q      <= '0;
      ecc_corr_q    <= '0;
      ecc_uncorr_q  <= '0;
      latest_code_q <= RS_COMMIT;
      result_seen_q <= 1'b0;
      event_valid_q <= 1'b0;
      event_q       <= '0;
      irq_q         <= 1'b0;
    end else begin
      event_valid_q <= result_i;
      irq_q         <= result_i;
      if (start_i && started_q != '1) begin
        started_q <= started_q + 1'b1;
      end
      if (ecc_corr_i && ecc_corr_q != '1) begin
        ecc_corr_q <= ecc_corr_q + 1'b1;
      end
      if (ecc_uncorr_i && ecc_uncorr_q != '1) begin
        ecc_uncorr_q <= ecc_uncorr_q + 1'b1;
      end
      if (result_i) begin
        latest_code_q <= code_i;
        result_seen_q <= 1'b1;
        event_q.etype <= EV_RESYNC;
        event_q.aux   <= 6'(chan_i);
        event_q.data  <= {cycle_i[15:0], forwarded_i, 2'b00, donor_i, code_i};
        if (code_i == RS_COMMIT) begin
          if (committed_q != '1) begin
            committed_q <= committed_q + 1'b1;
          end
        end
        for (int a = 0; a < NumResyncAborts; a++) begin
          if (code_i == 4'(a + 1) && aborts_q[a] != '1) begin
            aborts_q[a] <= aborts_q[a] + 1'b1;
          end
        end
      end
    end
  end

  // every register is read-only
  always_comb begin
    reg_rdata  = '0;
    reg_mapped = 1'b1;
    unique case (win_req_i.index)
      WindowIndexWidth'(0): begin
        reg_rdata[1:0]   = phase_i;
        reg_rdata[3:2]   = chan_i;
        reg_rdata[5:4]   = donor_i;
        reg_rdata[11:8]  = queued_i;
        reg_rdata[15:12] = latest_code_q;
        reg_rdata[16]    = result_seen_q;
        reg_rdata[31:24] = forwarded_i;
      end
      WindowIndexWidth'(1): reg_rdata = cycle_i;
      WindowIndexWidth'(2): reg_rdata = {committed_q, started_q};
      WindowIndexWidth'(3): reg_rdata = {aborts_q[3], aborts_q[2], aborts_q[1], aborts_q[0]};
      WindowIndexWidth'(4): reg_rdata = {aborts_q[7], aborts_q[6], aborts_q[5], aborts_q[4]};
      WindowIndexWidth'(5): reg_rdata = {8'd0, aborts_q[10], aborts_q[9], aborts_q[8]};
      WindowIndexWidth'(6): reg_rdata = {sync_skipped_i[1], sync_skipped_i[0]};
      WindowIndexWidth'(7): reg_rdata = {sync_skipped_i[3], sync_skipped_i[2]};
      WindowIndexWidth'(8): reg_rdata = {ecc_uncorr_q, ecc_corr_q};
      default: reg_mapped = 1'b0;
    endcase
  end

  // answered on the clock after the request, which holds it that long
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= win_req_i.valid && !rsp_q.ready;
      rsp_q.rdata <= reg_rdata;
      rsp_q.err   <= win_req_i.write || !reg_mapped;
    end
  end

  assign win_rsp_o      = rsp_q;
  assign irq_o          = irq_q;
  assign event_valid_o  = event_valid_q;
  assign event_o        = event_q;
  assign unused_request = ^{win_req_i.wdata, win_req_i.strb, win_req_i.safety_ok, win_req_i.port};

  `ERY_ASSERT_KNOWN(RequestKnown_A, {win_req_i.valid, start_i, result_i, ecc_corr_i, ecc_uncorr_i},
                    clk_i, rst_ni)
  `ERY_ASSERT(ResponseOnRequest_A, win_rsp_o.ready |-> win_req_i.valid, clk_i, rst_ni)
  `ERY_ASSERT(ResponseInTime_A, win_req_i.valid && !win_rsp_o.ready |=> win_rsp_o.ready, clk_i,
              rst_ni)
  `ERY_ASSERT(ResultCodeKnown_A, result_i |-> 32'(code_i) <= NumResyncAborts, clk_i, rst_ni)

endmodule
