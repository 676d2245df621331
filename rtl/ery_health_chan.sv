`include "ery_assert.svh"

module ery_health_chan
  import ery_pkg::*;
#(
    parameter int unsigned ProbationWidth = 5,
    parameter int unsigned PersistWidth   = 8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  chan_state_e                      state_i,
    input  logic        [ProbationWidth-1:0] probation_i,
    input  logic        [  PersistWidth-1:0] persist_i,
    input  logic        [  PersistWidth-1:0] persist_limit_i,
    input  logic                             frame_ok_i,
    input  logic                             agrees_i,
    input  logic                             hash_attr_i,
    input  logic                             disagree_i,
    input  logic                             isolate_i,
    input  logic                             resync_i,
    input  logic                             auto_resync_i,
    input  logic                             committed_i,
    input  logic                             aborted_i,
    input  logic                             startup_i,
    input  logic                             majority_i,
    input  logic                             restart_i,
    output chan_state_e                      state_o,
    output logic        [ProbationWidth-1:0] probation_o,
    output logic        [  PersistWidth-1:0] persist_o,
    output logic                             mismatch_o
);

  localparam logic [ProbationWidth-1:0] ProbationDone = ProbationWidth'(ProbationCycles);

  logic                      hard_fault;
  logic [ProbationWidth-1:0] probation_inc;
  logic [  PersistWidth-1:0] persist_inc;

  assign hard_fault = !frame_ok_i || hash_attr_i;
  assign probation_inc = (probation_i >= ProbationDone) ? ProbationDone : probation_i + 1'b1;
  assign persist_inc = (persist_i == '1) ? '1 : persist_i + 1'b1;
  assign mismatch_o = (state_i == CH_PROBATION) && frame_ok_i && majority_i && !agrees_i;

  always_comb begin
    state_o     = CH_ISOLATED;
    probation_o = '0;
    persist_o   = '0;

    if (restart_i) begin
      state_o = CH_PROBATION;
    end else if (isolate_i) begin
      state_o = CH_ISOLATED;
    end else begin
      unique case (state_i)
        CH_ACTIVE: begin
          if (hard_fault) begin
            state_o = CH_ISOLATED;
          end else if (disagree_i) begin
            if (persist_limit_i <= PersistWidth'(1)) begin
              state_o = CH_ISOLATED;
            end else begin
              state_o   = CH_SUSPECT;
              persist_o = PersistWidth'(1);
            end
          end else begin
            state_o = CH_ACTIVE;
          end
        end

        CH_SUSPECT: begin
          if (hard_fault) begin
            state_o = CH_ISOLATED;
          end else if (resync_i) begin
            state_o = CH_RESYNC;
          end else if (disagree_i) begin
            if (persist_inc >= persist_limit_i) begin
              state_o = CH_ISOLATED;
            end else begin
              state_o   = CH_SUSPECT;
              persist_o = persist_inc;
            end
          end else begin
            state_o = CH_SUSPECT;
          end
        end

        CH_ISOLATED: begin
          if (resync_i || auto_resync_i) begin
            state_o = CH_RESYNC;
          end
        end

        CH_RESYNC: begin
          if (aborted_i) begin
            state_o = CH_ISOLATED;
          end else if (committed_i) begin
            state_o = CH_PROBATION;
          end else begin
            state_o = CH_RESYNC;
          end
        end

        CH_PROBATION: begin
          if (startup_i) begin
            // start-up probation never isolates, a fault only restarts the count
            state_o = CH_PROBATION;
            if (majority_i && agrees_i) begin
              probation_o = probation_inc;
            end
          end else if (!frame_ok_i) begin
            state_o = CH_ISOLATED;
          end else if (!majority_i) begin
            state_o     = CH_PROBATION;
            probation_o = probation_i;
          end else if (agrees_i) begin
            if (probation_inc >= ProbationDone) begin
              state_o = CH_ACTIVE;
            end else begin
              state_o     = CH_PROBATION;
              probation_o = probation_inc;
            end
          end
        end

        default: state_o = CH_ISOLATED;
      endcase
    end
  end

  // a channel rises only along isolated, resync, probation, active
  `ERY_ASSERT(ActiveFromProbation_A,
              (state_o == CH_ACTIVE) |-> (state_i == CH_ACTIVE) || (state_i == CH_PROBATION),
              clk_i, rst_ni)
  `ERY_ASSERT(SuspectFromVoting_A,
              (state_o == CH_SUSPECT) |-> (state_i == CH_ACTIVE) || (state_i == CH_SUSPECT), clk_i,
              rst_ni)
  `ERY_ASSERT(
      ProbationFromResync_A,
      (state_o == CH_PROBATION) |-> restart_i || (state_i == CH_PROBATION) || (state_i == CH_RESYNC),
      clk_i, rst_ni)
  `ERY_ASSERT(
      ResyncFromIsolated_A,
      (state_o == CH_RESYNC) |-> (state_i == CH_ISOLATED) || (state_i == CH_SUSPECT) || (state_i == CH_RESYNC),
      clk_i, rst_ni)
  `ERY_ASSERT(StartupKeepsProbation_A,
              startup_i && !isolate_i && (state_i == CH_PROBATION) |-> (state_o == CH_PROBATION),
              clk_i, rst_ni)

endmodule
