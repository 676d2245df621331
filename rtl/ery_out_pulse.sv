`include "ery_assert.svh"

module ery_out_pulse
  import ery_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        vote_start_i,
    input  logic        vote_done_i,
    input  logic        tripped_i,
    input  logic        primary_valid_i,
    input  pulse_cmd_t  primary_pulse_i,
    input  pulse_cmd_t  pulse_cmd_i,
    output logic        pulse_cmd_taken_o,
    input  logic        job_pulse_arm_i,
    input  pulse_cmd_t  job_pulse_i,
    output logic        job_pulse_taken_o,
    output logic        job_pulse_done_o,
    output job_result_e job_pulse_result_o,
    input  logic        frame_start_i,
    input  logic        frame_tripflag_i,
    input  logic        frame_whole_i,
    input  logic        frame_cut_i,
    input  logic        readback_good_i,
    input  logic        readback_passed_i,
    output pulse_cmd_t  cycle_pulse_o
);

  typedef enum logic [1:0] {
    JP_IDLE,
    JP_ARMED,
    JP_FRAME,
    JP_READBACK
  } job_pulse_state_e;

  job_pulse_state_e job_state_q;
  job_pulse_state_e job_state_d;
  pulse_cmd_t job_cmd_q;
  logic job_armed;

  assign job_armed = job_state_q == JP_ARMED;

  // choice at the vote pass start
  pulse_cmd_t fresh_pulse;
  logic fresh_job;
  logic fresh_command;
  pulse_cmd_t cycle_pulse_q;
  logic cycle_job_q;
  logic cycle_job;

  always_comb begin
    fresh_pulse   = '0;
    fresh_job     = 1'b0;
    fresh_command = 1'b0;
    if (!tripped_i) begin
      if (primary_valid_i) begin
        if (primary_pulse_i.valid) begin
          fresh_pulse = primary_pulse_i;
        end
      end else if (pulse_cmd_i.valid) begin
        fresh_pulse   = pulse_cmd_i;
        fresh_command = 1'b1;
      end else if (job_armed) begin
        fresh_pulse = job_cmd_q;
        fresh_job   = 1'b1;
      end
    end
  end

  // The decision telegram of the pass start and a frame held back by the output link must
  // carry the same test, so the choice is held until the next pass start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_pulse_q <= '0;
      cycle_job_q   <= 1'b0;
    end else if (vote_start_i) begin
      cycle_pulse_q <= fresh_pulse;
      cycle_job_q   <= fresh_job && !frame_start_i;
    end else if (frame_start_i) begin
      cycle_job_q <= 1'b0;
    end
  end

  assign cycle_pulse_o = vote_start_i ? fresh_pulse : cycle_pulse_q;
  assign cycle_job     = vote_start_i ? fresh_job : cycle_job_q;

  // pulse command of a diagnostics job
  logic job_done_d;
  job_result_e job_result_d;
  logic job_taken_q;
  logic job_done_q;
  job_result_e job_result_q;
  logic pulse_taken_q;

  // A job command that the pass start does not choose is not run. Once its frame is sent
  // whole, only the readback of that frame can answer, so any later frame or pass ends the wait
  // with a failure.
  always_comb begin
    job_state_d  = job_state_q;
    job_done_d   = 1'b0;
    job_result_d = JR_NOT_RUN;
    unique case (job_state_q)
      JP_IDLE: begin
        if (job_pulse_arm_i) begin
          job_state_d = JP_ARMED;
        end
      end

      JP_ARMED: begin
        if (frame_start_i && cycle_job && !frame_tripflag_i) begin
          job_state_d = JP_FRAME;
        end else if ((frame_start_i && cycle_job) || ((vote_start_i || vote_done_i) && !cycle_job))
            begin
          job_state_d = JP_IDLE;
          job_done_d  = 1'b1;
        end
      end

      // A pass that starts before the frame is sent whole starts before its readback too.
      JP_FRAME: begin
        if (frame_cut_i) begin
          job_state_d = JP_IDLE;
          job_done_d  = 1'b1;
        end else if (vote_start_i) begin
          job_state_d  = JP_IDLE;
          job_done_d   = 1'b1;
          job_result_d = JR_FAIL;
        end else if (frame_whole_i) begin
          job_state_d = JP_READBACK;
        end
      end

      JP_READBACK: begin
        if (readback_good_i) begin
          job_state_d  = JP_IDLE;
          job_done_d   = 1'b1;
          job_result_d = JR_FAIL;
          if (readback_passed_i) begin
            job_result_d = JR_PASS;
          end
        end else if (frame_whole_i || vote_start_i) begin
          job_state_d  = JP_IDLE;
          job_done_d   = 1'b1;
          job_result_d = JR_FAIL;
        end
      end

      default: job_state_d = JP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q   <= JP_IDLE;
      job_cmd_q     <= '0;
      job_taken_q   <= 1'b0;
      job_done_q    <= 1'b0;
      job_result_q  <= JR_NOT_RUN;
      pulse_taken_q <= 1'b0;
    end else begin
      job_state_q   <= job_state_d;
      job_taken_q   <= job_armed && job_state_d == JP_FRAME;
      job_done_q    <= job_done_d;
      job_result_q  <= job_result_d;
      pulse_taken_q <= vote_start_i && fresh_command;
      if (job_pulse_arm_i && job_state_q == JP_IDLE) begin
        job_cmd_q       <= job_pulse_i;
        job_cmd_q.valid <= 1'b1;
      end
    end
  end

  assign pulse_cmd_taken_o  = pulse_taken_q;
  assign job_pulse_taken_o  = job_taken_q;
  assign job_pulse_done_o   = job_done_q;
  assign job_pulse_result_o = job_result_q;

  `ERY_ASSERT(JobArmWhenFree_A, job_pulse_arm_i |-> job_state_q == JP_IDLE, clk_i, rst_ni)
  `ERY_ASSERT(JobSoftwareFirst_A, vote_start_i && cycle_job |-> !pulse_cmd_i.valid, clk_i, rst_ni)
  `ERY_ASSERT(JobFrameNotTrip_A, job_state_d == JP_FRAME && job_armed |-> !frame_tripflag_i, clk_i,
              rst_ni)
  `ERY_ASSERT(ChoiceHeld_A, !vote_start_i |=> $stable(cycle_pulse_q), clk_i, rst_ni)
  `ERY_ASSERT(TripChoosesNone_A, vote_start_i && tripped_i |-> !cycle_pulse_o.valid, clk_i, rst_ni)
  `ERY_ASSERT(PrimaryPulseOnly_A, vote_start_i && primary_valid_i |-> !cycle_job, clk_i, rst_ni)
  `ERY_ASSERT(PrimaryKeepsCommand_A, vote_start_i && primary_valid_i |=> !pulse_cmd_taken_o, clk_i,
              rst_ni)
  `ERY_ASSERT_KNOWN(JobKnown_A, {job_pulse_arm_i, job_pulse_done_o, cycle_pulse_o.valid}, clk_i,
                    rst_ni)

endmodule
