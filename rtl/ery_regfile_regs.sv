`include "ery_assert.svh"

module ery_regfile_regs
  import ery_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       wr_valid_i,
    input  logic       [         15:0] addr_i,
    input  logic       [WordWidth-1:0] wr_data_i,
    input  logic       [          3:0] wr_strb_i,
    output logic       [WordWidth-1:0] rd_data_o,
    input  status_t                    status_i,
    input  logic       [   NumIrq-1:0] unit_irq_i,
    input  logic                       pair_irq_i,
    input  logic                       standby_i,
    input  logic                       commit_done_i,
    input  logic                       commit_rejected_i,
    output sw_cmd_t                    cmd_o,
    input  logic                       cmd_taken_i,
    output logic                       sw_trip_o,
    output logic                       ack_arm_o,
    output logic                       ack_confirm_o,
    output logic                       maint_arm_o,
    output logic                       maint_confirm_o,
    output pulse_cmd_t                 pulse_cmd_o,
    input  logic                       pulse_cmd_taken_i,
    output logic                       irq_o
);

  typedef logic [15:0] addr_t;
  typedef logic [WordWidth-1:0] word_t;

  // control and status
  localparam addr_t AddrId = 16'h000;
  localparam addr_t AddrVersion = 16'h004;
  localparam addr_t AddrStatus = 16'h008;
  localparam addr_t AddrCycle = 16'h00C;
  localparam addr_t AddrEvalCycle = 16'h010;
  localparam addr_t AddrChanState = 16'h014;
  localparam addr_t AddrVoting = 16'h018;
  localparam addr_t AddrTripCause = 16'h01C;
  localparam addr_t AddrTripPresent = 16'h020;
  localparam addr_t AddrAckArm = 16'h024;
  localparam addr_t AddrAckConfirm = 16'h028;
  localparam addr_t AddrSwTrip = 16'h02C;
  localparam addr_t AddrMaintArm = 16'h030;
  localparam addr_t AddrMaintConfirm = 16'h034;
  localparam addr_t AddrChanCmd = 16'h038;
  localparam addr_t AddrCmdStatus = 16'h03C;
  localparam addr_t AddrIrqStatus = 16'h040;
  localparam addr_t AddrIrqEnable = 16'h044;
  localparam addr_t AddrPulseCmd = 16'h048;
  localparam addr_t AddrPulseMask = 16'h04C;
  localparam addr_t AddrPulseResult = 16'h050;
  localparam addr_t AddrPulseFail = 16'h054;
  localparam addr_t AddrRxStatus = 16'h060;
  localparam addr_t AddrCmpStatus = 16'h070;
  localparam addr_t AddrAlarms = 16'h074;
  localparam addr_t AddrProbation = 16'h078;
  localparam addr_t AddrPersist = 16'h07C;
  localparam addr_t AddrDegraded = 16'h080;
  localparam addr_t AddrLatency = 16'h084;
  localparam addr_t AddrEcc = 16'h088;
  localparam addr_t AddrReadbackAlarm = 16'h08C;
  localparam addr_t AddrReadbackFaults = 16'h090;
  localparam addr_t AddrOutFrames = 16'h094;


  localparam word_t IdValue = 32'h4552_5944;
  localparam word_t VersionValue = 32'h0000_0100;
  localparam word_t KeyAckArm = 32'hA5A5_5A5A;
  localparam word_t KeyAckConfirm = 32'h5A5A_A5A5;
  localparam word_t KeyMaintArm = 32'h4D41_494E;
  localparam word_t KeyMaintConfirm = 32'h434F_4E46;

  // IRQ_STATUS bits
  localparam int unsigned IrqTrip = 0;
  localparam int unsigned IrqRelease = 1;
  localparam int unsigned IrqMode = 2;
  localparam int unsigned IrqChanState = 3;
  localparam int unsigned IrqCommitDone = 4;
  localparam int unsigned IrqCommitRejected = 5;
  localparam int unsigned IrqReadback = 6;
  localparam int unsigned NumLocalIrq = 7;
  localparam int unsigned IrqPair = NumIrq;
  localparam int unsigned IrqWidth = NumIrq + 1;

  word_t wr_mask;

  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign wr_mask[8*b+:8] = {8{wr_strb_i[b]}};
  end

  // control registers
  sw_cmd_t cmd_q;
  sw_cmd_t cmd_d;
  sw_cmd_t cmd_new;
  logic restart_refused_q;
  logic [IrqWidth-1:0] irq_status_q;
  logic [IrqWidth-1:0] irq_status_d;
  logic [IrqWidth-1:0] irq_enable_q;
  logic [IrqWidth-1:0] irq_enable_d;
  logic [IrqWidth-1:0] irq_event;
  logic irq_q;
  logic pulse_armed_q;
  logic [GroupWidth-1:0] pulse_group_q;
  word_t pulse_mask_q;
  logic sw_trip_q;
  logic ack_arm_q;
  logic ack_confirm_q;
  logic maint_arm_q;
  logic maint_confirm_q;
  logic write_ack_arm;
  logic write_ack_confirm;
  logic write_maint_arm;
  logic write_maint_confirm;
  logic write_sw_trip;
  logic write_chan_cmd;
  chan_cmd_e chan_cmd;
  logic [NumChan-1:0] chan_mask;

  assign write_ack_arm = wr_valid_i && addr_i == AddrAckArm && wr_data_i == KeyAckArm;
  assign write_ack_confirm = wr_valid_i && addr_i == AddrAckConfirm && wr_data_i == KeyAckConfirm;
  assign write_maint_arm = wr_valid_i && addr_i == AddrMaintArm && wr_data_i == KeyMaintArm;
  assign write_maint_confirm = wr_valid_i && addr_i == AddrMaintConfirm &&
      wr_data_i == KeyMaintConfirm;
  assign write_sw_trip = wr_valid_i && addr_i == AddrSwTrip && wr_strb_i[0] && wr_data_i[0];
  assign write_chan_cmd = wr_valid_i && addr_i == AddrChanCmd && wr_strb_i[0];

  // channel commands
  assign chan_mask = wr_data_i[NumChan-1:0];
  assign chan_cmd = chan_cmd_e'(wr_data_i[5:4]);

  always_comb begin
    cmd_new = '0;
    if (write_chan_cmd) begin
      unique case (chan_cmd)
        CMD_ISOLATE: cmd_new.isolate = chan_mask;
        CMD_RESYNC:  cmd_new.resync = chan_mask;
        CMD_RESTART: cmd_new.restart = 1'b1;
        CMD_NONE:    ;
      endcase
    end
    cmd_d = (cmd_taken_i ? '0 : cmd_q) | cmd_new;

    // a standby takes no channel command, so none may wait for the role change
    if (standby_i) begin
      cmd_d = '0;
    end
  end

  // interrupt sources
  logic prev_valid_q;
  logic prev_tripped_q;
  logic [NumTripCauses-1:0] prev_latched_q;
  sys_mode_e prev_mode_q;
  chan_state_e [NumChan-1:0] prev_state_q;
  logic [NumGroups-1:0] prev_alarm_q;

  always_comb begin
    irq_event                       = '0;
    irq_event[IrqTrip]              = (status_i.trip_latched & ~prev_latched_q) != '0;
    irq_event[IrqRelease]           = prev_tripped_q && !status_i.tripped;
    irq_event[IrqMode]              = status_i.health.mode != prev_mode_q;
    irq_event[IrqChanState]         = status_i.health.state != prev_state_q;
    irq_event[IrqReadback]          = (status_i.readback_alarm & ~prev_alarm_q) != '0;
    irq_event                       = prev_valid_q ? irq_event : '0;
    irq_event[IrqCommitDone]        = commit_done_i;
    irq_event[IrqCommitRejected]    = commit_rejected_i;
    irq_event[NumIrq-1:NumLocalIrq] = unit_irq_i[NumIrq-1:NumLocalIrq];
    irq_event[IrqPair]              = pair_irq_i;

    // An event in the clock of its clear is kept.
    irq_status_d                    = irq_status_q;
    irq_enable_d                    = irq_enable_q;
    if (wr_valid_i && addr_i == AddrIrqStatus) begin
      irq_status_d = irq_status_q & ~(wr_data_i[IrqWidth-1:0] & wr_mask[IrqWidth-1:0]);
    end
    if (wr_valid_i && addr_i == AddrIrqEnable) begin
      irq_enable_d = (irq_enable_q & ~wr_mask[IrqWidth-1:0]) |
          (wr_data_i[IrqWidth-1:0] & wr_mask[IrqWidth-1:0]);
    end
    irq_status_d = irq_status_d | irq_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q             <= '0;
      restart_refused_q <= 1'b0;
      irq_status_q      <= '0;
      irq_enable_q      <= '0;
      irq_q             <= 1'b0;
      pulse_armed_q     <= 1'b0;
      pulse_group_q     <= '0;
      pulse_mask_q      <= '0;
      sw_trip_q         <= 1'b0;
      ack_arm_q         <= 1'b0;
      ack_confirm_q     <= 1'b0;
      maint_arm_q       <= 1'b0;
      maint_confirm_q   <= 1'b0;
      prev_valid_q      <= 1'b0;
      prev_tripped_q    <= 1'b0;
      prev_latched_q    <= '0;
      prev_mode_q       <= MODE_NONE;
      prev_state_q      <= '0;
      prev_alarm_q      <= '0;
    end else begin
      cmd_q           <= cmd_d;
      irq_status_q    <= irq_status_d;
      irq_enable_q    <= irq_enable_d;
      irq_q           <= (irq_status_d & irq_enable_d) != '0;
      sw_trip_q       <= write_sw_trip;
      ack_arm_q       <= write_ack_arm;
      ack_confirm_q   <= write_ack_confirm;
      maint_arm_q     <= write_maint_arm;
      maint_confirm_q <= write_maint_confirm;

      // The refusal is judged against the same trip flag that the health manager sees.
      if (cmd_taken_i && cmd_q.restart) begin
        restart_refused_q <= !status_i.tripped;
      end

      if (pulse_cmd_taken_i || standby_i) begin
        pulse_armed_q <= 1'b0;
      end
      if (wr_valid_i && addr_i == AddrPulseCmd) begin
        if (wr_strb_i[0]) begin
          pulse_group_q <= wr_data_i[GroupWidth-1:0];
        end
        if (wr_strb_i[3]) begin
          pulse_armed_q <= wr_data_i[31];
        end
      end
      if (wr_valid_i && addr_i == AddrPulseMask) begin
        pulse_mask_q <= (pulse_mask_q & ~wr_mask) | (wr_data_i & wr_mask);
      end

      prev_valid_q   <= 1'b1;
      prev_tripped_q <= status_i.tripped;
      prev_latched_q <= status_i.trip_latched;
      prev_mode_q    <= status_i.health.mode;
      prev_state_q   <= status_i.health.state;
      prev_alarm_q   <= status_i.readback_alarm;
    end
  end

  assign cmd_o           = cmd_q;
  assign sw_trip_o       = sw_trip_q;
  assign ack_arm_o       = ack_arm_q;
  assign ack_confirm_o   = ack_confirm_q;
  assign maint_arm_o     = maint_arm_q;
  assign maint_confirm_o = maint_confirm_q;
  assign irq_o           = irq_q;

  always_comb begin
    pulse_cmd_o       = '0;
    pulse_cmd_o.valid = pulse_armed_q;
    pulse_cmd_o.group = pulse_group_q;
    pulse_cmd_o.mask  = pulse_mask_q;
  end

  // register reads
  localparam int unsigned StateWidth = $bits(chan_state_e);

  logic [NumChan*StateWidth-1:0] chan_states;
  logic [NumChan*RxStatusWidth-1:0] rx_states;

  assign chan_states = status_i.health.state;
  assign rx_states   = status_i.rx_status;

  always_comb begin
    rd_data_o = '0;
    case (addr_i)
      AddrId:             rd_data_o = IdValue;
      AddrVersion:        rd_data_o = VersionValue;
      AddrStatus: begin
        rd_data_o[0]    = status_i.tripped;
        rd_data_o[1]    = status_i.maintenance;
        rd_data_o[4:2]  = status_i.health.mode;
        rd_data_o[5]    = status_i.health.voting == '0;
        rd_data_o[7]    = status_i.trip_frame_accepted;
        rd_data_o[11:8] = status_i.ack_status;
      end
      AddrCycle:          rd_data_o = status_i.cycle;
      AddrEvalCycle:      rd_data_o = status_i.eval_cycle;
      AddrChanState: begin
        for (int c = 0; c < NumChan; c++) begin
          rd_data_o[4*c+:StateWidth] = chan_states[StateWidth*c+:StateWidth];
        end
      end
      AddrVoting: begin
        rd_data_o[NumChan-1:0]         = status_i.health.voting;
        rd_data_o[2*NumChan-1:NumChan] = status_i.cmp.compared;
      end
      AddrTripCause:      rd_data_o = 32'(status_i.trip_latched);
      AddrTripPresent:    rd_data_o = 32'(status_i.trip_present);
      AddrCmdStatus: begin
        rd_data_o[3:0] = cmd_q.isolate;
        rd_data_o[7:4] = cmd_q.resync;
        rd_data_o[8]   = cmd_q.restart;
        rd_data_o[9]   = restart_refused_q;
      end
      AddrIrqStatus:      rd_data_o = 32'(irq_status_q);
      AddrIrqEnable:      rd_data_o = 32'(irq_enable_q);
      AddrPulseCmd: begin
        rd_data_o[GroupWidth-1:0] = pulse_group_q;
        rd_data_o[31]             = pulse_armed_q;
      end
      AddrPulseMask:      rd_data_o = pulse_mask_q;
      AddrPulseResult: begin
        rd_data_o[0]   = status_i.pulse_result.valid;
        rd_data_o[1]   = status_i.pulse_result.pass;
        rd_data_o[6:2] = status_i.pulse_result.group;
      end
      AddrPulseFail:      rd_data_o = status_i.pulse_result.fail_mask;
      AddrCmpStatus: begin
        rd_data_o[3:0]   = status_i.cmp.compared;
        rd_data_o[7:4]   = status_i.cmp.hash_attr;
        rd_data_o[11:8]  = status_i.cmp.hash_major;
        rd_data_o[12]    = status_i.cmp.hash_split;
        rd_data_o[19:16] = status_i.cmp.demand_attr;
        rd_data_o[23:20] = status_i.cmp.demand_major;
        rd_data_o[27:24] = status_i.cmp.input_attr;
        rd_data_o[31:28] = status_i.cmp.analog_attr;
      end
      AddrAlarms:         rd_data_o = {status_i.analog_alarms, status_i.xcheck_alarms};
      AddrProbation:      rd_data_o = 32'(status_i.probation_count);
      AddrPersist:        rd_data_o = status_i.persist_count;
      AddrDegraded:       rd_data_o = status_i.degraded_remaining;
      AddrLatency:        rd_data_o = {status_i.eval_latency_max, status_i.eval_latency};
      AddrEcc:            rd_data_o = {status_i.ecc_uncorrectable, status_i.ecc_corrected};
      AddrReadbackAlarm:  rd_data_o = status_i.readback_alarm;
      AddrReadbackFaults: rd_data_o = 32'(status_i.readback_faults);
      AddrOutFrames:      rd_data_o = status_i.output_frames;
      default: begin
        for (int c = 0; c < NumChan; c++) begin
          if (addr_i == AddrRxStatus + addr_t'(4 * c)) begin
            rd_data_o[RxStatusWidth-1:0] = rx_states[RxStatusWidth*c+:RxStatusWidth];
          end
        end
      end
    endcase
  end

  logic unused_irq;
  assign unused_irq = ^unit_irq_i[NumLocalIrq-1:0];

  logic unused_status;
  assign unused_status = ^{status_i.health.startup, status_i.health.trip_no_voter,
                           status_i.health.trip_degraded, status_i.health.trip_hash_split};

  `ERY_ASSERT(PulsesOneClock_A, !(ack_arm_o && ack_confirm_o) && !(maint_arm_o && maint_confirm_o),
              clk_i, rst_ni)
  `ERY_ASSERT(KeyPulseAfterWrite_A, ack_arm_o |-> $past(wr_valid_i && addr_i == AddrAckArm), clk_i,
              rst_ni)
  `ERY_ASSERT(NoCommandOnStandby_A, standby_i |=> cmd_o == '0 && !pulse_cmd_o.valid, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(IrqKnown_A, {irq_o, cmd_o, pulse_cmd_o.valid}, clk_i, rst_ni)

endmodule
