`include "ery_assert.svh"

module ery_regfile
  import ery_pkg::*;
#(
    localparam int unsigned NumBanks = 3
) (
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
    output logic          [          1:0] dap_err_reason_o,
    output win_req_t      [ NumWindows-1:0] win_req_o,
    input  win_rsp_t      [ NumWindows-1:0] win_rsp_i,
    input  logic          [     NumIrq-1:0] unit_irq_i,
    input  logic                          pair_irq_i,
    input  logic                          standby_i,
    input  status_t                       status_i,
    input  logic                          cfg_boundary_i,
    input  logic                          idle_i,
    output core_cfg_t                     core_cfg_o,
    output pair_cfg_t                     pair_cfg_o,
    output logic          [NumBanks-1:0][WordWidth-1:0] crc_pending_o,
    output logic          [ NumBanks-1:0] matched_o,
    input  logic          [ NumBanks-1:0] swap_allow_i,
    input  logic          [ NumBanks-1:0] swap_reject_i,
    input  logic                          atab_re_i,
    input  logic          [          6:0] atab_addr_i,
    output analog_entry_t [          1:0] atab_rdata_o,
    output logic                          atab_uncorr_o,
    input  logic                          jtab_re_i,
    input  logic          [JobIndexWidth-1:0] jtab_addr_i,
    output logic                          jtab_rvalid_o,
    output job_entry_t                    jtab_rdata_o,
    output logic                          jtab_uncorr_o,
    input  logic                          cfg_re_i,
    input  logic          [          1:0] cfg_bank_i,
    input  logic          [          8:0] cfg_addr_i,
    output logic                          cfg_rvalid_o,
    output logic          [WordWidth-1:0] cfg_rdata_o,
    output logic                          cfg_uncorr_o,
    output logic          [2:0][WordWidth-1:0] cfg_crc_ref_o,
    output logic                          jobs_commit_o,
    input  logic                          atab_mt_req_i,
    output logic                          atab_mt_gnt_o,
    input  logic                          atab_mt_access_i,
    input  logic                          atab_mt_we_i,
    input  logic          [          8:0] atab_mt_addr_i,
    input  logic          [         71:0] atab_mt_wdata_i,
    output logic          [         71:0] atab_mt_rdata_o,
    input  logic                          jtab_mt_req_i,
    output logic                          jtab_mt_gnt_o,
    input  logic                          jtab_mt_access_i,
    input  logic                          jtab_mt_we_i,
    input  logic          [          7:0] jtab_mt_addr_i,
    input  logic          [         71:0] jtab_mt_wdata_i,
    output logic          [         71:0] jtab_mt_rdata_o,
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

  localparam int unsigned CfgAddrWidth = 8;
  localparam int unsigned TabWordWidth = 9;

  typedef logic [15:0] addr_t;
  typedef logic [WordWidth-1:0] word_t;

  // control and status
  localparam addr_t AddrAckArm = 16'h024;
  localparam addr_t AddrAckConfirm = 16'h028;
  localparam addr_t AddrMaintArm = 16'h030;
  localparam addr_t AddrMaintConfirm = 16'h034;
  localparam addr_t AddrChanCmd = 16'h038;
  localparam addr_t AddrPulseCmd = 16'h048;
  localparam addr_t AddrPulseMask = 16'h04C;
  localparam addr_t AddrPulseFail = 16'h054;
  localparam addr_t AddrRxStatus = 16'h060;
  localparam addr_t AddrCmpStatus = 16'h070;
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
  localparam addr_t WindowBytes = 16'h100;
  localparam addr_t AddrProofInterval = WindowBase + addr_t'(WIN_PROOF) * WindowBytes + 16'h008;
  localparam addr_t AddrPeerCmd = WindowBase + addr_t'(WIN_PEER) * WindowBytes + 16'h004;
  localparam addr_t AddrPairCmd = WindowBase + addr_t'(WIN_PAIR) * WindowBytes + 16'h004;
  localparam int unsigned AnalogWindowWords = 512;
  localparam int unsigned JobsWindowWords = 256;
  localparam int unsigned WindowWords = 64;

  localparam int unsigned BankCore = 0;
  localparam int unsigned BankAnalog = 1;
  localparam int unsigned BankJobs = 2;


  // diagnostic port refusal reasons
  localparam logic [1:0] ReasonSafety = 2'd1;
  localparam logic [1:0] ReasonApbOnly = 2'd2;
  localparam logic [1:0] ReasonOther = 2'd3;

  localparam int unsigned WindowSelWidth = $clog2(NumWindows);
  localparam int unsigned WindowSpan = 2 ** WindowSelWidth;
  localparam win_rsp_t NoWindowRsp = win_rsp_t'({1'b1, {WordWidth{1'b0}}, 1'b1});

  typedef struct packed {
    logic                safety;
    logic                standby;
    logic                apb_only;
    logic                key;
    logic                commit;
    logic [NumBanks-1:0] bank;
  } attr_t;

  typedef struct packed {
    logic  mapped;
    logic  table_window;
    logic  unit_window;
    logic  unit_safety;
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
      dec.cfg = in_range(addr, AddrCoreShadow, CoreBankWords) ||
          in_range(addr, AddrCoreActive, CoreBankWords);
      dec.table_window = in_range(addr, AddrAnalogBase, AnalogWindowWords) ||
          in_range(addr, AddrJobsBase, JobsWindowWords);
      dec.unit_window = in_range(addr, WindowBase, NumWindows * WindowWords);
      dec.mapped = dec.cfg || dec.table_window || dec.unit_window;
    end

    // The units judge their own writes. Only their S registers are known here, for the
    // refusal reason of the port.
    dec.unit_safety = (addr == AddrProofInterval) || (addr == AddrPeerCmd) ||
        (addr == AddrPairCmd);

    // attributes
    case (addr)
      AddrAckArm, AddrAckConfirm, AddrMaintArm, AddrMaintConfirm: begin
        dec.attr.apb_only = 1'b1;
        dec.attr.key      = 1'b1;
      end
      AddrChanCmd, AddrPulseCmd: begin
        dec.attr.safety  = 1'b1;
        dec.attr.standby = 1'b1;
      end
      AddrPulseMask: dec.attr.safety = 1'b1;
      AddrPeerCmd: dec.attr.standby = 1'b1;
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
    if (in_range(addr, AddrCoreShadow, CoreBankWords)) begin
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
  logic [NumBanks-1:0] lock;
  logic gate_open;
  logic tab_idle;
  logic tab_done;
  word_t tab_rdata;
  logic win_busy_q;

  assign gate_open = status_i.tripped || status_i.maintenance;

  // Every refused write completes with an error and no effect. Strobes matter only for the
  // key registers, where a partial key is refused rather than ignored.
  function automatic logic refused(
      logic mapped, attr_t attr, logic write, logic [NumBanks-1:0] requested, logic full_strobes,
      logic privileged, logic from_port, logic [NumBanks-1:0] locked, logic port_open,
      logic standby);
    return !mapped || (write && (
        (attr.standby && standby) ||
        (!from_port && (attr.safety || attr.apb_only) && !privileged) ||
        (attr.key && !full_strobes) || ((attr.bank & locked) != '0) ||
        (attr.commit && (requested & locked) != '0) ||
        (from_port && (attr.apb_only || (attr.safety && !port_open)))));
  endfunction

  // APB
  addr_t apb_addr;
  decode_t apb_dec;
  logic apb_live;
  logic apb_err;
  logic apb_table;
  logic apb_window;
  logic apb_defer;
  logic apb_reg_op;
  logic apb_tab_start;
  logic apb_win_start;
  logic apb_reg_write;
  logic apb_wait_q;
  logic pready_q;
  logic pslverr_q;
  word_t prdata_q;

  // word addresses
  assign apb_addr = {paddr_i[15:2], 2'b00};
  assign apb_dec = decode(apb_addr);
  assign apb_err = refused(
      apb_dec.mapped,
      apb_dec.attr,
      pwrite_i,
      pstrb_i[0] ? pwdata_i[NumBanks-1:0] : '0,
      pstrb_i == 4'hF,
      pprot_i[0],
      1'b0,
      lock,
      gate_open,
      standby_i
  );
  assign apb_table = apb_dec.table_window && !apb_err;

  // A transfer is live from its setup phase until a table or window takes it or it is
  // answered. Tables and windows start in the setup phase to save a clock, registers act
  // in the first access clock, and the answer comes from flops one clock later.
  assign apb_live = psel_i && !pready_q && !apb_wait_q;

  // A commit request waits for a table write in flight, which would otherwise land in a
  // bank already under check.
  assign apb_defer = apb_dec.attr.commit && pwrite_i && !tab_idle;

  // A unit window write refused here, as PEER_CMD on a standby, is answered as a register.
  assign apb_window = apb_dec.unit_window && !apb_err;
  assign apb_reg_op = apb_live && penable_i && !apb_table && !apb_window && !apb_defer;
  assign apb_tab_start = apb_live && apb_table && tab_idle;
  assign apb_win_start = apb_live && apb_window && !win_busy_q;
  assign apb_reg_write = apb_reg_op && pwrite_i && !apb_err;

  // The diagnostic port is served in clocks that no live APB transfer needs.
  addr_t dap_addr;
  decode_t dap_dec;
  logic dap_live;
  logic dap_err;
  logic dap_table;
  logic dap_window;
  logic dap_defer;
  logic dap_reg_op;
  logic dap_tab_start;
  logic dap_win_start;
  logic dap_gnt;
  logic [1:0] dap_reason;
  logic dap_busy_q;
  logic dap_we_q;
  logic dap_rvalid_q;
  word_t dap_rdata_q;
  logic dap_err_q;
  logic [1:0] dap_reason_q;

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
      gate_open,
      standby_i
  );
  assign dap_table = dap_dec.table_window && !dap_err;
  assign dap_defer = dap_dec.attr.commit && dap_we_i && !tab_idle;

  assign dap_window = dap_dec.unit_window && !dap_err;
  assign dap_live = dap_req_i && !dap_busy_q && !apb_live;
  assign dap_reg_op = dap_live && !dap_table && !dap_window && !dap_defer;
  assign dap_tab_start = dap_live && dap_table && tab_idle;
  assign dap_win_start = dap_live && dap_window && !win_busy_q;
  assign dap_gnt = dap_reg_op || dap_tab_start || dap_win_start;

  // refusal reason
  always_comb begin
    dap_reason = ReasonOther;
    if (dap_we_i && dap_dec.attr.apb_only) begin
      dap_reason = ReasonApbOnly;
    end else if (dap_we_i && (dap_dec.attr.safety || dap_dec.unit_safety) && !gate_open) begin
      dap_reason = ReasonSafety;
    end
  end

  // shared read and write port
  addr_t reg_addr;
  logic reg_cfg;
  word_t reg_wdata;
  logic [3:0] reg_strb;
  logic reg_write;
  word_t reg_rdata;
  word_t cfg_rdata;

  assign reg_addr  = apb_reg_op ? apb_addr : dap_addr;
  assign reg_cfg   = apb_reg_op ? apb_dec.cfg : dap_dec.cfg;
  assign reg_wdata = apb_reg_op ? pwdata_i : dap_wdata_i;
  assign reg_strb  = apb_reg_op ? pstrb_i : 4'hF;
  assign reg_write = apb_reg_write || (dap_reg_op && dap_we_i && !dap_err);

  // control and status registers
  logic commit_done;
  logic commit_rejected;
  word_t regs_rdata;

  ery_regfile_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (reg_write),
      .addr_i           (reg_addr),
      .wr_data_i        (reg_wdata),
      .wr_strb_i        (reg_strb),
      .rd_data_o        (regs_rdata),
      .status_i         (status_i),
      .unit_irq_i       (unit_irq_i),
      .pair_irq_i       (pair_irq_i),
      .standby_i        (standby_i),
      .commit_done_i    (commit_done),
      .commit_rejected_i(commit_rejected),
      .cmd_o            (cmd_o),
      .cmd_taken_i      (cmd_taken_i),
      .sw_trip_o        (sw_trip_o),
      .ack_arm_o        (ack_arm_o),
      .ack_confirm_o    (ack_confirm_o),
      .maint_arm_o      (maint_arm_o),
      .maint_confirm_o  (maint_confirm_o),
      .pulse_cmd_o      (pulse_cmd_o),
      .pulse_cmd_taken_i(pulse_cmd_taken_i),
      .irq_o            (irq_o)
  );

  assign reg_rdata = reg_cfg ? cfg_rdata : regs_rdata;

  // configuration banks and tables
  core_cfg_t core_cfg;
  logic [NumBanks-1:0][WordWidth-1:0] crc_active;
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
      .idle_i           (idle_i),
      .core_cfg_o       (core_cfg),
      .pair_cfg_o       (pair_cfg_o),
      .crc_pending_o    (crc_pending_o),
      .matched_o        (matched_o),
      .swap_allow_i     (swap_allow_i),
      .swap_reject_i    (swap_reject_i),
      .atab_re_i        (atab_re_i),
      .atab_addr_i      (atab_addr_i),
      .atab_rdata_o     (atab_rdata_o),
      .atab_uncorr_o    (atab_uncorr_o),
      .jtab_re_i        (jtab_re_i),
      .jtab_addr_i      (jtab_addr_i),
      .jtab_rvalid_o    (jtab_rvalid_o),
      .jtab_rdata_o     (jtab_rdata_o),
      .jtab_uncorr_o    (jtab_uncorr_o),
      .cfg_re_i         (cfg_re_i),
      .cfg_bank_i       (cfg_bank_i),
      .cfg_addr_i       (cfg_addr_i),
      .cfg_rvalid_o     (cfg_rvalid_o),
      .cfg_rdata_o      (cfg_rdata_o),
      .cfg_uncorr_o     (cfg_uncorr_o),
      .cfg_crc_ref_o    (crc_active),
      .jobs_commit_o    (jobs_commit_o),
      .atab_mt_req_i    (atab_mt_req_i),
      .atab_mt_gnt_o    (atab_mt_gnt_o),
      .atab_mt_access_i (atab_mt_access_i),
      .atab_mt_we_i     (atab_mt_we_i),
      .atab_mt_addr_i   (atab_mt_addr_i),
      .atab_mt_wdata_i  (atab_mt_wdata_i),
      .atab_mt_rdata_o  (atab_mt_rdata_o),
      .jtab_mt_req_i    (jtab_mt_req_i),
      .jtab_mt_gnt_o    (jtab_mt_gnt_o),
      .jtab_mt_access_i (jtab_mt_access_i),
      .jtab_mt_we_i     (jtab_mt_we_i),
      .jtab_mt_addr_i   (jtab_mt_addr_i),
      .jtab_mt_wdata_i  (jtab_mt_wdata_i),
      .jtab_mt_rdata_o  (jtab_mt_rdata_o)
  );

  assign core_cfg_o    = core_cfg;
  assign cfg_crc_ref_o = crc_active;

  // Data in use is the active job bank, read by the scheduler and the CRC job.
  assign ecc_uncorr_o = jtab_uncorr_o || cfg_uncorr_o;

  // unit windows, one access in flight
  logic [NumWindows-1:0] win_valid_q;
  logic [WindowSelWidth-1:0] win_sel_q;
  win_req_t win_fields_q;
  logic win_port_q;
  logic win_unit_safety_q;
  logic win_start;
  logic win_done;
  win_rsp_t win_rsp;
  win_rsp_t [WindowSpan-1:0] win_rsp_all;
  addr_t win_addr;
  logic [WindowSelWidth-1:0] win_sel;

  assign win_start = apb_win_start || dap_win_start;
  assign win_addr  = apb_win_start ? apb_addr : dap_addr;
  assign win_sel   = WindowSelWidth'((win_addr - WindowBase) >> 8);
  assign win_rsp   = win_rsp_all[win_sel_q];
  assign win_done  = win_busy_q && win_rsp.ready;

  // Selects past the last window are never decoded. They answer at once with an error, so
  // every select value has a defined response.
  assign win_rsp_all = {{(WindowSpan - NumWindows) {NoWindowRsp}}, win_rsp_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_busy_q        <= 1'b0;
      win_valid_q       <= '0;
      win_sel_q         <= '0;
      win_fields_q      <= '0;
      win_port_q        <= 1'b0;
      win_unit_safety_q <= 1'b0;
    end else if (win_start) begin
      win_busy_q               <= 1'b1;
      win_valid_q              <= NumWindows'(1) << win_sel;
      win_sel_q                <= win_sel;
      win_port_q               <= dap_win_start;
      win_unit_safety_q        <= apb_win_start ? apb_dec.unit_safety : dap_dec.unit_safety;
      win_fields_q.valid       <= 1'b1;
      win_fields_q.index       <= win_addr[WindowIndexWidth+1:2];
      win_fields_q.port        <= dap_win_start;
      if (apb_win_start) begin
        win_fields_q.write     <= pwrite_i;
        win_fields_q.wdata     <= pwrite_i ? pwdata_i : '0;
        win_fields_q.strb      <= pwrite_i ? pstrb_i : '0;
        win_fields_q.safety_ok <= pwrite_i && pprot_i[0];
      end else begin
        win_fields_q.write     <= dap_we_i;
        win_fields_q.wdata     <= dap_we_i ? dap_wdata_i : '0;
        win_fields_q.strb      <= dap_we_i ? 4'hF : '0;
        win_fields_q.safety_ok <= dap_we_i && gate_open;
      end
    end else if (win_done) begin
      win_busy_q         <= 1'b0;
      win_valid_q        <= '0;
      win_fields_q.valid <= 1'b0;
    end
  end

  for (genvar w = 0; w < NumWindows; w++) begin : g_win
    always_comb begin
      win_req_o[w]       = win_fields_q;
      win_req_o[w].valid = win_valid_q[w];
    end
  end

  // port responses
  logic apb_tab_busy_q;
  logic dap_tab_busy_q;
  logic dap_tab_done;
  logic apb_tab_done;
  logic dap_win_done;
  logic apb_win_done;
  logic win_err_safety;

  assign apb_tab_done = tab_done && apb_tab_busy_q;
  assign dap_tab_done = tab_done && dap_tab_busy_q;
  assign apb_win_done = win_done && !win_port_q;
  assign dap_win_done = win_done && win_port_q;
  assign win_err_safety = win_fields_q.write && win_unit_safety_q && !win_fields_q.safety_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= '0;
      apb_wait_q     <= 1'b0;
      apb_tab_busy_q <= 1'b0;
      dap_tab_busy_q <= 1'b0;
      dap_busy_q     <= 1'b0;
      dap_we_q       <= 1'b0;
      dap_rvalid_q   <= 1'b0;
      dap_rdata_q    <= '0;
      dap_err_q      <= 1'b0;
      dap_reason_q   <= '0;
    end else begin
      // APB
      pready_q  <= apb_reg_op || apb_tab_done || apb_win_done;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      if (apb_reg_op) begin
        pslverr_q <= apb_err;
        prdata_q  <= (pwrite_i || apb_err) ? '0 : reg_rdata;
      end else if (apb_tab_done) begin
        prdata_q <= pwrite_i ? '0 : tab_rdata;
      end else if (apb_win_done) begin
        pslverr_q <= win_rsp.err;
        prdata_q  <= (win_fields_q.write || win_rsp.err) ? '0 : win_rsp.rdata;
      end
      if (apb_tab_start || apb_win_start) begin
        apb_wait_q <= 1'b1;
      end else if (apb_tab_done || apb_win_done) begin
        apb_wait_q <= 1'b0;
      end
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

      // diagnostic port
      if (dap_tab_start || dap_win_start) begin
        dap_busy_q <= 1'b1;
        dap_we_q   <= dap_we_i;
      end else if (dap_tab_done || dap_win_done) begin
        dap_busy_q <= 1'b0;
      end
      dap_rvalid_q <= dap_reg_op || dap_tab_done || dap_win_done;
      dap_err_q    <= 1'b0;
      dap_reason_q <= '0;
      dap_rdata_q  <= '0;
      if (dap_reg_op) begin
        dap_err_q    <= dap_err;
        dap_reason_q <= dap_err ? dap_reason : '0;
        dap_rdata_q  <= (dap_we_i || dap_err) ? '0 : reg_rdata;
      end else if (dap_tab_done) begin
        dap_rdata_q <= dap_we_q ? '0 : tab_rdata;
      end else if (dap_win_done) begin
        dap_err_q    <= win_rsp.err;
        dap_reason_q <= !win_rsp.err ? '0 : win_err_safety ? ReasonSafety : ReasonOther;
        dap_rdata_q  <= (dap_we_q || win_rsp.err) ? '0 : win_rsp.rdata;
      end
    end
  end

  assign pready_o         = pready_q;
  assign pslverr_o        = pslverr_q;
  assign prdata_o         = prdata_q;
  assign dap_gnt_o        = dap_gnt;
  assign dap_rvalid_o     = dap_rvalid_q;
  assign dap_rdata_o      = dap_rdata_q;
  assign dap_err_o        = dap_err_q;
  assign dap_err_reason_o = dap_reason_q;

  // unused inputs
  logic unused_bits;
  assign unused_bits = ^{paddr_i[1:0], pprot_i[2:1], dap_addr_i[1:0]};

  `ERY_ASSERT(ApbHeld_A, psel_i && penable_i && !pready_o |=> psel_i && penable_i, clk_i, rst_ni)
  `ERY_ASSERT(ApbStable_A, psel_i && !pready_o |=> $stable({paddr_i, pwrite_i, pwdata_i, pstrb_i,
                                                           pprot_i}), clk_i, rst_ni)
  `ERY_ASSERT(ApbSetupFirst_A, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `ERY_ASSERT(OneWaitState_A, apb_reg_op |=> pready_o, clk_i, rst_ni)
  `ERY_ASSERT(NoReadyFirstClock_A, pready_o |-> $past(psel_i && penable_i), clk_i, rst_ni)
  `ERY_ASSERT(ReadyInAccess_A, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `ERY_ASSERT(OneTableOwner_A, !(apb_tab_busy_q && dap_tab_busy_q), clk_i, rst_ni)
  `ERY_ASSERT(OneWriter_A, !(apb_reg_op && dap_reg_op), clk_i, rst_ni)
  `ERY_ASSERT(OneStart_A, $onehot0({apb_tab_start, apb_win_start, dap_tab_start, dap_win_start,
                                    apb_reg_op}), clk_i, rst_ni)
  `ERY_ASSERT(TableStartIdle_A, tab_start |-> tab_idle, clk_i, rst_ni)
  `ERY_ASSERT(ErrorOnlyWithReady_A, pslverr_o |-> pready_o, clk_i, rst_ni)
  `ERY_ASSERT(DapHeld_A, dap_req_i && !dap_gnt_o |=> dap_req_i, clk_i, rst_ni)
  `ERY_ASSERT(DapStable_A, dap_req_i && !dap_gnt_o |=> $stable({dap_we_i, dap_addr_i, dap_wdata_i}),
              clk_i, rst_ni)
  `ERY_ASSERT(ReasonWithError_A, dap_rvalid_o && dap_err_o |-> dap_err_reason_o != '0, clk_i, rst_ni)
  `ERY_ASSERT(WindowStable_A, win_busy_q && !win_rsp.ready |=> win_busy_q && $stable(
                              {win_valid_q, win_fields_q}), clk_i, rst_ni)
  `ERY_ASSERT(WindowAnswers_A, win_start |=> ##[0:WindowWaitMax-1] win_done, clk_i, rst_ni)
  `ERY_ASSERT(OneWindowValid_A, $onehot0(win_valid_q), clk_i, rst_ni)
  `ERY_ASSERT(WindowSelected_A, 32'(win_sel_q) < NumWindows, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(ResponseKnown_A, {pready_o, pslverr_o, dap_gnt_o, dap_rvalid_o, irq_o,
                                      win_valid_q}, clk_i, rst_ni)
  `ERY_COVER(PortWhileApbWaits_C, dap_gnt && apb_wait_q, clk_i, rst_ni)
  `ERY_COVER(WindowSameClock_C, win_start ##1 win_done, clk_i, rst_ni)

endmodule
