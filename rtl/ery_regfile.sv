`include "ery_assert.svh"

module ery_regfile
  import ery_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic          [         15:0] paddr_i,
    input  logic          [WordWidth-1:0] pwdata_i,
    input  logic          [          3:0] pstrb_i,
    input  logic          [          2:0] pprot_i,
    output logic          [WordWidth-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    input  logic                          dap_req_i,
    input  logic                          dap_we_i,
    input  logic          [         15:0] dap_addr_i,
    input  logic          [WordWidth-1:0] dap_wdata_i,
    output logic                          dap_gnt_o,
    output logic                          dap_rvalid_o,
    output logic          [WordWidth-1:0] dap_rdata_o,
    output logic                          dap_err_o,
    input  status_t                       status_i,
    input  logic                          cfg_boundary_i,
    output core_cfg_t                     core_cfg_o,
    input  logic                          atab_re_i,
    input  logic          [          6:0] atab_addr_i,
    output analog_entry_t [          1:0] atab_rdata_o,
    output logic                          atab_uncorr_o,
    output sw_cmd_t                       cmd_o,
    input  logic                          cmd_taken_i,
    output logic                          sw_trip_o,
    output logic                          ack_arm_o,
    output logic                          ack_confirm_o,
    output logic                          maint_arm_o,
    output logic                          maint_confirm_o,
    output pulse_cmd_t                    pulse_cmd_o,
    input  logic                          pulse_cmd_taken_i,
    output logic                          ecc_uncorr_o,
    output logic                          irq_o
);

  localparam int unsigned NumBanks = 3;
  localparam int unsigned NumIrq = 8;
  localparam int unsigned CfgAddrWidth = 8;
  localparam int unsigned TabWordWidth = 9;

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

  // configuration
  localparam addr_t AddrCommitCtrl = 16'h100;
  localparam addr_t AddrCoreCrc = 16'h108;
  localparam addr_t AddrAnalogCrc = 16'h10C;
  localparam addr_t AddrJobsCrc = 16'h110;
  localparam addr_t AddrCrcCalcLast = 16'h11C;
  localparam addr_t AddrCoreShadow = 16'h200;
  localparam addr_t AddrCoreActive = 16'h300;
  localparam addr_t AddrAnalogBase = 16'h1000;
  localparam addr_t AddrJobsBase = 16'h2000;
  localparam int unsigned AnalogWindowWords = 512;
  localparam int unsigned JobsWindowWords = 256;

  localparam word_t IdValue = 32'h4552_5944;
  localparam word_t VersionValue = 32'h0000_0100;
  localparam word_t KeyAckArm = 32'hA5A5_5A5A;
  localparam word_t KeyAckConfirm = 32'h5A5A_A5A5;
  localparam word_t KeyMaintArm = 32'h4D41_494E;
  localparam word_t KeyMaintConfirm = 32'h434F_4E46;

  localparam int unsigned BankCore = 0;
  localparam int unsigned BankAnalog = 1;
  localparam int unsigned BankJobs = 2;

  // IRQ_STATUS bits
  localparam int unsigned IrqTrip = 0;
  localparam int unsigned IrqRelease = 1;
  localparam int unsigned IrqMode = 2;
  localparam int unsigned IrqChanState = 3;
  localparam int unsigned IrqCommitDone = 4;
  localparam int unsigned IrqCommitRejected = 5;
  localparam int unsigned IrqReadback = 6;
  localparam int unsigned IrqAckRefused = 7;

  typedef struct packed {
    logic                safety;
    logic                apb_only;
    logic                key;
    logic                commit;
    logic [NumBanks-1:0] bank;
  } attr_t;

  typedef struct packed {
    logic  mapped;
    logic  table_window;
    logic  cfg;
    attr_t attr;
  } decode_t;

  function automatic logic in_range(addr_t addr, addr_t base, int unsigned words);
    return (addr >= base) && (32'(addr) < 32'(base) + 4 * words);
  endfunction

  function automatic decode_t decode(addr_t addr);
    decode_t dec;
    dec = '0;
    if (addr < 16'h060) begin
      dec.mapped = addr <= AddrPulseFail;
    end else if (addr < AddrCommitCtrl) begin
      dec.mapped = addr < AddrRxStatus + addr_t'(4 * NumChan) ||
          (addr >= AddrCmpStatus && addr <= AddrOutFrames);
    end else if (addr <= AddrCrcCalcLast) begin
      dec.mapped = 1'b1;
      dec.cfg    = 1'b1;
    end else begin
      dec.cfg = in_range(addr, AddrCoreShadow, CoreCfgWords) ||
          in_range(addr, AddrCoreActive, CoreCfgWords);
      dec.table_window = in_range(addr, AddrAnalogBase, AnalogWindowWords) ||
          in_range(addr, AddrJobsBase, JobsWindowWords);
      dec.mapped = dec.cfg || dec.table_window;
    end

    // attributes
    case (addr)
      AddrAckArm, AddrAckConfirm, AddrMaintArm, AddrMaintConfirm: begin
        dec.attr.apb_only = 1'b1;
        dec.attr.key      = 1'b1;
      end
      AddrChanCmd, AddrPulseCmd, AddrPulseMask: dec.attr.safety = 1'b1;
      AddrCommitCtrl: begin
        dec.attr.safety = 1'b1;
        dec.attr.commit = 1'b1;
      end
      AddrCoreCrc: begin
        dec.attr.safety         = 1'b1;
        dec.attr.bank[BankCore] = 1'b1;
      end
      AddrAnalogCrc: begin
        dec.attr.safety           = 1'b1;
        dec.attr.bank[BankAnalog] = 1'b1;
      end
      AddrJobsCrc: begin
        dec.attr.safety         = 1'b1;
        dec.attr.bank[BankJobs] = 1'b1;
      end
      default:                                  ;
    endcase
    if (in_range(addr, AddrCoreShadow, CoreCfgWords)) begin
      dec.attr.safety         = 1'b1;
      dec.attr.bank[BankCore] = 1'b1;
    end
    if (dec.table_window) begin
      dec.attr.safety = 1'b1;
      dec.attr.bank   = NumBanks'(1) << ((addr >= AddrJobsBase) ? BankJobs : BankAnalog);
    end
    return dec;
  endfunction

  // bus state
  logic ready_q;
  logic [NumBanks-1:0] lock;
  logic gate_open;
  logic tab_idle;
  logic tab_done;
  word_t tab_rdata;

  assign gate_open = status_i.tripped || status_i.maintenance;

  // Every refused write completes with an error and no effect. Strobes matter only for the
  // key registers, where a partial key is refused rather than ignored.
  function automatic logic refused(
      logic mapped, attr_t attr, logic write, logic [NumBanks-1:0] requested, logic full_strobes,
      logic privileged, logic from_port, logic [NumBanks-1:0] locked, logic port_open);
    return !mapped || (write && (
        (!from_port && (attr.safety || attr.apb_only) && !privileged) ||
        (attr.key && !full_strobes) || ((attr.bank & locked) != '0) ||
        (attr.commit && (requested & locked) != '0) ||
        (from_port && (attr.apb_only || (attr.safety && !port_open)))));
  endfunction

  // APB
  addr_t apb_addr;
  decode_t apb_dec;
  logic apb_setup;
  logic apb_access;
  logic apb_err;
  logic apb_table;
  logic apb_tab_busy_q;
  logic apb_tab_start;
  logic apb_reg_write;

  // word addresses
  assign apb_addr = {paddr_i[15:2], 2'b00};
  assign apb_dec = decode(apb_addr);
  assign apb_setup = psel_i && !penable_i;
  assign apb_access = psel_i && penable_i && ready_q;
  assign apb_err = refused(
      apb_dec.mapped,
      apb_dec.attr,
      pwrite_i,
      pstrb_i[0] ? pwdata_i[NumBanks-1:0] : '0,
      pstrb_i == 4'hF,
      pprot_i[0],
      1'b0,
      lock,
      gate_open
  );
  assign apb_table = apb_dec.table_window && !apb_err;

  assign apb_tab_start = apb_access && apb_table && !apb_tab_busy_q && tab_idle;
  assign apb_reg_write = apb_access && pwrite_i && !apb_err && !apb_dec.table_window;

  assign pready_o = apb_access && (!apb_table || (apb_tab_busy_q && tab_done));
  assign pslverr_o = apb_access && apb_err;

  // The diagnostic port is served in clocks that no APB access phase uses.
  addr_t dap_addr;
  decode_t dap_dec;
  logic dap_err;
  logic dap_table;
  logic dap_gnt;
  logic dap_reg_op;
  logic dap_tab_start;
  logic dap_tab_busy_q;
  logic dap_rvalid_q;
  word_t dap_rdata_q;
  logic dap_err_q;

  assign dap_addr = {dap_addr_i[15:2], 2'b00};
  assign dap_dec = decode(dap_addr);
  assign dap_err = refused(
      dap_dec.mapped,
      dap_dec.attr,
      dap_we_i,
      dap_wdata_i[NumBanks-1:0],
      1'b1,
      1'b0,
      1'b1,
      lock,
      gate_open
  );
  assign dap_table = dap_dec.table_window && !dap_err;

  assign dap_gnt = dap_req_i && ready_q && !apb_access && !dap_tab_busy_q &&
      (!dap_table || (tab_idle && !(apb_setup && apb_dec.table_window)));
  assign dap_reg_op = dap_gnt && !dap_table;
  assign dap_tab_start = dap_gnt && dap_table;

  // shared read and write port
  addr_t reg_addr;
  logic reg_cfg;
  word_t reg_wdata;
  logic [3:0] reg_strb;
  word_t reg_wmask;
  logic reg_write;
  word_t reg_rdata;
  word_t cfg_rdata;

  assign reg_addr  = apb_access ? apb_addr : dap_addr;
  assign reg_cfg   = apb_access ? apb_dec.cfg : dap_dec.cfg;
  assign reg_wdata = apb_access ? pwdata_i : dap_wdata_i;
  assign reg_strb  = apb_access ? pstrb_i : 4'hF;
  assign reg_write = apb_reg_write || (dap_reg_op && dap_we_i && !dap_err);

  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign reg_wmask[8*b+:8] = {8{reg_strb[b]}};
  end

  // control registers
  sw_cmd_t cmd_q;
  sw_cmd_t cmd_d;
  sw_cmd_t cmd_new;
  logic restart_refused_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_status_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_enable_d;
  logic [NumIrq-1:0] irq_event;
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

  assign write_ack_arm = reg_write && reg_addr == AddrAckArm && reg_wdata == KeyAckArm;
  assign write_ack_confirm = reg_write && reg_addr == AddrAckConfirm && reg_wdata == KeyAckConfirm;
  assign write_maint_arm = reg_write && reg_addr == AddrMaintArm && reg_wdata == KeyMaintArm;
  assign write_maint_confirm = reg_write && reg_addr == AddrMaintConfirm &&
      reg_wdata == KeyMaintConfirm;
  assign write_sw_trip = reg_write && reg_addr == AddrSwTrip && reg_strb[0] && reg_wdata[0];
  assign write_chan_cmd = reg_write && reg_addr == AddrChanCmd && reg_strb[0];

  // channel commands
  assign chan_mask = reg_wdata[NumChan-1:0];
  assign chan_cmd = chan_cmd_e'(reg_wdata[5:4]);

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
  end

  // interrupt sources
  logic prev_valid_q;
  logic prev_tripped_q;
  logic [NumTripCauses-1:0] prev_latched_q;
  sys_mode_e prev_mode_q;
  chan_state_e [NumChan-1:0] prev_state_q;
  logic [NumGroups-1:0] prev_alarm_q;
  logic [3:1] prev_refused_q;
  logic commit_done;
  logic commit_rejected;

  always_comb begin
    irq_event                    = '0;
    irq_event[IrqTrip]           = (status_i.trip_latched & ~prev_latched_q) != '0;
    irq_event[IrqRelease]        = prev_tripped_q && !status_i.tripped;
    irq_event[IrqMode]           = status_i.health.mode != prev_mode_q;
    irq_event[IrqChanState]      = status_i.health.state != prev_state_q;
    irq_event[IrqReadback]       = (status_i.readback_alarm & ~prev_alarm_q) != '0;
    irq_event[IrqAckRefused]     = (status_i.ack_status[3:1] & ~prev_refused_q) != '0;
    irq_event                    = prev_valid_q ? irq_event : '0;
    irq_event[IrqCommitDone]     = commit_done;
    irq_event[IrqCommitRejected] = commit_rejected;

    // An event in the clock of its clear is kept.
    irq_status_d                 = irq_status_q;
    irq_enable_d                 = irq_enable_q;
    if (reg_write && reg_addr == AddrIrqStatus) begin
      irq_status_d = irq_status_q & ~(reg_wdata[NumIrq-1:0] & reg_wmask[NumIrq-1:0]);
    end
    if (reg_write && reg_addr == AddrIrqEnable) begin
      irq_enable_d = (irq_enable_q & ~reg_wmask[NumIrq-1:0]) |
          (reg_wdata[NumIrq-1:0] & reg_wmask[NumIrq-1:0]);
    end
    irq_status_d = irq_status_d | irq_event;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q           <= 1'b0;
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
      prev_refused_q    <= '0;
    end else begin
      ready_q         <= 1'b1;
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

      if (pulse_cmd_taken_i) begin
        pulse_armed_q <= 1'b0;
      end
      if (reg_write && reg_addr == AddrPulseCmd) begin
        if (reg_strb[0]) begin
          pulse_group_q <= reg_wdata[GroupWidth-1:0];
        end
        if (reg_strb[3]) begin
          pulse_armed_q <= reg_wdata[31];
        end
      end
      if (reg_write && reg_addr == AddrPulseMask) begin
        pulse_mask_q <= (pulse_mask_q & ~reg_wmask) | (reg_wdata & reg_wmask);
      end

      prev_valid_q   <= 1'b1;
      prev_tripped_q <= status_i.tripped;
      prev_latched_q <= status_i.trip_latched;
      prev_mode_q    <= status_i.health.mode;
      prev_state_q   <= status_i.health.state;
      prev_alarm_q   <= status_i.readback_alarm;
      prev_refused_q <= status_i.ack_status[3:1];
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
    reg_rdata = '0;
    case (reg_addr)
      AddrId:             reg_rdata = IdValue;
      AddrVersion:        reg_rdata = VersionValue;
      AddrStatus: begin
        reg_rdata[0]    = status_i.tripped;
        reg_rdata[1]    = status_i.maintenance;
        reg_rdata[4:2]  = status_i.health.mode;
        reg_rdata[5]    = status_i.health.voting == '0;
        reg_rdata[7]    = status_i.trip_frame_accepted;
        reg_rdata[11:8] = status_i.ack_status;
      end
      AddrCycle:          reg_rdata = status_i.cycle;
      AddrEvalCycle:      reg_rdata = status_i.eval_cycle;
      AddrChanState: begin
        for (int c = 0; c < NumChan; c++) begin
          reg_rdata[4*c+:StateWidth] = chan_states[StateWidth*c+:StateWidth];
        end
      end
      AddrVoting: begin
        reg_rdata[NumChan-1:0]         = status_i.health.voting;
        reg_rdata[2*NumChan-1:NumChan] = status_i.cmp.compared;
      end
      AddrTripCause:      reg_rdata = 32'(status_i.trip_latched);
      AddrTripPresent:    reg_rdata = 32'(status_i.trip_present);
      AddrCmdStatus: begin
        reg_rdata[3:0] = cmd_q.isolate;
        reg_rdata[7:4] = cmd_q.resync;
        reg_rdata[8]   = cmd_q.restart;
        reg_rdata[9]   = restart_refused_q;
      end
      AddrIrqStatus:      reg_rdata = 32'(irq_status_q);
      AddrIrqEnable:      reg_rdata = 32'(irq_enable_q);
      AddrPulseCmd: begin
        reg_rdata[GroupWidth-1:0] = pulse_group_q;
        reg_rdata[31]             = pulse_armed_q;
      end
      AddrPulseMask:      reg_rdata = pulse_mask_q;
      AddrPulseResult: begin
        reg_rdata[0]   = status_i.pulse_result.valid;
        reg_rdata[1]   = status_i.pulse_result.pass;
        reg_rdata[6:2] = status_i.pulse_result.group;
      end
      AddrPulseFail:      reg_rdata = status_i.pulse_result.fail_mask;
      AddrCmpStatus: begin
        reg_rdata[3:0]   = status_i.cmp.compared;
        reg_rdata[7:4]   = status_i.cmp.hash_attr;
        reg_rdata[11:8]  = status_i.cmp.hash_major;
        reg_rdata[12]    = status_i.cmp.hash_split;
        reg_rdata[19:16] = status_i.cmp.demand_attr;
        reg_rdata[23:20] = status_i.cmp.demand_major;
        reg_rdata[27:24] = status_i.cmp.input_attr;
        reg_rdata[31:28] = status_i.cmp.analog_attr;
      end
      AddrAlarms:         reg_rdata = {status_i.analog_alarms, status_i.xcheck_alarms};
      AddrProbation:      reg_rdata = 32'(status_i.probation_count);
      AddrPersist:        reg_rdata = status_i.persist_count;
      AddrDegraded:       reg_rdata = status_i.degraded_remaining;
      AddrLatency:        reg_rdata = {status_i.eval_latency_max, status_i.eval_latency};
      AddrEcc:            reg_rdata = {status_i.ecc_uncorrectable, status_i.ecc_corrected};
      AddrReadbackAlarm:  reg_rdata = status_i.readback_alarm;
      AddrReadbackFaults: reg_rdata = 32'(status_i.readback_faults);
      AddrOutFrames:      reg_rdata = status_i.output_frames;
      default: begin
        for (int c = 0; c < NumChan; c++) begin
          if (reg_addr == AddrRxStatus + addr_t'(4 * c)) begin
            reg_rdata[RxStatusWidth-1:0] = rx_states[RxStatusWidth*c+:RxStatusWidth];
          end
        end
        if (reg_cfg) begin
          reg_rdata = cfg_rdata;
        end
      end
    endcase
  end

  assign prdata_o = (apb_access && !pwrite_i && pready_o && !apb_err) ?
      (apb_table ? tab_rdata : reg_rdata) : '0;

  // configuration banks and tables
  logic tab_start;
  logic tab_we;
  addr_t tab_addr;
  word_t tab_wdata;
  logic [3:0] tab_strb;

  assign tab_start = apb_tab_start || dap_tab_start;
  assign tab_we    = apb_tab_start ? pwrite_i : dap_we_i;
  assign tab_addr  = apb_tab_start ? apb_addr : dap_addr;
  assign tab_wdata = apb_tab_start ? pwdata_i : dap_wdata_i;
  assign tab_strb  = apb_tab_start ? pstrb_i : 4'hF;

  ery_regfile_cfg u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (reg_write && reg_cfg),
      .wr_addr_i        (reg_addr[CfgAddrWidth+1:2]),
      .wr_data_i        (reg_wdata),
      .wr_strb_i        (reg_strb),
      .rd_addr_i        (reg_addr[CfgAddrWidth+1:2]),
      .rd_data_o        (cfg_rdata),
      .lock_o           (lock),
      .commit_done_o    (commit_done),
      .commit_rejected_o(commit_rejected),
      .tab_start_i      (tab_start),
      .tab_we_i         (tab_we),
      .tab_jobs_i       (tab_addr >= AddrJobsBase),
      .tab_word_i       (tab_addr[TabWordWidth+1:2]),
      .tab_wdata_i      (tab_wdata),
      .tab_strb_i       (tab_strb),
      .tab_idle_o       (tab_idle),
      .tab_done_o       (tab_done),
      .tab_rdata_o      (tab_rdata),
      .cfg_boundary_i   (cfg_boundary_i),
      .core_cfg_o       (core_cfg_o),
      .atab_re_i        (atab_re_i),
      .atab_addr_i      (atab_addr_i),
      .atab_rdata_o     (atab_rdata_o),
      .atab_uncorr_o    (atab_uncorr_o)
  );

  // the job table has no reader yet
  assign ecc_uncorr_o = 1'b0;

  // table ownership and port responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_tab_busy_q <= 1'b0;
      dap_tab_busy_q <= 1'b0;
      dap_rvalid_q   <= 1'b0;
      dap_rdata_q    <= '0;
      dap_err_q      <= 1'b0;
    end else begin
      if (apb_tab_start) begin
        apb_tab_busy_q <= 1'b1;
      end else if (tab_done) begin
        apb_tab_busy_q <= 1'b0;
      end
      if (dap_tab_start) begin
        dap_tab_busy_q <= 1'b1;
      end else if (tab_done) begin
        dap_tab_busy_q <= 1'b0;
      end

      dap_rvalid_q <= dap_reg_op || (dap_tab_busy_q && tab_done);
      dap_err_q    <= dap_reg_op && dap_err;
      if (dap_reg_op) begin
        dap_rdata_q <= (dap_we_i || dap_err) ? '0 : reg_rdata;
      end else if (dap_tab_busy_q && tab_done) begin
        dap_rdata_q <= dap_we_i ? '0 : tab_rdata;
      end
    end
  end

  assign dap_gnt_o    = dap_gnt;
  assign dap_rvalid_o = dap_rvalid_q;
  assign dap_rdata_o  = dap_rdata_q;
  assign dap_err_o    = dap_err_q;

  // unused inputs
  logic unused_bits;
  assign unused_bits = ^{paddr_i[1:0], pprot_i[2:1], dap_addr_i[1:0]};

  logic unused_status;
  assign unused_status = ^{status_i.health.startup, status_i.health.trip_no_voter,
                           status_i.health.trip_degraded, status_i.health.trip_hash_split};

  `ERY_ASSERT(ApbHeld_A, apb_access && !pready_o |=> psel_i && penable_i, clk_i, rst_ni)
  `ERY_ASSERT(ApbStable_A, apb_access && !pready_o |=> $stable({paddr_i, pwrite_i, pwdata_i,
                                                                pstrb_i, pprot_i}), clk_i, rst_ni)
  `ERY_ASSERT(ApbSetupFirst_A, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `ERY_ASSERT(RegisterNoWait_A, apb_access && !apb_table |-> pready_o, clk_i, rst_ni)
  `ERY_ASSERT(OneTableOwner_A, !(apb_tab_busy_q && dap_tab_busy_q), clk_i, rst_ni)
  `ERY_ASSERT(OneWriter_A, !(apb_reg_write && dap_reg_op), clk_i, rst_ni)
  `ERY_ASSERT(TableStartIdle_A, tab_start |-> tab_idle, clk_i, rst_ni)
  `ERY_ASSERT(ErrorOnlyWithReady_A, pslverr_o |-> pready_o, clk_i, rst_ni)
  `ERY_ASSERT(DapHeld_A, dap_req_i && !dap_gnt_o |=> dap_req_i, clk_i, rst_ni)
  `ERY_ASSERT(DapStable_A, dap_req_i && !dap_gnt_o |=> $stable({dap_we_i, dap_addr_i, dap_wdata_i}),
              clk_i, rst_ni)
  `ERY_ASSERT(PulsesOneClock_A, !(ack_arm_o && ack_confirm_o) && !(maint_arm_o && maint_confirm_o),
              clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(ResponseKnown_A, {pready_o, pslverr_o, dap_gnt_o, dap_rvalid_o, irq_o}, clk_i,
                    rst_ni)

endmodule
