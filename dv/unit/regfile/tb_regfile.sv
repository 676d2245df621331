module tb_regfile;
  import ery_pkg::*;
  import ery_ecc_pkg::*;

  localparam int unsigned Seed = 32'h4E6_0001;
  localparam longint unsigned WatchdogClocks = 2_000_000;
  localparam int unsigned CoreWords = 25;
  localparam int unsigned AnalogPoints = 256;
  localparam int unsigned Jobs = 128;

  // register offsets, typed in from the register map
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegVersion = 16'h004;
  localparam logic [15:0] RegStatus = 16'h008;
  localparam logic [15:0] RegAckArm = 16'h024;
  localparam logic [15:0] RegAckConfirm = 16'h028;
  localparam logic [15:0] RegSwTrip = 16'h02C;
  localparam logic [15:0] RegMaintArm = 16'h030;
  localparam logic [15:0] RegMaintConfirm = 16'h034;
  localparam logic [15:0] RegChanCmd = 16'h038;
  localparam logic [15:0] RegCmdStatus = 16'h03C;
  localparam logic [15:0] RegIrqStatus = 16'h040;
  localparam logic [15:0] RegIrqEnable = 16'h044;
  localparam logic [15:0] RegPulseCmd = 16'h048;
  localparam logic [15:0] RegPulseMask = 16'h04C;
  localparam logic [15:0] RegCommitCtrl = 16'h100;
  localparam logic [15:0] RegCommitStatus = 16'h104;
  localparam logic [15:0] RegCrcBase = 16'h108;
  localparam logic [15:0] RegCrcCalcBase = 16'h114;
  localparam logic [15:0] RegCoreShadow = 16'h200;
  localparam logic [15:0] RegCoreActive = 16'h300;
  localparam logic [15:0] RegAnalogBase = 16'h1000;
  localparam logic [15:0] RegJobsBase = 16'h2000;
  localparam logic [15:0] RegWindowBase = 16'h0400;
  localparam logic [15:0] RegPeerCmd = 16'h0904;
  localparam logic [15:0] RegPairCmd = 16'h0A04;
  localparam int unsigned UnitIrqBits = 7;
  localparam int unsigned IrqBitAckRefused = 7;

  localparam logic [31:0] KeyAckArm = 32'hA5A5_5A5A;
  localparam logic [31:0] KeyAckConfirm = 32'h5A5A_A5A5;
  localparam logic [31:0] KeyMaintArm = 32'h4D41_494E;
  localparam logic [31:0] KeyMaintConfirm = 32'h434F_4E46;

  localparam logic [2:0] Privileged = 3'b001;
  localparam logic [2:0] User = 3'b000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic dap_req = 1'b0;
  logic dap_we = 1'b0;
  logic [15:0] dap_addr = '0;
  logic [31:0] dap_wdata = '0;
  logic dap_gnt;
  logic dap_rvalid;
  logic [31:0] dap_rdata;
  logic dap_err;
  logic [1:0] dap_err_reason;
  win_req_t [NumWindows-1:0] win_req;
  win_rsp_t [NumWindows-1:0] win_rsp;
  logic [NumIrq-1:0] unit_irq = '0;
  logic pair_irq = 1'b0;
  logic standby = 1'b0;
  pair_cfg_t pair_cfg;
  logic [2:0][31:0] crc_pending;
  logic [2:0] matched;
  logic [2:0] swap_allow = '0;
  logic [2:0] swap_reject = '0;
  status_t status = '0;
  logic cfg_boundary = 1'b0;
  logic idle = 1'b0;
  logic jtab_re = 1'b0;
  logic [6:0] jtab_addr = '0;
  logic jtab_rvalid;
  job_entry_t jtab_rdata;
  logic jtab_uncorr;
  logic cfg_re = 1'b0;
  logic [1:0] cfg_bank = '0;
  logic [8:0] cfg_addr = '0;
  logic cfg_rvalid;
  logic [31:0] cfg_rdata;
  logic cfg_uncorr;
  logic [2:0][31:0] cfg_crc_ref;
  logic jobs_commit;
  logic atab_mt_req = 1'b0;
  logic atab_mt_gnt;
  logic atab_mt_access = 1'b0;
  logic atab_mt_we = 1'b0;
  logic [8:0] atab_mt_addr = '0;
  logic [71:0] atab_mt_wdata = '0;
  logic [71:0] atab_mt_rdata;
  logic jtab_mt_req = 1'b0;
  logic jtab_mt_gnt;
  logic jtab_mt_access = 1'b0;
  logic jtab_mt_we = 1'b0;
  logic [7:0] jtab_mt_addr = '0;
  logic [71:0] jtab_mt_wdata = '0;
  logic [71:0] jtab_mt_rdata;
  core_cfg_t core_cfg;
  logic atab_re = 1'b0;
  logic [6:0] atab_addr = '0;
  analog_entry_t [1:0] atab_rdata;
  logic atab_uncorr;
  sw_cmd_t cmd;
  logic cmd_taken = 1'b0;
  logic sw_trip;
  logic ack_arm;
  logic ack_confirm;
  logic maint_arm;
  logic maint_confirm;
  pulse_cmd_t pulse_cmd;
  logic pulse_cmd_taken = 1'b0;
  logic ecc_uncorr;
  logic irq;

  ery_regfile dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .dap_req_i        (dap_req),
      .dap_we_i         (dap_we),
      .dap_addr_i       (dap_addr),
      .dap_wdata_i      (dap_wdata),
      .dap_gnt_o        (dap_gnt),
      .dap_rvalid_o     (dap_rvalid),
      .dap_rdata_o      (dap_rdata),
      .dap_err_o        (dap_err),
      .dap_err_reason_o (dap_err_reason),
      .win_req_o        (win_req),
      .win_rsp_i        (win_rsp),
      .unit_irq_i       (unit_irq),
      .pair_irq_i       (pair_irq),
      .standby_i        (standby),
      .status_i         (status),
      .cfg_boundary_i   (cfg_boundary),
      .idle_i           (idle),
      .core_cfg_o       (core_cfg),
      .pair_cfg_o       (pair_cfg),
      .crc_pending_o    (crc_pending),
      .matched_o        (matched),
      .swap_allow_i     (swap_allow),
      .swap_reject_i    (swap_reject),
      .atab_re_i        (atab_re),
      .atab_addr_i      (atab_addr),
      .atab_rdata_o     (atab_rdata),
      .atab_uncorr_o    (atab_uncorr),
      .jtab_re_i        (jtab_re),
      .jtab_addr_i      (jtab_addr),
      .jtab_rvalid_o    (jtab_rvalid),
      .jtab_rdata_o     (jtab_rdata),
      .jtab_uncorr_o    (jtab_uncorr),
      .cfg_re_i         (cfg_re),
      .cfg_bank_i       (cfg_bank),
      .cfg_addr_i       (cfg_addr),
      .cfg_rvalid_o     (cfg_rvalid),
      .cfg_rdata_o      (cfg_rdata),
      .cfg_uncorr_o     (cfg_uncorr),
      .cfg_crc_ref_o    (cfg_crc_ref),
      .jobs_commit_o    (jobs_commit),
      .atab_mt_req_i    (atab_mt_req),
      .atab_mt_gnt_o    (atab_mt_gnt),
      .atab_mt_access_i (atab_mt_access),
      .atab_mt_we_i     (atab_mt_we),
      .atab_mt_addr_i   (atab_mt_addr),
      .atab_mt_wdata_i  (atab_mt_wdata),
      .atab_mt_rdata_o  (atab_mt_rdata),
      .jtab_mt_req_i    (jtab_mt_req),
      .jtab_mt_gnt_o    (jtab_mt_gnt),
      .jtab_mt_access_i (jtab_mt_access),
      .jtab_mt_we_i     (jtab_mt_we),
      .jtab_mt_addr_i   (jtab_mt_addr),
      .jtab_mt_wdata_i  (jtab_mt_wdata),
      .jtab_mt_rdata_o  (jtab_mt_rdata),
      .cmd_o            (cmd),
      .cmd_taken_i      (cmd_taken),
      .sw_trip_o        (sw_trip),
      .ack_arm_o        (ack_arm),
      .ack_confirm_o    (ack_confirm),
      .maint_arm_o      (maint_arm),
      .maint_confirm_o  (maint_confirm),
      .pulse_cmd_o      (pulse_cmd),
      .pulse_cmd_taken_i(pulse_cmd_taken),
      .ecc_uncorr_o     (ecc_uncorr),
      .irq_o            (irq)
  );

  int errors = 0;
  int unsigned seed_value = Seed;
  longint unsigned cycles = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycles, msg);
  endtask

  initial begin
    #(10.0 * WatchdogClocks);
    $error("watchdog expired");
    $finish;
  end

  function automatic logic [31:0] crc_word(logic [31:0] crc, logic [31:0] word);
    for (int b = 0; b < 4; b++) begin
      crc = crc ^ {24'h0, word[8*b+:8]};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  function automatic int offset(logic [15:0] addr, logic [15:0] base);
    return int'(addr) - int'(base);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] new_word,
                                        logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) begin
        old_word[8*b+:8] = new_word[8*b+:8];
      end
    end
    return old_word;
  endfunction

  // --------------------------------------------------------------------------------------------
  // register model

  logic [31:0] core_shadow[CoreWords];
  logic [31:0] core_active[CoreWords];
  logic [31:0] crc_expected[3];
  logic [31:0] crc_calc[3];
  int commit_state[3];
  int commit_result[3];
  logic [31:0] commit_crc[3];
  int commit_outcome[3];
  logic [63:0] analog_m[2][AnalogPoints];
  logic [63:0] jobs_m[2][Jobs];
  int analog_active;
  int jobs_active;
  logic [15:0] irq_m;
  logic [15:0] irq_enable_m;
  bit pulse_armed;
  logic [4:0] pulse_group;
  logic [31:0] pulse_mask;
  logic [3:0] cmd_isolate;
  logic [3:0] cmd_resync;
  bit cmd_restart;
  bit restart_refused;
  int pulses_expected[5];
  int pulses_seen[5];
  int table_reads;
  int table_writes;
  int refused_writes;
  int commits_done;
  int commits_rejected;
  int dap_accesses;
  int reasons_seen[4];
  logic [31:0] win_mem[NumWindows][64];
  int win_elapsed[NumWindows];
  int win_delay[NumWindows];
  win_req_t win_held[NumWindows];
  logic [2:0] win_expect_apb;
  logic [2:0] win_expect_dap;
  int win_apb_delay;
  int win_apb_done;
  int win_dap_done;
  int win_waits_seen[10];
  logic [31:0] crc_ref_m[3];
  int jobs_commits_expected;
  int jobs_commits_seen;
  int jobs_commits_total;
  int jtab_reads;
  int cfg_reads;
  int march_steps;

  task automatic core_reset_values();
    logic [31:0] values[CoreWords];
    values[0]  = 32'd64_000;
    values[1]  = 32'd2_000;
    values[2]  = 32'd48_000;
    values[3]  = 32'd3;
    values[4]  = 32'd3;
    values[5]  = 32'd0;
    values[6]  = 32'd0;
    values[7]  = 32'd64;
    values[8]  = 32'd1_000;
    values[9]  = 32'd16_000;
    values[10] = 32'd112_000;
    values[11] = 32'd640_000;
    values[12] = 32'd16;
    values[13] = 32'h0000_0300;
    values[14] = 32'd0;
    values[15] = 32'd300_000;
    values[16] = 32'd0;
    values[17] = 32'd0;
    values[18] = 32'h1010_0300;
    values[19] = 32'd3_200;
    values[20] = 32'd0;
    values[21] = 32'd0;
    values[22] = 32'd64;
    values[23] = 32'd256;
    values[24] = 32'd1_024;
    for (int i = 0; i < CoreWords; i++) begin
      core_shadow[i] = values[i];
      core_active[i] = values[i];
    end
  endtask

  task automatic model_reset();
    core_reset_values();
    for (int b = 0; b < 3; b++) begin
      crc_expected[b] = '0;
      crc_calc[b] = '0;
      commit_state[b] = 0;
      commit_result[b] = 0;
    end
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p < AnalogPoints; p++) analog_m[k][p] = '0;
      for (int j = 0; j < Jobs; j++) jobs_m[k][j] = '0;
    end
    analog_active = 0;
    jobs_active = 0;
    irq_m = '0;
    irq_enable_m = '0;
    pulse_armed = 1'b0;
    pulse_group = '0;
    pulse_mask = '0;
    cmd_isolate = '0;
    cmd_resync = '0;
    cmd_restart = 1'b0;
    restart_refused = 1'b0;
    jobs_commits_expected = 0;
    jobs_commits_seen = 0;
    reset_crc_refs();
  endtask

  function automatic bit core_rules_ok();
    longint unsigned period;
    longint unsigned open_at;
    longint unsigned close_at;
    period   = longint'(core_shadow[0]);
    open_at  = longint'(core_shadow[1]);
    close_at = longint'(core_shadow[2]);
    return period >= 64_000 && period <= 6_400_000 && open_at < close_at && close_at < period &&
        close_at - open_at + 1 >= 1024 && core_shadow[3] >= 1 && core_shadow[3] <= 255 &&
        core_shadow[4] >= 1 && core_shadow[4] <= 15 && core_shadow[9] < core_shadow[10] &&
        core_shadow[11] != 0 && core_shadow[15] >= 1 && core_shadow[15] <= 1_048_575 &&
        core_shadow[13][15:8] != 0 && pair_rules_ok();
  endfunction

  function automatic bit pair_rules_ok();
    longint unsigned span;
    bit fields;
    fields = core_shadow[18][15:8] >= 2 && core_shadow[18][23:16] != 0 &&
        core_shadow[18][31:24] != 0 && core_shadow[19] >= 1 && core_shadow[19] <= 1_048_575 &&
        core_shadow[21] <= 65_535 && core_shadow[22] >= 1 && core_shadow[22] <= 65_535 &&
        core_shadow[23] >= 1 && core_shadow[23] <= 65_535 && core_shadow[24] >= 1 &&
        core_shadow[24] <= 16_383;
    if (!fields || !core_shadow[18][0]) return fields;
    span = longint'(core_shadow[2]) + longint'(core_shadow[22]) + longint'(core_shadow[24]) + 1024;
    return span < longint'(core_shadow[0]) &&
        64 * longint'(core_shadow[19]) >= 3 * longint'(core_shadow[0]) + 4096;
  endfunction

  function automatic logic [31:0] bank_crc(int bank);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    case (bank)
      0: for (int i = 0; i < CoreWords; i++) crc = crc_word(crc, core_shadow[i]);
      1: begin
        for (int p = 0; p < AnalogPoints; p++) begin
          crc = crc_word(crc, analog_m[1-analog_active][p][31:0]);
          crc = crc_word(crc, analog_m[1-analog_active][p][63:32]);
        end
      end
      default: begin
        for (int j = 0; j < Jobs; j++) begin
          crc = crc_word(crc, jobs_m[1-jobs_active][j][31:0]);
          crc = crc_word(crc, jobs_m[1-jobs_active][j][63:32]);
        end
      end
    endcase
    return ~crc;
  endfunction

  // register kinds
  localparam logic [2:0] K_NONE = 3'd0;
  localparam logic [2:0] K_RO = 3'd1;
  localparam logic [2:0] K_WO = 3'd2;
  localparam logic [2:0] K_RW = 3'd3;
  localparam logic [2:0] K_KEY = 3'd4;
  localparam logic [2:0] K_TABLE = 3'd5;
  localparam logic [2:0] K_WIN = 3'd6;

  typedef struct packed {
    logic mapped;
    logic [2:0] kind;
    logic safety;
    logic apb_only;
    logic banked;
    logic [1:0] bank;
  } reg_info_t;

  function automatic reg_info_t info(logic [15:0] addr);
    reg_info_t r;
    r.mapped = 1'b1;
    r.kind = K_RO;
    r.safety = 1'b0;
    r.apb_only = 1'b0;
    r.banked = 1'b0;
    r.bank = '0;
    addr[1:0] = 2'b00;
    if (addr <= 16'h020 || addr == RegCmdStatus || (addr >= 16'h050 && addr <= 16'h054) ||
        (addr >= 16'h060 && addr <= 16'h06C) || (addr >= 16'h070 && addr <= 16'h094) ||
        addr == RegCommitStatus || (addr >= 16'h114 && addr <= 16'h11C) ||
        (addr >= RegCoreActive && addr < RegCoreActive + 16'(4 * CoreWords))) begin
      r.kind = K_RO;
    end else if (addr == RegAckArm || addr == RegAckConfirm || addr == RegMaintArm ||
                 addr == RegMaintConfirm) begin
      r.kind = K_KEY;
      r.apb_only = 1'b1;
    end else if (addr == RegSwTrip) begin
      r.kind = K_WO;
    end else if (addr == RegChanCmd || addr == RegCommitCtrl) begin
      r.kind   = K_WO;
      r.safety = 1'b1;
    end else if (addr == RegIrqStatus || addr == RegIrqEnable) begin
      r.kind = K_RW;
    end else if (addr == RegPulseCmd || addr == RegPulseMask) begin
      r.kind   = K_RW;
      r.safety = 1'b1;
    end else if (addr >= RegCrcBase && addr <= RegCrcBase + 8) begin
      r.kind   = K_RW;
      r.safety = 1'b1;
      r.banked = 1'b1;
      r.bank   = 2'(offset(addr, RegCrcBase) / 4);
    end else if (addr >= RegCoreShadow && addr < RegCoreShadow + 16'(4 * CoreWords)) begin
      r.kind   = K_RW;
      r.safety = 1'b1;
      r.banked = 1'b1;
      r.bank   = 2'd0;
    end else if (addr >= RegAnalogBase && addr < RegAnalogBase + 16'h800) begin
      r.kind   = K_TABLE;
      r.safety = 1'b1;
      r.banked = 1'b1;
      r.bank   = 2'd1;
    end else if (addr >= RegJobsBase && addr < RegJobsBase + 16'h400) begin
      r.kind   = K_TABLE;
      r.safety = 1'b1;
      r.banked = 1'b1;
      r.bank   = 2'd2;
    end else if (addr >= RegWindowBase && addr < RegWindowBase + 16'h700) begin
      r.kind = K_WIN;
    end else begin
      r.mapped = 1'b0;
      r.kind   = K_NONE;
    end
    return r;
  endfunction

  // unit windows as the bench's units define them: words 0 to 7 read only, 8 to 47 read
  // and write, the rest unmapped, and word 2 of the tracker window and word 1 of the peer
  // link window S registers
  localparam int unsigned WinRoWords = 8;
  localparam int unsigned WinMappedWords = 48;

  function automatic int win_of(logic [15:0] addr);
    return (int'(addr) - int'(RegWindowBase)) / 256;
  endfunction

  function automatic int index_of(logic [15:0] addr);
    return int'(addr[7:2]);
  endfunction

  function automatic bit win_refused(int w, int index, bit write, bit safety_ok);
    if (index >= WinMappedWords) return 1'b1;
    if (write && w == int'(WIN_PEER) && index == 1) return !safety_ok;
    if (write && index < WinRoWords) return 1'b1;
    if (write && w == int'(WIN_PROOF) && index == 2 && !safety_ok) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                       logic [2:0] prot, bit from_dap);
    reg_info_t r;
    int bank;
    r = info(addr);
    if (standby && (addr[15:2] == RegChanCmd[15:2] || addr[15:2] == RegPulseCmd[15:2] ||
                    addr[15:2] == RegPeerCmd[15:2])) begin
      return 1'b1;
    end
    if (r.kind == K_WIN) begin
      return win_refused(win_of(addr), index_of(addr), 1'b1,
                         from_dap ? (status.tripped || status.maintenance) : prot[0]);
    end
    if (!r.mapped) return 1'b1;
    if (!from_dap && (r.safety || r.apb_only) && !prot[0]) return 1'b1;
    if (from_dap && r.apb_only) return 1'b1;
    if (from_dap && r.safety && !(status.tripped || status.maintenance)) return 1'b1;
    if (r.kind == K_KEY && strb != 4'hF) return 1'b1;
    bank = int'(r.bank);
    if (r.banked && commit_state[bank] != 0) return 1'b1;
    if (addr[15:2] == RegCommitCtrl[15:2] && strb[0]) begin
      for (int b = 0; b < 3; b++) begin
        if (data[b] && commit_state[b] != 0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // flat views of the per-channel status fields
  logic [11:0] status_states;
  logic [47:0] status_rx;

  assign status_states = status.health.state;
  assign status_rx = status.rx_status;

  // value a read must return, from the status inputs and the model
  function automatic logic [31:0] read_value(logic [15:0] addr);
    logic [31:0] v;
    logic [63:0] e;
    v = '0;
    addr[1:0] = 2'b00;
    case (addr)
      RegId: v = 32'h4552_5944;
      RegVersion: v = 32'h0000_0100;
      RegStatus: begin
        v[0] = status.tripped;
        v[1] = status.maintenance;
        v[4:2] = status.health.mode;
        v[5] = status.health.voting == 4'b0;
        v[7] = status.trip_frame_accepted;
        v[11:8] = status.ack_status;
      end
      16'h00C: v = status.cycle;
      16'h010: v = status.eval_cycle;
      16'h014: for (int c = 0; c < 4; c++) v[4*c+:3] = status_states[3*c+:3];
      16'h018: v = {24'h0, status.cmp.compared, status.health.voting};
      16'h01C: v = 32'(status.trip_latched);
      16'h020: v = 32'(status.trip_present);
      RegCmdStatus: v = {22'h0, restart_refused, cmd_restart, cmd_resync, cmd_isolate};
      RegIrqStatus: v = {16'h0, irq_m};
      RegIrqEnable: v = {16'h0, irq_enable_m};
      RegPulseCmd: v = {pulse_armed, 26'h0, pulse_group};
      RegPulseMask: v = pulse_mask;
      16'h050:
      v = {25'h0, status.pulse_result.group, status.pulse_result.pass, status.pulse_result.valid};
      16'h054: v = status.pulse_result.fail_mask;
      16'h060, 16'h064, 16'h068, 16'h06C: v = {20'h0, status_rx[12*(offset(addr, 16'h060)/4)+:12]};
      16'h070:
      v = {
        status.cmp.analog_attr,
        status.cmp.input_attr,
        status.cmp.demand_major,
        status.cmp.demand_attr,
        3'h0,
        status.cmp.hash_split,
        status.cmp.hash_major,
        status.cmp.hash_attr,
        status.cmp.compared
      };
      16'h074: v = {status.analog_alarms, status.xcheck_alarms};
      16'h078: begin
        v[19:0] = status.probation_count;
      end
      16'h07C: begin
        v = status.persist_count;
      end
      16'h080: v = status.degraded_remaining;
      16'h084: v = {status.eval_latency_max, status.eval_latency};
      16'h088: v = {status.ecc_uncorrectable, status.ecc_corrected};
      16'h08C: v = status.readback_alarm;
      16'h090: v = {16'h0, status.readback_faults};
      16'h094: v = status.output_frames;
      RegCommitStatus: begin
        for (int b = 0; b < 3; b++) begin
          v[4*b+:4] = {2'(commit_result[b]), 2'(commit_state[b])};
        end
      end
      default: begin
        if (addr >= RegCrcBase && addr <= RegCrcBase + 8) begin
          v = crc_expected[offset(addr, RegCrcBase)/4];
        end else if (addr >= RegCrcCalcBase && addr <= RegCrcCalcBase + 8) begin
          v = crc_calc[offset(addr, RegCrcCalcBase)/4];
        end else if (addr >= RegCoreShadow && addr < RegCoreShadow + 16'(4 * CoreWords)) begin
          v = core_shadow[offset(addr, RegCoreShadow)/4];
        end else if (addr >= RegCoreActive && addr < RegCoreActive + 16'(4 * CoreWords)) begin
          v = core_active[offset(addr, RegCoreActive)/4];
        end else if (addr >= RegAnalogBase && addr < RegAnalogBase + 16'h800) begin
          e = analog_m[1-analog_active][offset(addr, RegAnalogBase)/8];
          v = addr[2] ? e[63:32] : e[31:0];
        end else if (addr >= RegJobsBase && addr < RegJobsBase + 16'h400) begin
          e = jobs_m[1-jobs_active][offset(addr, RegJobsBase)/8];
          v = addr[2] ? e[63:32] : e[31:0];
        end else if (addr >= RegWindowBase && addr < RegWindowBase + 16'h700) begin
          v = win_refused(win_of(addr), index_of(addr), 1'b0, 1'b0) ? 32'h0 :
              win_mem[win_of(addr)][index_of(addr)];
        end
      end
    endcase
    return v;
  endfunction

  // write effect on the model, only for a write that was not refused
  task automatic apply_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    int p;
    int j;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    addr[1:0] = 2'b00;
    case (addr)
      RegAckArm: if (data == KeyAckArm) pulses_expected[0]++;
      RegAckConfirm: if (data == KeyAckConfirm) pulses_expected[1]++;
      RegMaintArm: if (data == KeyMaintArm) pulses_expected[2]++;
      RegMaintConfirm: if (data == KeyMaintConfirm) pulses_expected[3]++;
      RegSwTrip: if (strb[0] && data[0]) pulses_expected[4]++;
      RegChanCmd: begin
        if (strb[0]) begin
          case (data[5:4])
            2'd1: cmd_isolate |= data[3:0];
            2'd2: cmd_resync |= data[3:0];
            2'd3: cmd_restart = 1'b1;
            default: ;
          endcase
        end
      end
      // interrupt registers follow the bus in the clock-by-clock model
      RegIrqStatus, RegIrqEnable: ;
      RegPulseCmd: begin
        if (strb[0]) pulse_group = data[4:0];
        if (strb[3]) pulse_armed = data[31];
      end
      RegPulseMask: pulse_mask = merge(pulse_mask, data, strb);
      RegCommitCtrl: begin
        if (strb[0]) begin
          for (int b = 0; b < 3; b++) begin
            if (data[b]) begin
              commit_state[b] = 1;
              commit_crc[b] = bank_crc(b);
              commit_outcome[b] = (commit_crc[b] != crc_expected[b]) ? 2 :
                  (b == 0 && !core_rules_ok()) ? 3 : 0;
            end
          end
        end
      end
      default: begin
        if (addr >= RegCrcBase && addr <= RegCrcBase + 8) begin
          crc_expected[offset(addr, RegCrcBase)/4] =
              merge(crc_expected[offset(addr, RegCrcBase)/4], data, strb);
        end else if (addr >= RegCoreShadow && addr < RegCoreShadow + 16'(4 * CoreWords)) begin
          core_shadow[offset(addr, RegCoreShadow)/4] =
              merge(core_shadow[offset(addr, RegCoreShadow)/4], data, strb);
        end else if (addr >= RegAnalogBase && addr < RegAnalogBase + 16'h800) begin
          p = offset(addr, RegAnalogBase) / 8;
          if (addr[2]) begin
            analog_m[1-analog_active][p][63:32] =
                merge(analog_m[1-analog_active][p][63:32], data, strb);
          end else begin
            analog_m[1-analog_active][p][31:0] =
                merge(analog_m[1-analog_active][p][31:0], data, strb);
          end
        end else if (addr >= RegJobsBase && addr < RegJobsBase + 16'h400) begin
          j = offset(addr, RegJobsBase) / 8;
          if (addr[2]) begin
            jobs_m[1-jobs_active][j][63:32] = merge(jobs_m[1-jobs_active][j][63:32], data, strb);
          end else begin
            jobs_m[1-jobs_active][j][31:0] = merge(jobs_m[1-jobs_active][j][31:0], data, strb);
          end
        end
      end
    endcase
  endtask

  // --------------------------------------------------------------------------------------------
  // interrupt sources, followed clock by clock from the status inputs and the bus

  bit prev_valid;
  status_t prev;
  logic [15:0] commit_irq;
  bit apb_in_access;
  int irq_edges;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      prev_valid = 1'b0;
      commit_irq = '0;
      apb_in_access = 1'b0;
    end else begin
      logic [15:0] events;
      logic [31:0] mask;
      events = '0;
      events[14:7] = unit_irq[14:7];
      events[15] = pair_irq;
      if (prev_valid) begin
        events[0] = (status.trip_latched & ~prev.trip_latched) != '0;
        events[1] = prev.tripped && !status.tripped;
        events[2] = status.health.mode != prev.health.mode;
        events[3] = status.health.state != prev.health.state;
        events[6] = (status.readback_alarm & ~prev.readback_alarm) != '0;
      end
      if (events != '0) irq_edges++;

      // W1C and enable writes act in the first access clock, one clock before pready
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{pstrb[b]}};
      if (psel && penable && !apb_in_access && pwrite) begin
        if (paddr == RegIrqStatus) irq_m &= ~(pwdata[15:0] & mask[15:0]);
        if (paddr == RegIrqEnable) irq_enable_m = 16'(merge({16'h0, irq_enable_m}, pwdata, pstrb));
      end
      apb_in_access = psel && penable && !pready;
      if (dap_gnt && dap_we && dap_addr == RegIrqStatus) irq_m &= ~dap_wdata[15:0];
      if (dap_gnt && dap_we && dap_addr == RegIrqEnable) irq_enable_m = dap_wdata[15:0];
      irq_m |= events | commit_irq;
      commit_irq = '0;

      // commands taken by the decision
      if (cmd_taken) begin
        if (cmd_restart) restart_refused = !status.tripped;
        cmd_isolate = '0;
        cmd_resync  = '0;
        cmd_restart = 1'b0;
      end
      if (pulse_cmd_taken) pulse_armed = 1'b0;
      if (standby) begin
        cmd_isolate = '0;
        cmd_resync  = '0;
        cmd_restart = 1'b0;
        pulse_armed = 1'b0;
      end

      prev = status;
      prev_valid = 1'b1;

      // one-clock pulses
      if (ack_arm) pulses_seen[0]++;
      if (ack_confirm) pulses_seen[1]++;
      if (maint_arm) pulses_seen[2]++;
      if (maint_confirm) pulses_seen[3]++;
      if (sw_trip) pulses_seen[4]++;
    end
    cycles++;
  end

  // peer link fields as the register map places them
  peer_cfg_t peer_fields;

  assign peer_fields = peer_cfg(core_cfg);

  function automatic peer_cfg_t peer_expected(logic [31:0] ctrl, logic [31:0] map,
                                              logic [31:0] wdog, logic [31:0] tx_id,
                                              logic [31:0] rx_id);
    peer_cfg_t c;
    c.enable           = ctrl[0];
    c.trip_on_loss     = ctrl[1];
    c.auto_restart     = ctrl[2];
    c.startup_count    = ctrl[15:8];
    c.map[0].group     = map[4:0];
    c.map[0].enable    = map[5];
    c.map[0].action    = map[6];
    c.map[1].group     = map[12:8];
    c.map[1].enable    = map[13];
    c.map[1].action    = map[14];
    c.tx_group[0]      = map[20:16];
    c.tx_group[1]      = map[28:24];
    c.wdog             = wdog[19:0];
    c.tx_id            = tx_id;
    c.rx_id            = rx_id;
    return c;
  endfunction

  // outputs that follow the model every clock
  always @(posedge clk) begin
    if (rst_n) begin
      if (core_cfg.period != core_active[0] || core_cfg.win_open != core_active[1] ||
          core_cfg.win_close != core_active[2] || core_cfg.persist_limit != core_active[3] ||
          core_cfg.xcheck_filter != core_active[4] || core_cfg.group_1oo2 != core_active[5] ||
          core_cfg.auto_resync != core_active[6] || core_cfg.posttrip_records != core_active[7] ||
          core_cfg.degraded_cycles != core_active[8] || core_cfg.wdog_min != core_active[9] ||
          core_cfg.wdog_max != core_active[10] || core_cfg.ack_window != core_active[11] ||
          core_cfg.resync_timeout != core_active[12] || core_cfg.peer_ctrl != core_active[13] ||
          core_cfg.peer_map != core_active[14] || core_cfg.peer_wdog != core_active[15] ||
          core_cfg.peer_tx_id != core_active[16] || core_cfg.peer_rx_id != core_active[17]) begin
        fail("core_cfg_o differs from the active bank");
      end
      if (peer_fields != peer_expected(core_active[13], core_active[14], core_active[15],
                                       core_active[16], core_active[17])) begin
        fail($sformatf("peer link fields %p of the active bank", peer_fields));
      end
      if (pair_cfg.enable != core_active[18][0] ||
          pair_cfg.startup_count != core_active[18][15:8] ||
          pair_cfg.ready_count != core_active[18][23:16] ||
          pair_cfg.commit_wait != core_active[18][31:24] || pair_cfg.wdog != core_active[19][19:0] ||
          pair_cfg.id != core_active[20] || pair_cfg.latency != core_active[21][15:0] ||
          pair_cfg.slew != core_active[22][15:0] || pair_cfg.lock != core_active[23][15:0] ||
          pair_cfg.decide_limit != core_active[24][13:0]) begin
        fail($sformatf("pairing fields %p of the active bank", pair_cfg));
      end
      for (int b = 0; b < 3; b++) begin
        if (commit_state[b] != 1 && matched[b] != (commit_state[b] == 2)) begin
          fail($sformatf("matched_o[%0d] %0b in commit state %0d", b, matched[b], commit_state[b]));
        end
        if (matched[b] && crc_pending[b] != commit_crc[b]) begin
          fail($sformatf("pending CRC of bank %0d %08x, expected %08x", b, crc_pending[b],
                         commit_crc[b]));
        end
      end
      if (ecc_uncorr || atab_uncorr) begin
        fail("uncorrectable error flagged");
      end
      if (pready && !(psel && penable)) begin
        fail("pready outside an access phase");
      end
    end
  end

  // analog table reader port
  logic atab_re_q = 1'b0;
  logic [6:0] atab_addr_q;
  int atab_reads;

  always @(posedge clk) begin
    logic [63:0] e;
    if (rst_n && atab_re_q) begin
      for (int k = 0; k < 2; k++) begin
        e = analog_m[analog_active][2*atab_addr_q+k];
        if (atab_rdata[k].setpoint != e[15:0] || atab_rdata[k].hysteresis != e[31:16] ||
            atab_rdata[k].band != e[47:32] || atab_rdata[k].filter != e[55:48] ||
            atab_rdata[k].group != e[60:56] || atab_rdata[k].group_en != e[61] ||
            atab_rdata[k].high_trip != e[62] || atab_rdata[k].enable != e[63]) begin
          fail($sformatf("analog point %0d read %p", 2 * atab_addr_q + k, atab_rdata[k]));
        end
      end
      atab_reads++;
    end
    atab_re_q   <= atab_re && rst_n;
    atab_addr_q <= atab_addr;
  end

  // unit window responders, with a random delay of 0 to 7 clocks before ready
  always @* begin
    win_req_t request;
    win_rsp_t response;
    for (int w = 0; w < NumWindows; w++) begin
      request  = win_req[w];
      response = '0;
      if (request.valid && win_elapsed[w] >= win_delay[w]) begin
        response.ready = 1'b1;
        response.err = win_refused(w, int'(request.index), request.write, request.safety_ok);
        if (!request.write && !response.err) begin
          response.rdata = win_mem[w][request.index];
        end
      end
      win_rsp[w] = response;
    end
  end

  always @(posedge clk) begin
    logic [2:0] expected;
    if (!rst_n) begin
      for (int w = 0; w < NumWindows; w++) begin
        win_elapsed[w] <= 0;
        win_delay[w]   <= int'($urandom_range(7));
      end
    end else begin
      for (int w = 0; w < NumWindows; w++) begin
        if (win_req[w].valid) begin
          if (win_elapsed[w] == 0) begin
            win_held[w] = win_req[w];
            expected = win_req[w].port ? win_expect_dap : win_expect_apb;
            if (!expected[2] || win_req[w].write != expected[1] ||
                win_req[w].safety_ok != expected[0]) begin
              fail($sformatf("window %0d request %p, expected write %0b safety_ok %0b", w,
                             win_req[w], expected[1], expected[0]));
            end
          end else if (win_req[w] != win_held[w]) begin
            fail($sformatf("window %0d request changed while waiting", w));
          end
          if (win_rsp[w].ready) begin
            if (win_req[w].write && !win_rsp[w].err) begin
              win_mem[w][win_req[w].index] <= merge(win_mem[w][win_req[w].index],
                                                    win_req[w].wdata, win_req[w].strb);
            end
            if (win_req[w].port) begin
              win_dap_done++;
            end else begin
              win_apb_done++;
              win_apb_delay = win_delay[w];
            end
            win_waits_seen[win_delay[w]]++;
            win_elapsed[w] <= 0;
            win_delay[w]   <= int'($urandom_range(7));
          end else begin
            win_elapsed[w] <= win_elapsed[w] + 1;
          end
        end
      end
    end
  end

  // one window valid at most, and only while an access needs it
  // Icarus counts a concatenation of member selects wrongly, so the valid bits are gathered
  // first
  always @(posedge clk) begin
    logic [NumWindows-1:0] window_valid;
    window_valid = {win_req[0].valid, win_req[1].valid, win_req[2].valid, win_req[3].valid,
                    win_req[4].valid, win_req[5].valid, win_req[6].valid};
    if (rst_n && $countones(window_valid) > 1) begin
      fail("two windows requested at once");
    end
  end

  // job commits and the reference CRCs
  always @(posedge clk) begin
    if (rst_n && jobs_commit) jobs_commits_seen++;
  end

  task automatic check_crc_ref();
    for (int b = 0; b < 3; b++) begin
      if (cfg_crc_ref[b] != crc_ref_m[b]) begin
        fail($sformatf("cfg_crc_ref[%0d] = %08x, expected %08x", b, cfg_crc_ref[b], crc_ref_m[b]));
      end
    end
    if (jobs_commits_seen != jobs_commits_expected) begin
      fail($sformatf("%0d job table commits seen, expected %0d", jobs_commits_seen,
                     jobs_commits_expected));
      jobs_commits_seen = jobs_commits_expected;
    end
  endtask

  // CRC of the reset contents, from the model
  task automatic reset_crc_refs();
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < CoreWords; i++) crc = crc_word(crc, core_active[i]);
    crc_ref_m[0] = ~crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 2 * AnalogPoints; i++) crc = crc_word(crc, 32'h0);
    crc_ref_m[1] = ~crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 2 * Jobs; i++) crc = crc_word(crc, 32'h0);
    crc_ref_m[2] = ~crc;
  endtask

  // --------------------------------------------------------------------------------------------
  // bus functional models

  bit init_done_seen;
  bit contended;

  task automatic clock(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                     logic [2:0] prot, output logic [31:0] rdata, output bit err, output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    pprot = prot;
    clock();
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 2000) begin
        fail($sformatf("APB access to %04x never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // A table access waits longer only behind a port access to the tables.
  task automatic check_waits(logic [15:0] addr, bit err, int waits);
    reg_info_t r;
    r = info(addr);
    if (standby && err && addr[15:2] == RegPeerCmd[15:2]) begin
      if (waits != 1) begin
        fail($sformatf("refused window write at %04x took %0d wait states", addr, waits));
      end
    end else if (r.kind == K_TABLE && !err) begin
      if (init_done_seen && (waits < 2 || waits > (contended ? 30 : 8))) begin
        fail($sformatf("table access at %04x took %0d wait states", addr, waits));
      end
    end else if (r.kind == K_WIN && contended) begin
      if (waits < 1 || waits > 2 * WindowWaitMax + 1) begin
        fail($sformatf("window access at %04x took %0d wait states", addr, waits));
      end
    end else if (r.kind == K_WIN) begin
      if (waits != win_apb_delay + 1) begin
        fail($sformatf("window access at %04x took %0d wait states, unit delay %0d", addr, waits,
                       win_apb_delay));
      end
    end else if (waits != 1) begin
      fail($sformatf("register access at %04x took %0d wait states", addr, waits));
    end
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                    logic [2:0] prot = Privileged);
    logic [31:0] rdata;
    bit err;
    bit expect_err;
    int waits;
    reg_info_t r;
    expect_err = write_refused(addr, data, strb, prot, 1'b0);
    win_expect_apb = {1'b1, 1'b1, prot[0]};
    apb(1'b1, addr, data, strb, prot, rdata, err, waits);
    if (err != expect_err) begin
      fail($sformatf(
           "write %04x=%08x strb %04b prot %03b: pslverr %0b, expected %0b",
           addr,
           data,
           strb,
           prot,
           err,
           expect_err
           ));
    end
    check_waits(addr, err, waits);
    r = info(addr);
    if (!expect_err) begin
      if (r.kind != K_RO && r.kind != K_WIN) apply_write(addr, data, strb);
      if (r.kind == K_TABLE) table_writes++;
    end else begin
      refused_writes++;
    end
  endtask

  task automatic rd(logic [15:0] addr);
    logic [31:0] rdata;
    bit err;
    int waits;
    logic [31:0] expected;
    reg_info_t r;
    bit expect_err;
    r = info(addr);
    expect_err = (r.kind == K_WIN) ? win_refused(win_of(addr), index_of(addr), 1'b0, 1'b0) :
        !r.mapped;
    win_expect_apb = {1'b1, 1'b0, 1'b0};
    apb(1'b0, addr, '0, '0, 3'b000, rdata, err, waits);
    expected = (r.kind == K_WO || r.kind == K_KEY) ? 32'h0 : read_value(addr);
    if (err != expect_err) begin
      fail($sformatf("read %04x: pslverr %0b", addr, err));
    end
    // a bank still under check may finish at any time, so its nibble is not compared
    if (addr == RegCommitStatus) begin
      for (int b = 0; b < 3; b++) begin
        if (commit_state[b] == 1) begin
          rdata[4*b+:4] = expected[4*b+:4];
        end
      end
    end
    if (r.mapped && rdata != expected) begin
      fail($sformatf("read %04x = %08x, expected %08x", addr, rdata, expected));
    end
    check_waits(addr, err, waits);
    if (r.kind == K_TABLE) table_reads++;
  endtask

  task automatic dap(bit write, logic [15:0] addr, logic [31:0] data);
    bit expect_err;
    logic [31:0] expected;
    int n;
    reg_info_t r;
    logic [1:0] expect_reason;
    n = 0;
    r = info(addr);
    if (r.kind == K_WIN) begin
      expect_err = win_refused(win_of(addr), index_of(addr), write,
                               status.tripped || status.maintenance) ||
          (write && standby && addr[15:2] == RegPeerCmd[15:2]);
    end else begin
      expect_err = write ? write_refused(addr, data, 4'hF, 3'b000, 1'b1) : !r.mapped;
    end
    expect_reason = 2'd3;
    if (write && r.apb_only) begin
      expect_reason = 2'd2;
    end else if (write && !(status.tripped || status.maintenance) &&
                 (r.safety || (r.kind == K_WIN && win_of(addr) == int'(WIN_PROOF) &&
                  index_of(addr) == 2) || (r.kind == K_WIN && win_of(addr) == int'(WIN_PEER) &&
                  index_of(addr) == 1))) begin
      expect_reason = 2'd1;
    end
    win_expect_dap = {1'b1, write, write && (status.tripped || status.maintenance)};
    dap_req = 1'b1;
    dap_we = write;
    dap_addr = addr;
    dap_wdata = data;
    forever begin
      @(posedge clk);
      if (dap_gnt) break;
      if (++n > 2000) begin
        fail("port request never granted");
        break;
      end
    end
    // An APB write answered at this edge took effect a clock before the grant, and the
    // APB task updates the model at #1, so the port's update goes after it.
    #2;
    dap_req = 1'b0;
    if (write && !expect_err && r.kind != K_WIN) begin
      apply_write(addr, data, 4'hF);
    end
    forever begin
      @(posedge clk);
      if (dap_rvalid) break;
    end
    expected = (write || expect_err || r.kind == K_WO || r.kind == K_KEY) ? 32'h0 :
        read_value(addr);
    if (dap_err && dap_err_reason != expect_reason) begin
      fail($sformatf("port %s %04x refused for reason %0d, expected %0d", write ? "write" : "read",
                     addr, dap_err_reason, expect_reason));
    end
    if (dap_err) reasons_seen[dap_err_reason]++;
    if (dap_err != expect_err || dap_rdata != expected) begin
      fail($sformatf(
           "port %s %04x: err %0b data %08x, expected %0b %08x",
           write ? "write" : "read",
           addr,
           dap_err,
           dap_rdata,
           expect_err,
           expected
           ));
    end
    dap_accesses++;
    #1;
  endtask

  task automatic check_pulses();
    clock(2);
    for (int i = 0; i < 5; i++) begin
      if (pulses_seen[i] != pulses_expected[i]) begin
        fail($sformatf(
             "pulse %0d seen %0d times, expected %0d", i, pulses_seen[i], pulses_expected[i]));
        pulses_seen[i] = pulses_expected[i];
      end
    end
  endtask

  task automatic check_irq();
    clock(3);
    rd(RegIrqStatus);
    if (irq != ((irq_m & irq_enable_m) != '0)) begin
      fail($sformatf("irq %0b with status %02x enable %02x", irq, irq_m, irq_enable_m));
    end
  endtask

  task automatic irq_read(output logic [31:0] value);
    bit err;
    int waits;
    apb(1'b0, RegIrqStatus, '0, '0, 3'b000, value, err, waits);
  endtask

  // The bench stands in for the safe state: a confirm without arm and with a cause present is
  // refused, the refusal bits read 0xA from the clock after it and the refusal strobe comes with
  // them.
  task automatic refused_confirm();
    fork
      wr(RegAckConfirm, KeyAckConfirm);
      begin
        do clock(); while (!ack_confirm);
        clock();
        status.ack_status <= 4'hA;
        unit_irq[IrqBitAckRefused] <= 1'b1;
        clock();
        unit_irq[IrqBitAckRefused] <= 1'b0;
      end
    join
    clock(2);
  endtask

  task automatic check_cmd();
    if (cmd.isolate != cmd_isolate || cmd.resync != cmd_resync || cmd.restart != cmd_restart) begin
      fail($sformatf("cmd_o %p, expected %04b %04b %0b", cmd, cmd_isolate, cmd_resync, cmd_restart
           ));
    end
    if (pulse_cmd.valid != pulse_armed || pulse_cmd.group != pulse_group ||
        pulse_cmd.mask != pulse_mask) begin
      fail($sformatf("pulse_cmd_o %p", pulse_cmd));
    end
  endtask

  // wait for the check of one bank and compare its outcome with the model
  task automatic wait_check(int bank, int limit);
    logic [31:0] rdata;
    bit err;
    int waits;
    int n;
    n = 0;
    forever begin
      apb(1'b0, RegCommitStatus, '0, '0, 3'b000, rdata, err, waits);
      if (rdata[4*bank+:2] != 2'd1) break;
      n += 2;
      if (n > limit) begin
        fail($sformatf("bank %0d check still running after %0d clocks", bank, n));
        return;
      end
    end
    crc_calc[bank] = commit_crc[bank];
    if (commit_outcome[bank] == 0) begin
      commit_state[bank] = 2;
    end else begin
      commit_state[bank] = 0;
      commit_result[bank] = commit_outcome[bank];
      commit_irq[5] = 1'b1;
      commits_rejected++;
    end
    rd(RegCommitStatus);
    rd(RegCrcCalcBase + 16'(4 * bank));
  endtask

  task automatic boundary();
    pair_boundary('0, '0);
  endtask

  // a boundary with the swap levels of the pairing control, which count only while paired
  task automatic pair_boundary(logic [2:0] allow, logic [2:0] reject);
    bit paired;
    paired = core_active[18][0];
    swap_allow <= allow;
    swap_reject <= reject;
    cfg_boundary <= 1'b1;
    clock();
    cfg_boundary <= 1'b0;
    swap_allow <= '0;
    swap_reject <= '0;
    for (int b = 0; b < 3; b++) begin
      if (commit_state[b] == 2 && paired && !allow[b] && reject[b]) begin
        commit_state[b] = 0;
        commit_result[b] = 2;
        commit_irq[5] = 1'b1;
        commits_rejected++;
      end else if (commit_state[b] == 2 && (!paired || allow[b])) begin
        commit_state[b] = 0;
        commit_result[b] = 1;
        commit_irq[4] = 1'b1;
        commits_done++;
        crc_ref_m[b] = commit_crc[b];
        case (b)
          0: for (int i = 0; i < CoreWords; i++) core_active[i] = core_shadow[i];
          1: analog_active = 1 - analog_active;
          default: begin
            jobs_active = 1 - jobs_active;
            jobs_commits_expected++;
            jobs_commits_total++;
          end
        endcase
      end
    end
    clock();
    check_crc_ref();
  endtask

  task automatic random_status();
    logic [11:0] states;
    status.cycle <= $urandom;
    status.eval_cycle <= $urandom;
    status.health.voting <= 4'($urandom);
    status.health.mode <= sys_mode_e'($urandom_range(4));
    states = '0;
    for (int c = 0; c < 4; c++) begin
      states[3*c+:3] = 3'($urandom_range(1, 5));
    end
    status.health.state <= states;
    status.probation_count <= 20'($urandom);
    status.persist_count <= $urandom;
    status.rx_status <= 48'({$urandom, $urandom});
    status.degraded_remaining <= $urandom;
    status.tripped <= 1'($urandom);
    status.maintenance <= 1'($urandom);
    status.trip_latched <= NumTripCauses'($urandom);
    status.trip_present <= NumTripCauses'($urandom);
    status.trip_frame_accepted <= 1'($urandom);
    status.ack_status <= 4'($urandom);
    status.cmp <= cmp_result_t'({$urandom, $urandom});
    status.xcheck_alarms <= 16'($urandom);
    status.analog_alarms <= 16'($urandom);
    status.eval_latency <= 16'($urandom);
    status.eval_latency_max <= 16'($urandom);
    status.ecc_corrected <= 16'($urandom);
    status.ecc_uncorrectable <= 16'($urandom);
    status.readback_alarm <= $urandom;
    status.readback_faults <= 16'($urandom);
    status.pulse_result <= pulse_result_t'({$urandom, $urandom});
    status.output_frames <= $urandom;
    clock();
  endtask

  task automatic fill_table(int bank, int count);
    logic [15:0] base;
    logic [15:0] addr;
    int entries;
    for (int i = 0; i < count; i++) begin
      base = (bank == 1) ? RegAnalogBase : RegJobsBase;
      entries = (bank == 1) ? AnalogPoints : Jobs;
      addr = base + 16'(8 * $urandom_range(entries - 1) + 4 * $urandom_range(1));
      wr(addr, $urandom, ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF);
    end
  endtask

  task automatic commit(logic [2:0] banks, bit good_crc);
    for (int b = 0; b < 3; b++) begin
      if (banks[b]) begin
        wr(RegCrcBase + 16'(4 * b), good_crc ? bank_crc(b) : bank_crc(b) ^ 32'h10);
      end
    end
    wr(RegCommitCtrl, {29'h0, banks});
  endtask

  task automatic reader_burst(int n);
    for (int i = 0; i < n; i++) begin
      atab_re   <= 1'b1;
      atab_addr <= 7'($urandom);
      clock();
    end
    atab_re <= 1'b0;
    clock();
  endtask

  // Requests of the read and test ports are driven with blocking assignments. The simulator
  // may reorder two nonblocking assignments of one process in one time step, which would drop
  // a request that follows an answer in one clock.

  // job table read port, checked against the active bank of the model
  task automatic jtab_read(logic [6:0] addr, int max_latency);
    int n;
    logic [63:0] e;
    jtab_re   = 1'b1;
    jtab_addr = addr;
    clock();
    jtab_re = 1'b0;
    n = 1;
    while (!jtab_rvalid && n <= max_latency + 1) begin
      clock();
      n++;
    end
    e = jobs_m[jobs_active][addr];
    if (!jtab_rvalid || n > max_latency) begin
      fail($sformatf("job %0d read took %0d clocks", addr, n));
    end else if (jtab_rdata != job_entry_t'(e) || jtab_uncorr) begin
      fail($sformatf("job %0d read %016x, expected %016x", addr, jtab_rdata, e));
    end
    jtab_reads++;
  endtask

  // Reads as the scheduler's sweep issues them, one per clock while fewer than
  // JobReadsInFlight are outstanding after the answer of that clock, checked in order. The
  // reads in flight sit in a ring here, since Icarus crashes on a queue in this task.
  logic [6:0] stream_sent[JobReadsInFlight];

  task automatic jtab_stream(int count);
    logic [63:0] e;
    int head;
    int pending;
    int issued;
    int answered;
    int clocks;
    head = 0;
    pending = 0;
    issued = 0;
    answered = 0;
    clocks = 0;
    while (answered < count && clocks < 20 * count) begin
      if (jtab_rvalid) begin
        if (pending == 0) begin
          fail("job read answered without a read");
        end else begin
          e = jobs_m[jobs_active][stream_sent[head]];
          if (jtab_rdata != job_entry_t'(e) || jtab_uncorr) begin
            fail($sformatf("job %0d read %016x, expected %016x", stream_sent[head], jtab_rdata, e));
          end
          head = (head + 1) % JobReadsInFlight;
          pending--;
          answered++;
        end
      end
      jtab_re   = issued < count && pending < JobReadsInFlight;
      jtab_addr = 7'($urandom);
      if (jtab_re) begin
        stream_sent[(head+pending)%JobReadsInFlight] = jtab_addr;
        pending++;
        issued++;
      end
      clock();
      clocks++;
    end
    jtab_re = 1'b0;
    if (answered < count) begin
      fail($sformatf("%0d of %0d streamed job reads answered", answered, count));
    end
    jtab_reads += answered;
  endtask

  // configuration read port: core 0..17, analog and jobs by word
  task automatic cfg_read(logic [1:0] bank, logic [8:0] addr, int max_latency);
    int n;
    logic [63:0] e;
    logic [31:0] v;
    cfg_re   = 1'b1;
    cfg_bank = bank;
    cfg_addr = addr;
    clock();
    cfg_re = 1'b0;
    n = 1;
    while (!cfg_rvalid && n <= max_latency + 1) begin
      clock();
      n++;
    end
    v = '0;
    case (bank)
      2'd0: if (addr < 9'(CoreWords)) v = core_active[int'(addr)];
      2'd1: begin
        e = analog_m[analog_active][addr[8:1]];
        v = addr[0] ? e[63:32] : e[31:0];
      end
      2'd2: begin
        e = jobs_m[jobs_active][addr[7:1]];
        v = addr[0] ? e[63:32] : e[31:0];
      end
      default: v = '0;
    endcase
    if (!cfg_rvalid || n > max_latency) begin
      fail($sformatf("configuration read %0d/%0d took %0d clocks", bank, addr, n));
    end else if (cfg_rdata != v || cfg_uncorr) begin
      fail($sformatf("configuration read %0d/%0d = %08x, expected %08x", bank, addr, cfg_rdata, v));
    end
    cfg_reads++;
  endtask

  // one transparent march step through the raw test port, address {bank, parity, index} for
  // the analog table and {bank, index} for the job table
  task automatic mt_access(bit jobs, bit write, logic [71:0] wdata, output logic [71:0] rdata);
    if (jobs) begin
      jtab_mt_access = 1'b1;
      jtab_mt_we     = write;
      jtab_mt_wdata  = wdata;
    end else begin
      atab_mt_access = 1'b1;
      atab_mt_we     = write;
      atab_mt_wdata  = wdata;
    end
    clock();
    jtab_mt_access = 1'b0;
    atab_mt_access = 1'b0;
    jtab_mt_we     = 1'b0;
    atab_mt_we     = 1'b0;
    rdata = jobs ? jtab_mt_rdata : atab_mt_rdata;
  endtask

  task automatic march_step(bit jobs, logic [8:0] addr);
    logic [63:0] e;
    logic [71:0] expected;
    logic [71:0] got;
    int n;
    if (jobs) begin
      jtab_mt_req  <= 1'b1;
      jtab_mt_addr <= addr[7:0];
    end else begin
      atab_mt_req  <= 1'b1;
      atab_mt_addr <= addr;
    end
    n = 0;
    do begin
      clock();
      n++;
    end while (!(jobs ? jtab_mt_gnt : atab_mt_gnt) && n < 100);
    if (n >= 100) begin
      fail("march request never granted");
    end else begin
      // The owner's queued work waits, so the model holds from the grant on. It is read a
      // clock later because an APB write that ended at the grant is applied at the same time.
      mt_access(jobs, 1'b0, '0, got);
      e = jobs ? jobs_m[addr[7]][addr[6:0]] : analog_m[addr[8]][2*addr[6:0]+addr[7]];
      expected = ecc72_encode(e);
      mt_access(jobs, 1'b0, '0, got);
      if (got != expected) begin
        fail($sformatf("march read %0b/%03x = %018x, expected %018x", jobs, addr, got, expected));
      end
      mt_access(jobs, 1'b1, ~expected, got);
      mt_access(jobs, 1'b0, '0, got);
      if (got != ~expected) begin
        fail($sformatf("march complement at %0b/%03x read %018x", jobs, addr, got));
      end
      mt_access(jobs, 1'b1, expected, got);
      mt_access(jobs, 1'b0, '0, got);
      if (got != expected) begin
        fail($sformatf("march restore at %0b/%03x read %018x", jobs, addr, got));
      end
      if (!(jobs ? jtab_mt_gnt : atab_mt_gnt)) begin
        fail("march grant dropped during the step");
      end
      march_steps++;
    end
    jtab_mt_req <= 1'b0;
    atab_mt_req <= 1'b0;
    clock(2);
    if (jtab_mt_gnt || atab_mt_gnt) begin
      fail("march grant held after the request fell");
    end
  endtask

  task automatic pair_word(int index, logic [31:0] value);
    wr(RegCoreShadow + 16'(4 * index), value);
  endtask

  // one commit of the core bank that must fail on a rule and nothing else
  task automatic pair_rule(int index, logic [31:0] value);
    logic [31:0] saved;
    saved = core_shadow[index];
    pair_word(index, value);
    if (pair_rules_ok()) fail($sformatf("bench rule table passes word %0d = %08x", index, value));
    commit(3'b001, 1'b1);
    wait_check(0, 100);
    if (commit_result[0] != 3) fail($sformatf("word %0d = %08x not rejected by a rule", index, value));
    pair_word(index, saved);
  endtask

  task automatic pair_checks();
    int rejected_before;

    // a standby drops pending commands and refuses new ones
    status.tripped <= 1'b1;
    status.maintenance <= 1'b0;
    cmd_taken <= 1'b0;
    clock();
    wr(RegChanCmd, 32'h1A);
    wr(RegChanCmd, 32'h25);
    wr(RegPulseMask, 32'h00FF_00FF);
    wr(RegPulseCmd, 32'h8000_0007);
    check_cmd();
    if (cmd.isolate == '0 || !pulse_cmd.valid) fail("commands not pending before standby");
    standby <= 1'b1;
    clock(2);
    check_cmd();
    if (cmd != '0 || pulse_cmd.valid) fail("pending commands kept on a standby");
    wr(RegChanCmd, 32'h13);
    wr(RegChanCmd, 32'h30, 4'hF, User);
    wr(RegPulseCmd, 32'h8000_0009);
    wr(RegPeerCmd, 32'h1);
    wr(RegPulseMask, 32'h0F0F_0F0F);
    rd(RegPulseCmd);
    rd(RegPeerCmd);
    dap(1'b1, RegChanCmd, 32'h13);
    dap(1'b1, RegPeerCmd, 32'h1);
    status.tripped <= 1'b0;
    clock();
    dap(1'b1, RegPeerCmd, 32'h1);
    dap(1'b1, RegPulseCmd, 32'h8000_0001);
    check_cmd();
    if (cmd != '0 || pulse_cmd.valid) fail("a command was taken on a standby");
    standby <= 1'b0;
    status.tripped <= 1'b1;
    clock();
    wr(RegChanCmd, 32'h11);
    wr(RegPeerCmd, 32'h1);
    check_cmd();
    if (cmd.isolate != 4'h1) fail("channel command refused after standby");
    cmd_taken <= 1'b1;
    clock();
    cmd_taken <= 1'b0;
    clock();

    // IRQ_STATUS bit 15 from the pairing control
    wr(RegIrqEnable, 32'h8000);
    wr(RegIrqStatus, 32'hFFFF);
    check_irq();
    if (irq) fail("interrupt with no pairing record");
    pair_irq <= 1'b1;
    clock();
    pair_irq <= 1'b0;
    check_irq();
    if (!irq_m[15] || !irq) fail("pairing record did not raise IRQ_STATUS bit 15");
    wr(RegIrqStatus, 32'h8000);
    check_irq();
    if (irq_m[15]) fail("IRQ_STATUS bit 15 not cleared");

    // reset values of the pairing words, then every pairing rule
    for (int i = 18; i < CoreWords; i++) begin
      rd(RegCoreShadow + 16'(4 * i));
      rd(RegCoreActive + 16'(4 * i));
    end
    wr(RegIrqEnable, 32'h30);
    wr(RegIrqStatus, 32'hFFFF);
    pair_word(0, 32'd64_000);
    pair_word(1, 32'd2_000);
    pair_word(2, 32'd48_000);
    pair_rule(18, 32'h1010_0100);
    pair_rule(18, 32'h1000_0300);
    pair_rule(18, 32'h0010_0300);
    pair_rule(19, 32'd0);
    pair_rule(19, 32'd1_048_576);
    pair_rule(21, 32'd65_536);
    pair_rule(22, 32'd0);
    pair_rule(22, 32'd65_536);
    pair_rule(23, 32'd0);
    pair_rule(23, 32'd65_536);
    pair_rule(24, 32'd0);
    pair_rule(24, 32'd16_384);

    // with pairing enabled the window, slew and decide limit must fit the period, and the
    // pair watchdog must cover three periods and 4,096 clocks
    pair_word(18, 32'h0302_0201);
    pair_word(24, 32'd14_912);
    pair_rule(19, 32'd3_063);
    pair_rule(24, 32'd14_912);
    pair_word(24, 32'd14_911);
    pair_word(19, 32'd3_064);
    pair_word(20, 32'hC0DE_0002);
    pair_word(21, 32'd65_535);
    pair_word(23, 32'd65_535);
    commit(3'b001, 1'b1);
    wait_check(0, 100);
    if (commit_state[0] != 2) fail("the shortest legal paired timing was rejected");

    // the commit that enables pairing is swapped as without it
    pair_boundary('0, '0);
    check_irq();
    if (!pair_cfg.enable || core_active[18] != 32'h0302_0201) fail("pairing not enabled");

    // paired: a matched bank waits without allow, is swapped with it, rejected without it
    fill_table(1, 5);
    commit(3'b010, 1'b1);
    wait_check(1, 2000);
    pair_word(1, 32'd3_000);
    commit(3'b001, 1'b1);
    wait_check(0, 100);
    rd(RegCommitStatus);

    // the pairing words of the waiting core bank refuse writes and read back unchanged
    for (int i = 18; i < CoreWords; i++) begin
      pair_word(i, $urandom);
      rd(RegCoreShadow + 16'(4 * i));
    end
    pair_boundary('0, '0);
    pair_boundary(3'b100, 3'b100);
    rd(RegCommitStatus);
    if (commit_state[0] != 2 || commit_state[1] != 2) fail("a bank swapped while paired");
    pair_boundary(3'b010, 3'b000);
    if (commit_state[1] != 0 || commit_result[1] != 1) fail("allowed analog swap missing");
    rejected_before = commits_rejected;
    pair_boundary(3'b000, 3'b001);
    rd(RegCommitStatus);
    rd(RegCrcCalcBase);
    if (commit_state[0] != 0 || commit_result[0] != 2 || commits_rejected != rejected_before + 1)
      fail("core bank not rejected by the pairing control");
    check_irq();

    // a rejected bank unlocks and can be committed again, allow winning over reject
    pair_word(1, 32'd3_000);
    commit(3'b001, 1'b1);
    wait_check(0, 100);
    pair_boundary(3'b001, 3'b001);
    if (core_active[1] != 32'd3_000) fail("allowed core swap missing");

    // disabling pairing is itself a paired swap, and after it swaps need no allow
    pair_word(18, 32'h1010_0300);
    pair_word(1, 32'd2_000);
    commit(3'b001, 1'b1);
    wait_check(0, 100);
    pair_boundary(3'b000, 3'b000);
    if (commit_state[0] != 2) fail("swap without allow while paired");
    pair_boundary(3'b001, 3'b000);
    if (pair_cfg.enable) fail("pairing still enabled");
    fill_table(2, 5);
    commit(3'b100, 1'b1);
    wait_check(2, 2000);
    pair_boundary(3'b000, 3'b100);
    if (commit_state[2] != 0 || commit_result[2] != 1) fail("unpaired swap was gated");
    check_irq();
    for (int i = 0; i < CoreWords; i++) rd(RegCoreActive + 16'(4 * i));
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    psel <= 1'b1;
    penable <= 1'b1;
    clock(2);
    if (pready || prdata != '0 || pslverr) begin
      fail("APB response during reset");
    end
    psel <= 1'b0;
    penable <= 1'b0;
    clock();
    rst_n <= 1'b1;
    init_done_seen = 1'b0;
  endtask

  // addresses outside the map, registers that keep what is written, and one value per rule
  // addresses outside the map, registers that keep what is written, and one value per rule,
  // listed from the last element down
  localparam logic [12*16-1:0] Holes = {
    16'hFFFC,
    16'h2400,
    16'h1800,
    16'h364,
    16'h2FC,
    16'h264,
    16'h1FC,
    16'h120,
    16'h0FC,
    16'h098,
    16'h05C,
    16'h058
  };
  localparam logic [8*16-1:0] Writable = {
    RegIrqStatus,
    RegCoreShadow,
    RegCrcBase + 16'h8,
    RegCrcBase + 16'h4,
    RegCrcBase,
    RegPulseMask,
    RegPulseCmd,
    RegIrqEnable
  };
  localparam int unsigned NumRules = 11;
  localparam logic [NumRules*4-1:0] RuleWord = {
    4'd13, 4'd15, 4'd15, 4'd11, 4'd9, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0, 4'd0
  };
  localparam logic [NumRules*32-1:0] RuleValue = {
    32'h0000_00F7, 32'd1_048_576, 32'd0, 32'd0, 32'd200_000, 32'd16, 32'd0, 32'd200_000,
    32'd100_000, 32'd6_400_001, 32'd63_999
  };

  initial begin
    logic [31:0] rdata;
    bit err;
    int waits;
    int pick;
    logic [15:0] a;
    logic [15:0] a2;
    logic [31:0] saved;
    logic [2:0] banks;
    bit good;

    if ($value$plusargs("seed=%d", seed_value)) begin
      seed_value = seed_value ^ Seed;
    end
    void'($urandom(seed_value));
    init_done_seen = 1'b0;
    do_reset();

    // an access in the first clock after reset, and a table read held by the RAM clearing
    rd(RegId);
    apb(1'b0, RegAnalogBase + 16'h10, '0, '0, 3'b000, rdata, err, waits);
    if (err || rdata != '0 || waits <= 3) begin
      fail($sformatf("table read during RAM clearing: %08x after %0d waits", rdata, waits));
    end
    clock(200);
    init_done_seen = 1'b1;

    // every register with random status
    for (int round = 0; round < 8; round++) begin
      random_status();
      for (logic [15:0] a = 16'h000; a < 16'h140; a += 4) rd(a);
      for (int i = 0; i < CoreWords; i++) begin
        rd(RegCoreShadow + 16'(4 * i));
        rd(RegCoreActive + 16'(4 * i));
      end
    end

    // unmapped addresses and misaligned views
    for (int i = 0; i < 12; i++) begin
      rd(Holes[16*i+:16]);
      wr(Holes[16*i+:16], $urandom);
    end

    // the two low address bits are ignored
    wr(RegPulseMask + 16'h3, 32'h0102_0304);
    rd(RegPulseMask + 16'h1);
    wr(RegAnalogBase + 16'h1E, 32'h0506_0708);
    rd(RegAnalogBase + 16'h1D);
    rd(RegId + 16'h2);

    // writable registers, strobes and privilege
    for (int i = 0; i < 200; i++) begin
      pick = int'($urandom_range(7));
      a = (pick == 6) ? RegCoreShadow + 16'(4 * $urandom_range(CoreWords - 1)) :
          Writable[16*pick+:16];
      wr(a, $urandom, 4'($urandom), ($urandom_range(3) == 0) ? User : Privileged);
      rd(a);
      check_cmd();
    end
    wr(RegIrqEnable, 32'h0);

    // keys and software trip
    wr(RegAckArm, KeyAckArm);
    wr(RegAckConfirm, KeyAckConfirm);
    wr(RegMaintArm, KeyMaintArm);
    wr(RegMaintConfirm, KeyMaintConfirm);
    wr(RegAckArm, KeyAckArm ^ 32'h1);
    wr(RegAckConfirm, KeyAckConfirm, 4'h7);
    wr(RegMaintArm, KeyMaintArm, 4'hF, User);
    wr(RegMaintConfirm, KeyMaintConfirm, 4'hE);
    wr(RegSwTrip, 32'h1);
    wr(RegSwTrip, 32'h0);
    wr(RegSwTrip, 32'h1, 4'hE);
    wr(RegSwTrip, 32'h1, 4'h1, User);
    check_pulses();

    // channel commands and their decision
    wr(RegChanCmd, 32'h15);
    wr(RegChanCmd, 32'h2A);
    check_cmd();
    rd(RegCmdStatus);
    wr(RegChanCmd, 32'h30);
    status.tripped <= 1'b0;
    clock();
    cmd_taken <= 1'b1;
    clock();
    cmd_taken <= 1'b0;
    clock();
    check_cmd();
    rd(RegCmdStatus);
    wr(RegChanCmd, 32'h30);
    status.tripped <= 1'b1;
    clock();
    cmd_taken <= 1'b1;
    clock();
    cmd_taken <= 1'b0;
    clock();
    rd(RegCmdStatus);
    wr(RegChanCmd, 32'h3F, 4'hE);
    wr(RegChanCmd, 32'h11, 4'h1, User);
    check_cmd();

    // a command written in the clock it is taken stays pending
    fork
      wr(RegChanCmd, 32'h14);
      begin
        clock(1);
        cmd_taken <= 1'b1;
        clock();
        cmd_taken <= 1'b0;
      end
    join
    clock();
    check_cmd();
    cmd_taken <= 1'b1;
    clock();
    cmd_taken <= 1'b0;
    clock();
    check_cmd();

    // pulse command taken by a frame, and rearmed in the same clock
    wr(RegPulseMask, 32'hF0F0_0F0F);
    wr(RegPulseCmd, 32'h8000_0011);
    check_cmd();
    pulse_cmd_taken <= 1'b1;
    clock();
    pulse_cmd_taken <= 1'b0;
    clock();
    check_cmd();
    wr(RegPulseCmd, 32'h8000_0003);
    fork
      wr(RegPulseCmd, 32'h8000_0004);
      begin
        clock(1);
        pulse_cmd_taken <= 1'b1;
        clock();
        pulse_cmd_taken <= 1'b0;
      end
    join
    clock();
    check_cmd();
    rd(RegPulseCmd);

    // interrupts from every status source, cleared by writing ones
    wr(RegIrqEnable, 32'hFF);
    wr(RegIrqStatus, 32'hFF);
    check_irq();
    for (int i = 0; i < 40; i++) begin
      random_status();
      if ($urandom_range(3) == 0) wr(RegIrqStatus, 32'($urandom));
      if ($urandom_range(5) == 0) wr(RegIrqEnable, 32'($urandom), 4'($urandom));
      check_irq();
    end

    // a clear that meets a new event in the same clock loses to it
    wr(RegIrqStatus, 32'hFF);
    fork
      wr(RegIrqStatus, 32'h04);
      begin
        clock(1);
        status.health.mode <= sys_mode_e'(status.health.mode == MODE_2OO4 ? MODE_2OO3 : MODE_2OO4);
        clock();
      end
    join
    check_irq();
    if (!irq_m[2]) begin
      fail("mode event lost to its clear");
    end

    // every refused confirm sets IRQ_STATUS bit 7, also when the refusal bits were already set
    status.tripped <= 1'b1;
    status.trip_latched <= NumTripCauses'(1) << TC_RESET;
    status.ack_status <= 4'h0;
    clock();
    wr(RegIrqStatus, 32'hFFFF);
    refused_confirm();
    rd(RegStatus);
    irq_read(rdata);
    if (!rdata[IrqBitAckRefused]) begin
      fail($sformatf("first refused confirm: IRQ_STATUS %08x, bit 7 clear", rdata));
    end
    wr(RegIrqStatus, 32'h80);
    irq_read(rdata);
    if (rdata[IrqBitAckRefused]) begin
      fail($sformatf("IRQ_STATUS %08x after writing 0x80, bit 7 still set", rdata));
    end
    refused_confirm();
    rd(RegStatus);
    irq_read(rdata);
    if (!rdata[IrqBitAckRefused]) begin
      fail($sformatf("second refused confirm: IRQ_STATUS %08x, bit 7 clear", rdata));
    end
    check_irq();
    check_pulses();

    // core bank: commit, wrong CRC, every rule
    status.tripped <= 1'b0;
    status.maintenance <= 1'b0;
    wr(RegIrqStatus, 32'hFF);
    wr(RegIrqEnable, 32'h30);
    for (int i = 0; i < CoreWords; i++) wr(RegCoreShadow + 16'(4 * i), core_active[i]);
    wr(RegCoreShadow + 16'h00, 32'd128_000);
    wr(RegCoreShadow + 16'h08, 32'd100_000);
    wr(RegCoreShadow + 16'h14, 32'h0000_00F0);
    commit(3'b001, 1'b1);
    wr(RegCoreShadow + 16'h00, 32'd70_000);
    wr(RegCrcBase, 32'h0);
    wr(RegCommitCtrl, 32'h1);
    wait_check(0, 100);
    wr(RegCoreShadow + 16'h00, 32'd70_000);
    wr(RegCommitCtrl, 32'h1);
    rd(RegCoreActive);
    boundary();
    check_irq();
    for (int i = 0; i < CoreWords; i++) rd(RegCoreActive + 16'(4 * i));

    commit(3'b001, 1'b0);
    wait_check(0, 100);
    check_irq();

    begin
      for (int r = 0; r < NumRules; r++) begin
        saved = core_shadow[int'(RuleWord[4*r+:4])];
        wr(RegCoreShadow + 16'(4 * RuleWord[4*r+:4]), RuleValue[32*r+:32]);
        commit(3'b001, 1'b1);
        wait_check(0, 100);
        wr(RegCoreShadow + 16'(4 * RuleWord[4*r+:4]), saved);
      end

      // a window of 1,023 clocks fails, one of 1,024 is the shortest legal
      wr(RegCoreShadow + 16'h08, 32'd2_500);
      wr(RegCoreShadow + 16'h04, 32'd1_478);
      commit(3'b001, 1'b1);
      wait_check(0, 100);
      wr(RegCoreShadow + 16'h04, 32'd1_477);
      commit(3'b001, 1'b1);
      wait_check(0, 100);
      boundary();
      wr(RegCoreShadow + 16'h04, 32'd2_000);
      wr(RegCoreShadow + 16'h08, 32'd100_000);
    end
    check_irq();

    // analog and job tables: fill, commit, read back through the reader port
    fill_table(1, 300);
    fill_table(2, 200);
    for (int i = 0; i < 80; i++) begin
      rd(RegAnalogBase + 16'(4 * $urandom_range(511)));
      rd(RegJobsBase + 16'(4 * $urandom_range(255)));
    end
    commit(3'b110, 1'b1);

    // the bank is locked while it is checked, reads still go through, a boundary does nothing
    boundary();
    wr(RegAnalogBase + 16'h20, 32'h1234_5678);
    wr(RegJobsBase + 16'h8, 32'h1);
    wr(RegCrcBase + 16'h4, 32'h0);
    wr(RegCommitCtrl, 32'h2);
    for (int i = 0; i < 40; i++) begin
      rd(RegAnalogBase + 16'(4 * $urandom_range(511)));
      rd(RegJobsBase + 16'(4 * $urandom_range(255)));
    end
    wait_check(2, 2000);
    wait_check(1, 2000);
    reader_burst(50);
    boundary();
    reader_burst(200);
    for (int i = 0; i < 40; i++) begin
      rd(RegAnalogBase + 16'(4 * $urandom_range(511)));
      rd(RegJobsBase + 16'(4 * $urandom_range(255)));
    end
    check_irq();

    // wrong table CRC, then several rounds of random commits
    fill_table(1, 20);
    commit(3'b010, 1'b0);
    wait_check(1, 2000);
    for (int round = 0; round < 6; round++) begin
      banks = 3'($urandom_range(1, 7));
      good  = $urandom_range(3) != 0;
      fill_table(1, 40);
      fill_table(2, 40);
      wr(RegCoreShadow + 16'h14, $urandom);
      commit(banks, good);
      for (int b = 2; b >= 0; b--) begin
        if (banks[b]) wait_check(b, 2000);
      end
      if ($urandom_range(1) == 0) reader_burst(20);
      boundary();
      reader_burst(60);
      check_irq();
    end

    // the diagnostic port, gated by trip and maintenance
    status.tripped <= 1'b0;
    status.maintenance <= 1'b0;
    clock();
    dap(1'b0, RegId, '0);
    dap(1'b0, RegStatus, '0);
    dap(1'b1, RegIrqEnable, 32'h3);
    dap(1'b1, RegPulseMask, 32'hDEAD_BEEF);
    dap(1'b1, RegChanCmd, 32'h11);
    dap(1'b1, RegAckArm, KeyAckArm);
    dap(1'b1, RegAckConfirm, KeyAckConfirm);
    dap(1'b1, RegMaintArm, KeyMaintArm);
    dap(1'b1, RegAnalogBase + 16'h40, 32'h5);
    dap(1'b0, RegAnalogBase + 16'h40, '0);
    dap(1'b0, 16'h098, '0);
    status.tripped <= 1'b1;
    clock();
    dap(1'b1, RegPulseMask, 32'hDEAD_BEEF);
    dap(1'b1, RegChanCmd, 32'h11);
    dap(1'b1, RegAckConfirm, KeyAckConfirm);
    dap(1'b1, RegAnalogBase + 16'h40, 32'h5);
    dap(1'b1, RegJobsBase + 16'h44, 32'h77);
    dap(1'b0, RegAnalogBase + 16'h40, '0);
    dap(1'b0, RegJobsBase + 16'h44, '0);
    status.tripped <= 1'b0;
    status.maintenance <= 1'b1;
    clock();
    dap(1'b1, RegCoreShadow + 16'h18, 32'h5);
    dap(1'b0, RegCoreShadow + 16'h18, '0);
    dap(1'b1, RegMaintConfirm, KeyMaintConfirm);
    check_pulses();
    check_cmd();

    // APB and port on one register in one clock, the port write lands last
    fork
      wr(RegPulseMask, 32'h1111_1111);
      dap(1'b1, RegPulseMask, 32'h2222_2222);
    join
    rd(RegPulseMask);
    fork
      wr(RegAnalogBase + 16'h80, 32'hAAAA_0001);
      dap(1'b1, RegAnalogBase + 16'h80, 32'hBBBB_0002);
    join
    rd(RegAnalogBase + 16'h80);
    fork
      rd(RegJobsBase + 16'h10);
      dap(1'b0, RegJobsBase + 16'h14, '0);
    join
    // either side may start first, the other follows within a few clocks
    for (int i = 0; i < 60; i++) begin
      a = ($urandom_range(1) == 0) ? RegPulseMask : (RegAnalogBase + 16'(4 * $urandom_range(511)));
      a2 = ($urandom_range(1) == 0) ? a : (RegAnalogBase + 16'(4 * $urandom_range(511)));
      pick = int'($urandom_range(3));
      fork
        begin
          if (pick == 0) clock(int'($urandom_range(1, 3)));
          if ($urandom_range(1) == 0) wr(a, $urandom);
          else rd(a);
        end
        begin
          if (pick != 0) clock(int'($urandom_range(3)));
          dap($urandom_range(1) == 1, a2, $urandom);
        end
      join
      rd(a);
      rd(a2);
    end
    status.maintenance <= 1'b0;
    clock();

    // unit windows from APB at every unit delay
    status.tripped <= 1'b0;
    status.maintenance <= 1'b0;
    for (int w = 0; w < NumWindows; w++) begin
      for (int i = 0; i < 64; i++) win_mem[w][i] = $urandom;
    end
    clock();
    for (int i = 0; i < 400; i++) begin
      a = RegWindowBase + 16'(256 * $urandom_range(NumWindows - 1)) +
          16'(4 * $urandom_range(63));
      if ($urandom_range(1) == 0) begin
        wr(a, $urandom, 4'($urandom), ($urandom_range(3) == 0) ? User : Privileged);
      end
      rd(a);
    end

    // the S register of the tracker window, and the port's refusal reasons
    a = RegWindowBase + 16'h308;
    wr(a, 32'h1234, 4'hF, User);
    wr(a, 32'h5678);
    rd(a);
    dap(1'b1, a, 32'h9ABC);
    dap(1'b1, RegWindowBase + 16'h004, 32'h1);
    dap(1'b0, RegWindowBase + 16'h5FC, '0);
    dap(1'b1, RegWindowBase + 16'h120, 32'h55);
    dap(1'b0, RegWindowBase + 16'h120, '0);
    dap(1'b1, RegChanCmd, 32'h11);
    dap(1'b1, RegAckArm, KeyAckArm);
    dap(1'b0, 16'h0FC, '0);
    status.maintenance <= 1'b1;
    clock();
    dap(1'b1, a, 32'h9ABC);
    dap(1'b0, a, '0);
    dap(1'b1, RegWindowBase + 16'h200, 32'h1);
    status.maintenance <= 1'b0;
    clock();

    // PEER_CMD at 0x904, the S register of the peer link window, and its neighbours
    a = RegWindowBase + 16'(256 * WIN_PEER) + 16'h004;
    wr(a, 32'h1, 4'hF, User);
    wr(a, 32'h1);
    dap(1'b1, a, 32'h1);
    rd(RegWindowBase + 16'(256 * WIN_PEER));
    rd(RegWindowBase + 16'(256 * WIN_PEER) + 16'h0BC);
    dap(1'b0, RegWindowBase + 16'(256 * WIN_PEER) + 16'h008, '0);
    status.tripped <= 1'b1;
    clock();
    dap(1'b1, a, 32'h1);
    status.tripped <= 1'b0;
    clock();

    // APB and port on the windows at once
    contended = 1'b1;
    for (int i = 0; i < 60; i++) begin
      a = RegWindowBase + 16'(256 * $urandom_range(NumWindows - 1)) +
          16'(4 * $urandom_range(8, 47));
      a2 = ($urandom_range(1) == 0) ? a :
          RegWindowBase + 16'(256 * $urandom_range(NumWindows - 1)) + 16'(4 * $urandom_range(63));
      fork
        begin
          clock(int'($urandom_range(2)));
          if ($urandom_range(1) == 0) wr(a, $urandom);
          else rd(a);
        end
        begin
          clock(int'($urandom_range(2)));
          dap(1'b0, a2, '0);
        end
      join
      rd(a2);
    end
    contended = 1'b0;

    // interrupts of the units, bits 7 to 14 only
    wr(RegIrqEnable, 32'h7F80);
    wr(RegIrqStatus, 32'h7FFF);
    check_irq();
    for (int i = 0; i < 40; i++) begin
      unit_irq <= 15'($urandom);
      clock();
      unit_irq <= '0;
      if ($urandom_range(2) == 0) wr(RegIrqStatus, 32'($urandom));
      check_irq();
    end
    fork
      wr(RegIrqStatus, 32'h0100);
      begin
        clock(1);
        unit_irq <= 15'h0100;
        clock();
        unit_irq <= '0;
      end
    join
    check_irq();
    if (!irq_m[8]) begin
      fail("unit interrupt lost to its clear");
    end

    // read ports of the scheduler and the CRC job
    check_crc_ref();
    for (int i = 0; i < 150; i++) begin
      jtab_read(7'($urandom), 3);
      cfg_read(2'($urandom), 9'($urandom), 4);
    end

    // the same against table traffic, a commit check and the selector
    fill_table(2, 30);
    fill_table(1, 30);
    commit(3'b110, 1'b1);
    contended = 1'b1;
    fork
      begin
        for (int i = 0; i < 60; i++) begin
          rd(RegJobsBase + 16'(4 * $urandom_range(255)));
          rd(RegAnalogBase + 16'(4 * $urandom_range(511)));
        end
      end
      for (int i = 0; i < 100; i++) jtab_read(7'($urandom), 3);
      for (int i = 0; i < 100; i++) cfg_read(($urandom_range(1) == 0) ? 2'd2 : 2'd0, 9'($urandom), 4);
    join
    contended = 1'b0;
    wait_check(2, 2000);
    wait_check(1, 2000);
    boundary();
    fork
      reader_burst(40);
      for (int i = 0; i < 4; i++) cfg_read(2'd1, 9'($urandom), 60);
    join
    for (int i = 0; i < 100; i++) begin
      jtab_read(7'($urandom), 3);
      cfg_read(2'($urandom), 9'($urandom), 4);
    end

    // march steps on both tables and banks; the analog table is lent only in idle time
    idle <= 1'b0;
    atab_mt_req <= 1'b1;
    clock(40);
    if (atab_mt_gnt) fail("analog table lent outside idle time");
    atab_mt_req <= 1'b0;
    clock(2);
    idle <= 1'b1;
    for (int i = 0; i < 16; i++) march_step($urandom_range(1) == 1, 9'($urandom));
    contended = 1'b1;
    for (int i = 0; i < 40; i++) begin
      a = RegJobsBase + 16'(4 * $urandom_range(255));
      a2 = RegAnalogBase + 16'(4 * $urandom_range(511));
      fork
        march_step($urandom_range(1) == 1, 9'($urandom));
        begin
          clock(int'($urandom_range(4)));
          rd(a);
          if ($urandom_range(1) == 0) wr(a2, $urandom);
          else rd(a2);
        end
        begin
          clock(int'($urandom_range(4)));
          jtab_read(7'($urandom), 30);
        end
        begin
          clock(int'($urandom_range(4)));
          cfg_read(2'($urandom), 9'($urandom), 30);
        end
      join
    end
    contended = 1'b0;

    // streamed job reads at the in-flight limit, held by march steps on the job table
    jtab_stream(200);
    fork
      jtab_stream(400);
      for (int i = 0; i < 8; i++) begin
        clock(int'($urandom_range(2, 40)));
        march_step(1'b1, 9'($urandom));
      end
    join
    idle <= 1'b0;
    for (int i = 0; i < 100; i++) begin
      rd(RegJobsBase + 16'(4 * $urandom_range(255)));
      rd(RegAnalogBase + 16'(4 * $urandom_range(511)));
      jtab_read(7'($urandom), 3);
    end
    reader_burst(100);
    fill_table(2, 10);
    commit(3'b100, 1'b1);
    wait_check(2, 2000);
    boundary();

    // pairing: standby refusals, the pairing interrupt, the pairing rules and gated swaps
    pair_checks();

    // reset in the middle of a table check and of a table write
    fill_table(1, 10);
    commit(3'b010, 1'b1);
    clock(100);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= RegJobsBase + 16'h18;
    pwdata <= 32'h9;
    pstrb <= 4'hF;
    pprot <= Privileged;
    clock();
    penable <= 1'b1;
    clock();
    do_reset();
    rd(RegStatus);
    clock(200);
    init_done_seen = 1'b1;
    check_crc_ref();
    rd(RegCommitStatus);
    rd(RegAnalogBase + 16'h20);
    rd(RegJobsBase + 16'h18);
    for (int i = 0; i < CoreWords; i++) rd(RegCoreShadow + 16'(4 * i));
    reader_burst(20);

    clock(10);
    check_pulses();
    if (table_reads < 300 || table_writes < 500 || refused_writes < 30 || commits_done < 5 ||
        commits_rejected < 10 || atab_reads < 300 || irq_edges < 20 || dap_accesses < 40 ||
        win_apb_done < 500 || win_dap_done < 50 || jtab_reads < 480 || cfg_reads < 390 ||
        march_steps < 50 || reasons_seen[1] < 3 || reasons_seen[2] < 3 || reasons_seen[3] < 3 ||
        win_waits_seen[0] < 10 || win_waits_seen[7] < 10 || jobs_commits_total < 3) begin
      fail($sformatf(
           "coverage short: %0d/%0d table, %0d refused, %0d/%0d commits, %0d reads",
           table_reads,
           table_writes,
           refused_writes,
           commits_done,
           commits_rejected,
           atab_reads
           ));
    end
    $display("table reads %0d writes %0d, refused writes %0d, commits %0d done %0d rejected",
             table_reads, table_writes, refused_writes, commits_done, commits_rejected);
    $display("reader reads %0d, interrupt edges %0d, port accesses %0d", atab_reads, irq_edges,
             dap_accesses);
    $display("window accesses %0d APB %0d port, job reads %0d, configuration reads %0d",
             win_apb_done, win_dap_done, jtab_reads, cfg_reads);
    $display("march steps %0d, refusal reasons %0d/%0d/%0d, job commits %0d", march_steps,
             reasons_seen[1], reasons_seen[2], reasons_seen[3], jobs_commits_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
