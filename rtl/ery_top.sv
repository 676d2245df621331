`include "ery_assert.svh"

module ery_top
  import ery_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // channel links towards the hub
  input  logic [NumChan-1:0]                ch_rx_tvalid_i,
  output logic [NumChan-1:0]                ch_rx_tready_o,
  input  logic [NumChan-1:0][WordWidth-1:0] ch_rx_tdata_i,
  input  logic [NumChan-1:0]                ch_rx_tlast_i,

  // channel links from the hub
  output logic [NumChan-1:0]                ch_tx_tvalid_o,
  input  logic [NumChan-1:0]                ch_tx_tready_i,
  output logic [NumChan-1:0][WordWidth-1:0] ch_tx_tdata_o,
  output logic [NumChan-1:0]                ch_tx_tlast_o,

  // output modules
  output logic                              om_tx_tvalid_o,
  input  logic                              om_tx_tready_i,
  output logic [WordWidth-1:0]              om_tx_tdata_o,
  output logic                              om_tx_tlast_o,
  input  logic                              om_rx_tvalid_i,
  output logic                              om_rx_tready_o,
  input  logic [WordWidth-1:0]              om_rx_tdata_i,
  input  logic                              om_rx_tlast_i,

  // safety peer link
  input  logic                              peer_rx_tvalid_i,
  output logic                              peer_rx_tready_o,
  input  logic [WordWidth-1:0]              peer_rx_tdata_i,
  input  logic                              peer_rx_tlast_i,
  output logic                              peer_tx_tvalid_o,
  input  logic                              peer_tx_tready_i,
  output logic [WordWidth-1:0]              peer_tx_tdata_o,
  output logic                              peer_tx_tlast_o,

  // hot-standby pair link
  input  logic                              pair_side_i,
  input  logic                              pair_rx_tvalid_i,
  output logic                              pair_rx_tready_o,
  input  logic [WordWidth-1:0]              pair_rx_tdata_i,
  input  logic                              pair_rx_tlast_i,
  output logic                              pair_tx_tvalid_o,
  input  logic                              pair_tx_tready_i,
  output logic [WordWidth-1:0]              pair_tx_tdata_o,
  output logic                              pair_tx_tlast_o,

  // de-energize pair
  output logic                              out_enable_o,
  output logic                              out_enable_n_o,

  // APB4 register file
  input  logic                              psel_i,
  input  logic                              penable_i,
  input  logic                              pwrite_i,
  input  logic [15:0]                       paddr_i,
  input  logic [WordWidth-1:0]              pwdata_i,
  input  logic [3:0]                        pstrb_i,
  input  logic [2:0]                        pprot_i,
  output logic [WordWidth-1:0]              prdata_o,
  output logic                              pready_o,
  output logic                              pslverr_o,
  output logic                              irq_o,

  // test access port
  input  logic                              tck_i,
  input  logic                              tms_i,
  input  logic                              tdi_i,
  input  logic                              trst_ni,
  output logic                              tdo_o,
  output logic                              tdo_oe_o,

  // entropy source and key store
  input  logic [WordWidth-1:0]              trng_data_i,
  input  logic                              trng_valid_i,
  output logic                              trng_ready_o,
  input  logic                              trng_health_ok_i,
  input  logic [79:0]                       otp_key_i,
  input  logic                              otp_key_valid_i
);

  logic rst_n;

  // reset release
  ery_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // configuration
  core_cfg_t core_cfg;
  analog_entry_t [1:0] atab_rdata;
  logic atab_re;
  logic [6:0] atab_addr;
  logic atab_uncorr;
  sw_cmd_t sw_cmd;
  logic sw_cmd_taken;
  logic sw_trip;
  logic ack_arm;
  logic ack_confirm;
  logic maint_arm;
  logic maint_confirm;
  pulse_cmd_t pulse_cmd;
  logic pulse_cmd_taken;
  logic regfile_uncorr;
  status_t status;

  // cycle sequencer
  logic tick;
  logic [31:0] cycle;
  logic [31:0] since_tick;
  logic win_active;
  logic win_close;
  logic win_bank;
  logic eval_start;
  logic [31:0] eval_cycle;
  logic eval_bank;
  logic eval_busy;
  logic sweep_start;
  pass_e sweep_pass;
  logic vote_start;
  logic compare_done;
  logic xcheck_done;
  logic analog_done;
  logic decide;
  logic decide_done;
  logic vote_done;
  logic vote_ready;
  logic cfg_boundary;
  logic idle;
  logic [31:0] idle_left;
  logic out_frame_start;
  logic [15:0] eval_latency;
  logic [15:0] eval_latency_max;
  logic us_tick;
  logic sec_tick;
  logic [19:0] usec;
  logic [31:0] sec;

  // receivers and image stores
  logic [NumChan-1:0] rx_done;
  rx_status_t [NumChan-1:0] rx_status;
  logic [NumChan-1:0] rx_relearn;
  logic [NumChan-1:0] img_wr_en;
  logic [NumChan-1:0] img_wr_bank;
  logic [NumChan-1:0][ImageAddrWidth-1:0] img_wr_addr;
  logic [NumChan-1:0][WordWidth-1:0] img_wr_data;
  logic [NumChan-1:0] img_rd_en;
  logic img_rd_bank;
  logic [ImageAddrWidth-1:0] img_rd_addr;
  logic [NumChan-1:0][WordWidth-1:0] img_rd_data;
  logic [NumChan-1:0] img_rd_corr;
  logic [NumChan-1:0] img_rd_uncorr;
  logic [NumChan-1:0] img_init_done;
  logic [NumChan-1:0][38:0] img_test_rdata;
  logic [NumChan-1:0] img_mt_gnt;
  logic xcheck_mt_gnt;
  logic [38:0] xcheck_mt_rdata;
  logic analog_mt_gnt;
  logic [38:0] analog_mt_rdata;
  logic agreed_mt_gnt;
  logic [38:0] agreed_mt_rdata;
  logic [NumChan-1:0] side_valid;
  frame_type_e [NumChan-1:0] side_type;
  logic [NumChan-1:0][WordWidth-1:0] side_data;
  logic [NumChan-1:0] side_last;
  logic [NumChan-1:0] side_ok;

  // sweep and comparison
  logic sweep_valid;
  sweep_word_t sweep_word;
  logic sweep_done;
  logic [NumChan-1:0] read_set;
  logic [NumChan-1:0] frame_ok;
  logic [NumChan-1:0] probation;
  logic [NumChan-1:0] expected;
  logic [NumChan-1:0] compare_set;
  logic [NumChan-1:0] vote_set_start;
  logic [NumChan-1:0] agreed_set;
  logic [15:0] ecc_corrected;
  logic [15:0] ecc_uncorrectable;
  logic sweep_ecc_trip;
  cmp_result_t cmp;
  logic [NumChan-1:0] cmp_compared;
  logic [NumChan-1:0] hash_attr;
  logic [NumChan-1:0] hash_major;
  logic hash_split;
  logic [NumChan-1:0] demand_attr;
  logic [NumChan-1:0] demand_major;
  logic [NumChan-1:0] input_attr;
  logic [NumChan-1:0] analog_attr;
  logic [15:0] xcheck_alarms;
  logic [15:0] analog_alarms;
  logic xcheck_agreed_valid;
  agreed_word_t xcheck_agreed;
  logic analog_agreed_valid;
  agreed_word_t analog_agreed;
  logic [NumGroups-1:0] group_trip;
  logic [31:0] cfg_group_1oo2;
  logic xcheck_uncorr;
  logic analog_uncorr;
  logic xcheck_init_done;
  logic analog_init_done;

  // agreed store and transmitters
  logic [NumChan-1:0] agreed_rd_req;
  logic [NumChan-1:0][1:0] agreed_rd_slot;
  logic [NumChan-1:0][7:0] agreed_rd_index;
  logic [NumChan-1:0] agreed_rd_gnt;
  logic [NumChan-1:0] agreed_rd_valid;
  logic [WordWidth-1:0] agreed_rd_data;
  logic [AgreedSlots-1:0] agreed_slot_valid;
  logic agreed_uncorr;
  logic agreed_init_done;
  logic [NumChan-1:0][15:0] sync_skipped;
  logic [NumChan-1:0][NumCmdPorts-1:0] cmd_ready;
  logic [NumChan-1:0][NumCmdPorts-1:0] cmd_sent;

  // health, voting and outputs
  health_in_t health_in;
  health_out_t health_a;
  health_out_t health_a_raw;
  logic [NumChan-1:0][4:0] probation_count_a_raw;
  logic [NumChan-1:0][7:0] persist_count_a_raw;
  logic [31:0] degraded_remaining_a_raw;
  logic decide_done_raw;
  logic voter_test_en;
  vote_in_t voter_test_in;
  logic voter_busy;
  logic health_test_en;
  health_in_t health_test_in;
  health_cfg_t health_test_cfg;
  health_next_t health_next_a;
  health_next_t health_next_b;
  health_state_t health_test_state;
  logic health_test_xchg;
  logic health_busy;
  health_out_t health_b;
  logic [NumChan-1:0][4:0] probation_count_a;
  logic [NumChan-1:0][4:0] probation_count_b;
  logic [NumChan-1:0][7:0] persist_count_a;
  logic [NumChan-1:0][7:0] persist_count_b;
  logic [31:0] degraded_remaining_a;
  logic [31:0] degraded_remaining_b;
  logic decide_done_b;
  logic cmd_taken_b;
  logic health_event_valid;
  event_req_t health_event;
  logic health_event_valid_b;
  event_req_t health_event_b;
  logic dap_gnt;
  logic dap_rvalid;
  logic [WordWidth-1:0] dap_rdata;
  logic dap_err;
  logic unused_outputs;
  logic job_pulse_taken;
  logic job_pulse_done;
  job_result_e job_pulse_result;
  vote_in_t vote_in;
  logic vote_a_valid;
  vote_out_t vote_a;
  logic vote_b_valid;
  vote_out_t vote_b;
  logic dup_mismatch;
  logic tripped;
  logic trip_new;
  logic [NumTripCauses-1:0] trip_cause;
  logic [NumTripCauses-1:0] trip_latched;
  logic [NumTripCauses-1:0] trip_present;
  logic maintenance;
  logic [3:0] ack_status;
  logic ack_refused;
  logic frame_end;
  logic frame_end_tripflag;
  logic trip_frame_accepted;
  logic [NumGroups-1:0] readback_alarm;
  logic [15:0] readback_faults;
  pulse_result_t pulse_result;
  logic [31:0] output_frames;
  logic out_event_valid;
  event_req_t out_event;
  logic safe_event_valid;
  event_req_t safe_event;

  // resync engine
  resync_result_t resync_result;
  logic [NumChan-1:0] resync_cmd_valid;
  cmd_hdr_t [NumChan-1:0] resync_cmd_hdr;
  logic [NumChan-1:0][WordWidth-1:0] resync_cmd_data;
  logic [NumChan-1:0] resync_cmd_last;
  logic [NumChan-1:0] resync_cmd_bad;
  logic [NumChan-1:0] resync_cmd_ready;
  logic [NumChan-1:0] resync_cmd_sent;
  logic resync_irq;
  logic resync_event_valid;
  event_req_t resync_event;
  logic resync_ecc_corr;
  logic resync_ecc_uncorr;
  logic resync_mt_gnt;
  logic [38:0] resync_mt_rdata;

  // transmitter command ports
  logic [NumChan-1:0][NumCmdPorts-1:0] cmd_valid;
  cmd_hdr_t [NumChan-1:0][NumCmdPorts-1:0] cmd_hdr;
  logic [NumChan-1:0][NumCmdPorts-1:0][WordWidth-1:0] cmd_data;
  logic [NumChan-1:0][NumCmdPorts-1:0] cmd_last;
  logic [NumChan-1:0][NumCmdPorts-1:0] cmd_bad;

  // diagnostics scheduler and its jobs
  job_entry_t exec_entry;
  logic [JobIndexWidth-1:0] exec_job;
  logic [11:0] exec_budget_left;
  logic jtab_re;
  logic [JobIndexWidth-1:0] jtab_addr;
  logic selftest_start;
  logic selftest_done;
  job_result_e selftest_result;
  logic [ChanIdWidth-1:0] selftest_chan;
  logic selftest_port_fault;
  logic march_start;
  logic march_done;
  job_result_e march_result;
  logic [ChanIdWidth-1:0] march_chan;
  logic march_trip;
  logic crc_start;
  logic crc_done;
  job_result_e crc_result;
  logic [ChanIdWidth-1:0] crc_chan;
  logic cfg_crc_trip;
  logic cfg_re;
  logic [1:0] cfg_bank;
  logic [8:0] cfg_addr;
  logic loop_start;
  logic loop_done;
  job_result_e loop_result;
  logic [ChanIdWidth-1:0] loop_chan;
  logic [NumChan-1:0] loop_busy;
  job_report_t loop_report;
  logic loop_report_ready;
  logic [NumChan-1:0] loop_cmd_valid;
  cmd_hdr_t [NumChan-1:0] loop_cmd_hdr;
  logic [NumChan-1:0][WordWidth-1:0] loop_cmd_data;
  logic [NumChan-1:0] loop_cmd_last;
  logic [NumChan-1:0] loop_cmd_ready;
  logic job_pulse_arm;
  pulse_cmd_t job_pulse;
  job_report_t job_report;
  job_plan_t job_plan;
  logic plan_done;
  logic [NumIrq-1:0] diag_irq;
  logic diag_event_valid;
  event_req_t diag_event;

  // march ports, one per RAM number
  localparam int unsigned NumMarchRams = 12;
  logic [NumMarchRams-1:0] mt_req;
  logic [NumMarchRams-1:0] mt_gnt;
  logic [NumMarchRams-1:0] mt_access;
  logic mt_we;
  logic mt_bank;
  logic [11:0] mt_addr;
  logic [71:0] mt_wdata;
  logic [NumMarchRams-1:0][71:0] mt_rdata;

  // recorder and tracker
  logic [NumEventSources-1:0] soe_valid;
  event_req_t [NumEventSources-1:0] soe_event;
  logic soe_init_done;
  logic soe_ecc_uncorr;
  logic soe_mt_gnt;
  logic [71:0] soe_mt_rdata;
  logic proof_init_done;
  logic proof_ecc_corr;
  logic proof_ecc_uncorr;
  logic proof_mt_gnt;
  logic [71:0] proof_mt_rdata;

  // diagnostic port
  logic dap_req;
  logic dap_we;
  logic [15:0] dap_addr;
  logic [WordWidth-1:0] dap_wdata;
  logic port_event_valid;
  event_req_t port_event;

  // safety peer link
  peer_cfg_t peer_config;
  logic [GroupWidth-1:0] vote_group;
  logic [WordWidth-1:0] vote_peer_trip;
  logic peer_trip;
  logic peer_event_valid;
  event_req_t peer_event;
  logic peer_state_change;

  // hot-standby pairing
  logic pair_side;
  health_result_t pair_health;
  logic pair_vote_wait;
  logic pair_vote_go;
  logic pair_tick_adjust_valid;
  logic signed [PairAdjustWidth-1:0] pair_tick_adjust;
  logic pair_cycle_load_valid;
  logic [31:0] pair_cycle_load;
  logic pair_health_load;
  health_result_t pair_health_load_result;
  logic pair_analog_load;
  logic [NumAnalog-1:0] pair_analog_trip;
  logic pair_primary_valid;
  logic [NumGroups-1:0] pair_primary_group_trip;
  logic [PeerCrossWords-1:0][31:0] pair_primary_applied;
  pulse_cmd_t pair_primary_pulse;
  pulse_cmd_t out_cycle_pulse;
  logic pair_mirror_load;
  peer_mirror_t pair_mirror;
  logic [NumCfgBanks-1:0] pair_swap_allow;
  logic [NumCfgBanks-1:0] pair_swap_reject;
  pair_role_e pair_role;
  logic [PairEpochWidth-1:0] pair_epoch;
  logic pair_side_held;
  pair_role_e pair_out_role;
  logic pair_standby;
  logic pair_leave_primary;
  logic pair_isolate_resync;
  logic pair_trip_primary;
  logic pair_trip;
  logic pair_event_valid;
  event_req_t pair_event;
  logic pair_irq;

  // pairing fields of the active core bank
  pair_cfg_t pair_cfg;
  logic [NumCfgBanks-1:0][WordWidth-1:0] pair_crc_pending;
  logic [NumCfgBanks-1:0] pair_matched;
  logic pair_skip_pulse;
  logic pair_skip_loopback;
  logic [NumAnalog-1:0] analog_trip;
  sw_cmd_t decide_cmd;
  health_out_t health_live;
  health_out_t live_hold_q;
  logic [NumChan-1:0][4:0] live_probation_q;
  logic [NumChan-1:0][7:0] live_persist_q;
  logic [31:0] live_remaining_q;
  logic live_held;
  logic [31:0] out_payload_crc;
  logic out_readback_good;
  logic [31:0] out_readback_cycle;
  logic out_readback_checked;
  logic out_readback_fault;

  // register file ports of the units
  logic [1:0] dap_err_reason;
  win_req_t [NumWindows-1:0] win_req;
  win_rsp_t [NumWindows-1:0] win_rsp;
  logic jtab_rvalid;
  job_entry_t jtab_rdata;
  logic jtab_uncorr;
  logic cfg_rvalid;
  logic [WordWidth-1:0] cfg_rdata;
  logic cfg_uncorr;
  logic [2:0][WordWidth-1:0] cfg_crc_ref;
  logic jobs_commit;
  logic atab_mt_gnt;
  logic [71:0] atab_mt_rdata;
  logic jtab_mt_gnt;
  logic [71:0] jtab_mt_rdata;

  logic [NumIrq-1:0] unit_irq;

  // channel sets
  for (genvar c = 0; c < NumChan; c++) begin : g_chan_sets
    assign frame_ok[c]  = rx_status[c].frame_ok;
    assign probation[c] = health_a.state[c] == CH_PROBATION;
    assign expected[c]  = health_a.voting[c] || probation[c];
  end

  assign compare_set    = expected & frame_ok;
  assign vote_set_start = health_a.voting & frame_ok;
  assign agreed_set     = health_a.voting & frame_ok;
  assign read_set       = (sweep_pass == PASS_COMPARE) ? compare_set : agreed_set;

  // Icarus 13 takes a wildcard-imported package name in a port expression for an implicit
  // one-bit net, so the vote start is formed here and its net connected.
  assign vote_start = sweep_start && (sweep_pass == PASS_VOTE);

  ery_cycle_seq u_cycle_seq (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .period_i           (core_cfg.period),
    .win_open_i         (core_cfg.win_open),
    .win_close_i        (core_cfg.win_close),
    .rx_done_i          (rx_done),
    .expected_i         (expected),
    .tick_adjust_valid_i(pair_tick_adjust_valid),
    .tick_adjust_i      (pair_tick_adjust),
    .cycle_load_valid_i (pair_cycle_load_valid),
    .cycle_load_i       (pair_cycle_load),
    .tick_o             (tick),
    .cycle_o            (cycle),
    .since_tick_o       (since_tick),
    .win_active_o       (win_active),
    .win_close_o        (win_close),
    .win_bank_o         (win_bank),
    .eval_start_o       (eval_start),
    .eval_cycle_o       (eval_cycle),
    .eval_bank_o        (eval_bank),
    .eval_busy_o        (eval_busy),
    .sweep_start_o      (sweep_start),
    .sweep_pass_o       (sweep_pass),
    .compare_done_i     (compare_done),
    .xcheck_done_i      (xcheck_done),
    .analog_done_i      (analog_done),
    .decide_o           (decide),
    .decide_done_i      (decide_done),
    .vote_done_i        (vote_done),
    .vote_wait_i        (pair_vote_wait),
    .vote_go_i          (pair_vote_go),
    .vote_ready_o       (vote_ready),
    .cfg_boundary_o     (cfg_boundary),
    .idle_o             (idle),
    .idle_left_o        (idle_left),
    .out_frame_start_i  (out_frame_start),
    .eval_latency_o     (eval_latency),
    .eval_latency_max_o (eval_latency_max),
    .us_tick_o          (us_tick),
    .sec_tick_o         (sec_tick),
    .usec_o             (usec),
    .sec_o              (sec)
  );

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    ery_chan_rx #(
      .ChanId(c)
    ) u_chan_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .s_tvalid_i  (ch_rx_tvalid_i[c]),
      .s_tready_o  (ch_rx_tready_o[c]),
      .s_tdata_i   (ch_rx_tdata_i[c]),
      .s_tlast_i   (ch_rx_tlast_i[c]),
      .win_active_i(win_active),
      .win_cycle_i (cycle),
      .win_bank_i  (win_bank),
      .freeze_i    (eval_start),
      .relearn_i   (rx_relearn[c]),
      .done_o      (rx_done[c]),
      .status_o    (rx_status[c]),
      .wr_en_o     (img_wr_en[c]),
      .wr_bank_o   (img_wr_bank[c]),
      .wr_addr_o   (img_wr_addr[c]),
      .wr_data_o   (img_wr_data[c]),
      .side_valid_o(side_valid[c]),
      .side_type_o (side_type[c]),
      .side_data_o (side_data[c]),
      .side_last_o (side_last[c]),
      .side_ok_o   (side_ok[c])
    );

    ery_image_store u_image_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .init_done_o (img_init_done[c]),
      .wr_en_i     (img_wr_en[c]),
      .wr_bank_i   (img_wr_bank[c]),
      .wr_addr_i   (img_wr_addr[c]),
      .wr_data_i   (img_wr_data[c]),
      .rd_en_i     (img_rd_en[c]),
      .rd_bank_i   (img_rd_bank),
      .rd_addr_i   (img_rd_addr),
      .rd_data_o   (img_rd_data[c]),
      .rd_corr_o   (img_rd_corr[c]),
      .rd_uncorr_o (img_rd_uncorr[c]),
      .idle_i      (idle),
      .mt_req_i    (mt_req[RAM_IMAGE0+c]),
      .mt_gnt_o    (img_mt_gnt[c]),
      .mt_access_i (mt_access[RAM_IMAGE0+c]),
      .mt_we_i     (mt_we),
      .mt_bank_i   (mt_bank),
      .mt_addr_i   (mt_addr[ImageAddrWidth-1:0]),
      .mt_wdata_i  (mt_wdata[38:0]),
      .mt_rdata_o  (img_test_rdata[c])
    );

    ery_chan_tx #(
      .ChanId(c)
    ) u_chan_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tick_i         (tick),
      .cycle_i        (cycle),
      .health_i       (health_live),
      .tripped_i      (tripped),
      .role_i         (pair_role),
      .side_i         (pair_side_held),
      .epoch_i        (pair_epoch),
      .agreed_req_o   (agreed_rd_req[c]),
      .agreed_slot_o  (agreed_rd_slot[c]),
      .agreed_index_o (agreed_rd_index[c]),
      .agreed_gnt_i   (agreed_rd_gnt[c]),
      .agreed_rvalid_i(agreed_rd_valid[c]),
      .agreed_rdata_i (agreed_rd_data),
      .agreed_valid_i (agreed_slot_valid),
      .cmd_valid_i    (cmd_valid[c]),
      .cmd_ready_o    (cmd_ready[c]),
      .cmd_hdr_i      (cmd_hdr[c]),
      .cmd_data_i     (cmd_data[c]),
      .cmd_last_i     (cmd_last[c]),
      .cmd_bad_i      (cmd_bad[c]),
      .cmd_sent_o     (cmd_sent[c]),
      .m_tvalid_o     (ch_tx_tvalid_o[c]),
      .m_tready_i     (ch_tx_tready_i[c]),
      .m_tdata_o      (ch_tx_tdata_o[c]),
      .m_tlast_o      (ch_tx_tlast_o[c]),
      .sync_skipped_o (sync_skipped[c])
    );
  end

  // command ports: resync engine first, loopback patterns second
  for (genvar c = 0; c < NumChan; c++) begin : g_cmd_ports
    assign cmd_valid[c][CmdPortResync]   = resync_cmd_valid[c];
    assign cmd_hdr[c][CmdPortResync]     = resync_cmd_hdr[c];
    assign cmd_data[c][CmdPortResync]    = resync_cmd_data[c];
    assign cmd_last[c][CmdPortResync]    = resync_cmd_last[c];
    assign cmd_bad[c]                    = NumCmdPorts'(resync_cmd_bad[c]) << CmdPortResync;
    assign cmd_valid[c][CmdPortLoopback] = loop_cmd_valid[c];
    assign cmd_hdr[c][CmdPortLoopback]   = loop_cmd_hdr[c];
    assign cmd_data[c][CmdPortLoopback]  = loop_cmd_data[c];
    assign cmd_last[c][CmdPortLoopback]  = loop_cmd_last[c];
    assign resync_cmd_ready[c]           = cmd_ready[c][CmdPortResync];
    assign resync_cmd_sent[c]            = cmd_sent[c][CmdPortResync];
    assign loop_cmd_ready[c]             = cmd_ready[c][CmdPortLoopback];
  end

  ery_sweep u_sweep (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .start_i            (sweep_start),
    .pass_i             (sweep_pass),
    .bank_i             (eval_bank),
    .read_set_i         (read_set),
    .rd_en_o            (img_rd_en),
    .rd_bank_o          (img_rd_bank),
    .rd_addr_o          (img_rd_addr),
    .rd_data_i          (img_rd_data),
    .rd_corr_i          (img_rd_corr),
    .rd_uncorr_i        (img_rd_uncorr),
    .word_valid_o       (sweep_valid),
    .word_o             (sweep_word),
    .done_o             (sweep_done),
    .ecc_corrected_o    (ecc_corrected),
    .ecc_uncorrectable_o(ecc_uncorrectable),
    .ecc_trip_o         (sweep_ecc_trip)
  );

  ery_compare u_compare (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .word_valid_i  (sweep_valid),
    .word_i        (sweep_word),
    .compare_set_i (compare_set),
    .voting_i      (vote_set_start),
    .compared_o    (cmp_compared),
    .hash_attr_o   (hash_attr),
    .hash_major_o  (hash_major),
    .hash_split_o  (hash_split),
    .demand_attr_o (demand_attr),
    .demand_major_o(demand_major),
    .done_o        (compare_done)
  );

  ery_xcheck u_xcheck (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_o   (xcheck_init_done),
    .word_valid_i  (sweep_valid),
    .word_i        (sweep_word),
    .compare_set_i (vote_set_start),
    .agreed_set_i  (agreed_set),
    .filter_i      (core_cfg.xcheck_filter[3:0]),
    .input_attr_o  (input_attr),
    .alarms_o      (xcheck_alarms),
    .done_o        (xcheck_done),
    .agreed_valid_o(xcheck_agreed_valid),
    .agreed_o      (xcheck_agreed),
    .ecc_uncorr_o  (xcheck_uncorr),
    .idle_i        (idle),
    .mt_req_i      (mt_req[RAM_XCHECK]),
    .mt_gnt_o      (xcheck_mt_gnt),
    .mt_access_i   (mt_access[RAM_XCHECK]),
    .mt_we_i       (mt_we),
    .mt_addr_i     (mt_addr[7:0]),
    .mt_wdata_i    (mt_wdata[38:0]),
    .mt_rdata_o    (xcheck_mt_rdata)
  );

  ery_analog_sel u_analog_sel (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_o   (analog_init_done),
    .word_valid_i  (sweep_valid),
    .word_i        (sweep_word),
    .compare_set_i (vote_set_start),
    .agreed_set_i  (agreed_set),
    .tab_re_o      (atab_re),
    .tab_addr_o    (atab_addr),
    .tab_rdata_i   (atab_rdata),
    .tab_uncorr_i  (atab_uncorr),
    .analog_attr_o (analog_attr),
    .alarms_o      (analog_alarms),
    .done_o        (analog_done),
    .agreed_valid_o(analog_agreed_valid),
    .agreed_o      (analog_agreed),
    .group_trip_o  (group_trip),
    .trip_o        (analog_trip),
    .trip_load_i   (pair_analog_load),
    .trip_load_state_i(pair_analog_trip),
    .ecc_uncorr_o  (analog_uncorr),
    .idle_i        (idle),
    .mt_req_i      (mt_req[RAM_ANALOG]),
    .mt_gnt_o      (analog_mt_gnt),
    .mt_access_i   (mt_access[RAM_ANALOG]),
    .mt_we_i       (mt_we),
    .mt_addr_i     (mt_addr[6:0]),
    .mt_wdata_i    (mt_wdata[38:0]),
    .mt_rdata_o    (analog_mt_rdata)
  );

  ery_agreed_store u_agreed_store (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .init_done_o   (agreed_init_done),
    .eval_start_i  (eval_start),
    .eval_cycle_i  (eval_cycle),
    .slot_valid_i  (|agreed_set),
    .in_valid_i    (xcheck_agreed_valid),
    .in_word_i     (xcheck_agreed),
    .an_valid_i    (analog_agreed_valid),
    .an_word_i     (analog_agreed),
    .rd_req_i      (agreed_rd_req),
    .rd_slot_i     (agreed_rd_slot),
    .rd_index_i    (agreed_rd_index),
    .rd_gnt_o      (agreed_rd_gnt),
    .rd_valid_o    (agreed_rd_valid),
    .rd_data_o     (agreed_rd_data),
    .slot_valid_o  (agreed_slot_valid),
    .ecc_uncorr_o  (agreed_uncorr),
    .mt_req_i      (mt_req[RAM_AGREED]),
    .mt_gnt_o      (agreed_mt_gnt),
    .mt_access_i   (mt_access[RAM_AGREED]),
    .mt_we_i       (mt_we),
    .mt_addr_i     (mt_addr[AgreedAddrWidth-1:0]),
    .mt_wdata_i    (mt_wdata[38:0]),
    .mt_rdata_o    (agreed_mt_rdata)
  );

  // decision inputs
  always_comb begin
    cmp              = '0;
    cmp.compared     = cmp_compared;
    cmp.hash_attr    = hash_attr;
    cmp.hash_major   = hash_major;
    cmp.hash_split   = hash_split;
    cmp.demand_attr  = demand_attr;
    cmp.demand_major = demand_major;
    cmp.input_attr   = input_attr;
    cmp.analog_attr  = analog_attr;
  end

  // The first decision after a claim isolates every channel still in RESYNC, as a software
  // isolate would, so that its resync starts again from the new primary.
  always_comb begin
    decide_cmd = sw_cmd;
    for (int c = 0; c < NumChan; c++) begin
      if (pair_isolate_resync && health_a.state[c] == CH_RESYNC) begin
        decide_cmd.isolate[c] = 1'b1;
      end
    end
  end

  // Zero between decisions and loads, because the health managers OR a self-test pattern
  // into it. The load comes at a match point, outside the decide strobe.
  always_comb begin
    health_in             = '0;
    health_in.load        = pair_health_load;
    health_in.load_result = pair_health_load ? pair_health_load_result : '0;
    if (decide) begin
      health_in.decide    = 1'b1;
      health_in.rx_status = rx_status;
      health_in.cmp       = cmp;
      health_in.resync    = resync_result;
      health_in.cmd       = decide_cmd;
      health_in.tripped   = tripped;
    end
  end

  // Copy B holds its state complemented. Every copy keeps its hierarchy, because flat
  // synthesis merged the voter copy B into copy A and left nothing to compare.
  (* keep_hierarchy *)
  ery_health #(
    .Complement(1'b0)
  ) u_health_a (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .in_i                (health_in),
    .persist_limit_i     (core_cfg.persist_limit[7:0]),
    .degraded_cycles_i   (core_cfg.degraded_cycles),
    .auto_resync_i       (core_cfg.auto_resync[NumChan-1:0]),
    .test_en_i           (health_test_en),
    .test_in_i           (health_test_in),
    .test_cfg_i          (health_test_cfg),
    .test_state_i        (health_test_state),
    .test_xchg_i         (health_test_xchg),
    .health_o            (health_a_raw),
    .probation_count_o   (probation_count_a_raw),
    .persist_count_o     (persist_count_a_raw),
    .degraded_remaining_o(degraded_remaining_a_raw),
    .decide_done_o       (decide_done_raw),
    .cmd_taken_o         (sw_cmd_taken),
    .event_valid_o       (health_event_valid),
    .event_o             (health_event),
    .next_o              (health_next_a)
  );

  (* keep_hierarchy *)
  ery_health #(
    .Complement(1'b1)
  ) u_health_b (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .in_i                (health_in),
    .persist_limit_i     (core_cfg.persist_limit[7:0]),
    .degraded_cycles_i   (core_cfg.degraded_cycles),
    .auto_resync_i       (core_cfg.auto_resync[NumChan-1:0]),
    .test_en_i           (health_test_en),
    .test_in_i           (health_test_in),
    .test_cfg_i          (health_test_cfg),
    .test_state_i        (health_test_state),
    .test_xchg_i         (health_test_xchg),
    .health_o            (health_b),
    .probation_count_o   (probation_count_b),
    .persist_count_o     (persist_count_b),
    .degraded_remaining_o(degraded_remaining_b),
    .decide_done_o       (decide_done_b),
    .cmd_taken_o         (cmd_taken_b),
    .event_valid_o       (health_event_valid_b),
    .event_o             (health_event_b),
    .next_o              (health_next_b)
  );

  // Copy A as the rest of the block sees it, held while self-test decisions pass through its
  // live registers and until both copies have restored them. Its records are dropped then.
  health_out_t health_hold_q;
  logic [NumChan-1:0][4:0] probation_hold_q;
  logic [NumChan-1:0][7:0] persist_hold_q;
  logic [31:0] degraded_hold_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      health_hold_q    <= '0;
      probation_hold_q <= '0;
      persist_hold_q   <= '0;
      degraded_hold_q  <= '0;
    end else if (!health_busy) begin
      health_hold_q    <= health_a_raw;
      probation_hold_q <= probation_count_a_raw;
      persist_hold_q   <= persist_count_a_raw;
      degraded_hold_q  <= degraded_remaining_a_raw;
    end
  end

  assign health_a             = health_busy ? health_hold_q : health_a_raw;
  assign probation_count_a    = health_busy ? probation_hold_q : probation_count_a_raw;
  assign persist_count_a      = health_busy ? persist_hold_q : persist_count_a_raw;
  assign degraded_remaining_a = health_busy ? degraded_hold_q : degraded_remaining_a_raw;
  assign decide_done          = decide_done_raw && !health_busy;

  // Decision result of the live consumers. A STANDBY shows a new result only from its vote
  // pass start, when the health copies hold the primary's load or the hub's own result.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      live_hold_q      <= '0;
      live_probation_q <= '0;
      live_persist_q   <= '0;
      live_remaining_q <= '0;
    end else if (!pair_standby || vote_start) begin
      live_hold_q      <= health_a;
      live_probation_q <= probation_count_a;
      live_persist_q   <= persist_count_a;
      live_remaining_q <= degraded_remaining_a;
    end
  end

  assign live_held   = pair_standby && !vote_start;
  assign health_live = live_held ? live_hold_q : health_a;

  // A fault of the shared exchange control can restore both copies to the same wrong state,
  // which the comparator cannot see. On the clock after the closing exchange the restored
  // state of copy A must therefore equal the one held since the clock before the job.
  logic health_test_en_q;
  logic restore_check;
  logic restore_differs;
  logic restore_fault_q;

  assign restore_check = health_test_en_q && !health_test_en;
  assign restore_differs = (health_a_raw.state != health_hold_q.state) ||
      (health_a_raw.mode != health_hold_q.mode) || (degraded_remaining_a_raw != degraded_hold_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      health_test_en_q <= 1'b0;
      restore_fault_q  <= 1'b0;
    end else begin
      health_test_en_q <= health_test_en;
      restore_fault_q  <= restore_check && restore_differs;
    end
  end

  ery_selftest u_selftest (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .start_i            (selftest_start),
    .entry_i            (exec_entry),
    .budget_left_i      (exec_budget_left),
    .mismatch_i         (dup_mismatch || restore_fault_q),
    .done_o             (selftest_done),
    .result_o           (selftest_result),
    .chan_o             (selftest_chan),
    .voter_test_en_o    (voter_test_en),
    .voter_test_in_o    (voter_test_in),
    .voter_busy_o       (voter_busy),
    .health_test_en_o   (health_test_en),
    .health_test_in_o   (health_test_in),
    .health_test_cfg_o  (health_test_cfg),
    .health_test_state_o(health_test_state),
    .health_test_xchg_o (health_test_xchg),
    .health_busy_o      (health_busy),
    .test_port_fault_o  (selftest_port_fault)
  );

  // Vote pass word with its group options. Every field is zero between vote words, because
  // the voters OR a self-test pattern into this word.
  assign cfg_group_1oo2 = core_cfg.group_1oo2;

  always_comb begin
    vote_in = '0;
    if (sweep_valid && (sweep_word.pass == PASS_VOTE)) begin
      vote_in.valid       = 1'b1;
      vote_in.word.group  = sweep_word.addr[GroupWidth-1:0];
      vote_in.word.demand = sweep_word.data;
      vote_in.word.last   = sweep_word.last;
      vote_in.voting      = health_live.voting;
      vote_in.mode        = health_live.mode;
      vote_in.group_1oo2  = cfg_group_1oo2[sweep_word.addr[GroupWidth-1:0]];
      vote_in.group_trip  = pair_primary_valid ?
          pair_primary_group_trip[sweep_word.addr[GroupWidth-1:0]] :
          group_trip[sweep_word.addr[GroupWidth-1:0]];
      vote_in.peer_trip   = vote_peer_trip;
    end
  end

  (* keep_hierarchy *)
  ery_voter #(
    .Complement(1'b0)
  ) u_voter_a (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .in_i     (vote_in),
    .test_en_i(voter_test_en),
    .test_in_i(voter_test_in),
    .valid_o  (vote_a_valid),
    .out_o    (vote_a)
  );

  (* keep_hierarchy *)
  ery_voter #(
    .Complement(1'b1)
  ) u_voter_b (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .in_i     (vote_in),
    .test_en_i(voter_test_en),
    .test_in_i(voter_test_in),
    .valid_o  (vote_b_valid),
    .out_o    (vote_b)
  );

  // peer link
  assign peer_config = peer_cfg(core_cfg);
  assign vote_group  = sweep_word.addr[GroupWidth-1:0];

  // mirror state and applied words, for the decision telegram
  peer_mirror_t peer_mirror;
  logic [PeerCrossWords-1:0][WordWidth-1:0] peer_applied;

  // The transmitter takes copy A's words as the output controller does, masked during a
  // voter test.
  ery_peer_link u_peer_link (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .s_tvalid_i               (peer_rx_tvalid_i),
    .s_tready_o               (peer_rx_tready_o),
    .s_tdata_i                (peer_rx_tdata_i),
    .s_tlast_i                (peer_rx_tlast_i),
    .m_tvalid_o               (peer_tx_tvalid_o),
    .m_tready_i               (peer_tx_tready_i),
    .m_tdata_o                (peer_tx_tdata_o),
    .m_tlast_o                (peer_tx_tlast_o),
    .cfg_i                    (peer_config),
    .cfg_boundary_i           (cfg_boundary),
    .us_tick_i                (us_tick),
    .vote_start_i             (vote_start),
    .vote_group_i             (vote_group),
    .vote_peer_trip_o         (vote_peer_trip),
    .local_valid_i            (vote_a_valid && !voter_busy),
    .local_i                  (vote_a),
    .tripped_i                (tripped),
    .mode_i                   (health_live.mode),
    .win_req_i                (win_req[WIN_PEER]),
    .win_rsp_o                (win_rsp[WIN_PEER]),
    .trip_o                   (peer_trip),
    .event_valid_o            (peer_event_valid),
    .event_o                  (peer_event),
    .state_change_o           (peer_state_change),
    .role_i                   (pair_role),
    .epoch_i                  (pair_epoch),
    .mirror_load_i            (pair_mirror_load),
    .mirror_i                 (pair_mirror),
    .mirror_o                 (peer_mirror),
    .applied_override_valid_i (pair_primary_valid),
    .applied_override_i       (pair_primary_applied),
    .applied_o                (peer_applied)
  );

  // pair side
  ery_sync_bit_free u_pair_side_sync (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   (pair_side_i),
    .q_o   (pair_side)
  );

  // own decision, as held during a self-test
  always_comb begin
    pair_health.health    = health_a;
    pair_health.probation = probation_count_a;
    pair_health.persist   = persist_count_a;
    pair_health.remaining = degraded_remaining_a;
  end

  // pairing control
  ery_pair_ctrl u_pair_ctrl (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .s_tvalid_i          (pair_rx_tvalid_i),
    .s_tready_o          (pair_rx_tready_o),
    .s_tdata_i           (pair_rx_tdata_i),
    .s_tlast_i           (pair_rx_tlast_i),
    .m_tvalid_o          (pair_tx_tvalid_o),
    .m_tready_i          (pair_tx_tready_i),
    .m_tdata_o           (pair_tx_tdata_o),
    .m_tlast_o           (pair_tx_tlast_o),
    .side_i              (pair_side),
    .cfg_i               (pair_cfg),
    .period_i            (core_cfg.period),
    .cfg_boundary_i      (cfg_boundary),
    .us_tick_i           (us_tick),
    .tick_i              (tick),
    .cycle_i             (cycle),
    .since_tick_i        (since_tick),
    .eval_start_i        (eval_start),
    .eval_cycle_i        (eval_cycle),
    .vote_ready_i        (vote_ready),
    .vote_start_i        (vote_start),
    .vote_wait_o         (pair_vote_wait),
    .vote_go_o           (pair_vote_go),
    .tick_adjust_valid_o (pair_tick_adjust_valid),
    .tick_adjust_o       (pair_tick_adjust),
    .cycle_load_valid_o  (pair_cycle_load_valid),
    .cycle_load_o        (pair_cycle_load),
    .health_i            (pair_health),
    .health_load_o       (pair_health_load),
    .health_load_result_o(pair_health_load_result),
    .analog_trip_i       (analog_trip),
    .analog_group_trip_i (group_trip),
    .analog_load_o       (pair_analog_load),
    .analog_trip_o       (pair_analog_trip),
    .primary_valid_o     (pair_primary_valid),
    .primary_group_trip_o(pair_primary_group_trip),
    .primary_applied_o   (pair_primary_applied),
    .primary_pulse_o     (pair_primary_pulse),
    .peer_mirror_i       (peer_mirror),
    .peer_applied_i      (peer_applied),
    .peer_mirror_load_o  (pair_mirror_load),
    .peer_mirror_o       (pair_mirror),
    .payload_crc_i       (out_payload_crc),
    .pulse_i             (out_cycle_pulse),
    .readback_good_i     (out_readback_good),
    .readback_cycle_i    (out_readback_cycle),
    .readback_checked_i  (out_readback_checked),
    .readback_fault_i    (out_readback_fault),
    .tripped_i           (tripped),
    .trip_new_i          (trip_new),
    .trip_latched_i      (trip_latched),
    .crc_active_i        (cfg_crc_ref),
    .crc_pending_i       (pair_crc_pending),
    .matched_i           (pair_matched),
    .swap_allow_o        (pair_swap_allow),
    .swap_reject_o       (pair_swap_reject),
    .skip_pulse_i        (pair_skip_pulse),
    .skip_loopback_i     (pair_skip_loopback),
    .role_o              (pair_role),
    .epoch_o             (pair_epoch),
    .side_o              (pair_side_held),
    .out_role_o          (pair_out_role),
    .standby_o           (pair_standby),
    .leave_primary_o     (pair_leave_primary),
    .isolate_resync_o    (pair_isolate_resync),
    .trip_primary_o      (pair_trip_primary),
    .trip_pair_o         (pair_trip),
    .win_req_i           (win_req[WIN_PAIR]),
    .win_rsp_o           (win_rsp[WIN_PAIR]),
    .event_valid_o       (pair_event_valid),
    .event_o             (pair_event),
    .irq_o               (pair_irq)
  );

  ery_dup_cmp u_dup_cmp (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .health_a_i            (health_a_raw),
    .health_b_i            (health_b),
    .probation_count_a_i   (probation_count_a_raw),
    .probation_count_b_i   (probation_count_b),
    .persist_count_a_i     (persist_count_a_raw),
    .persist_count_b_i     (persist_count_b),
    .degraded_remaining_a_i(degraded_remaining_a_raw),
    .degraded_remaining_b_i(degraded_remaining_b),
    .decide_done_a_i       (decide_done_raw),
    .decide_done_b_i       (decide_done_b),
    .cmd_taken_a_i         (sw_cmd_taken),
    .cmd_taken_b_i         (cmd_taken_b),
    .event_valid_a_i       (health_event_valid),
    .event_valid_b_i       (health_event_valid_b),
    .event_a_i             (health_event),
    .event_b_i             (health_event_b),
    .health_next_a_i       (health_next_a),
    .health_next_b_i       (health_next_b),
    .vote_a_valid_i        (vote_a_valid),
    .vote_a_i              (vote_a),
    .vote_b_valid_i        (vote_b_valid),
    .vote_b_i              (vote_b),
    .mismatch_o            (dup_mismatch)
  );

  ery_out_ctrl u_out_ctrl (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .vote_start_i         (vote_start),
    .eval_cycle_i         (eval_cycle),
    .vote_a_valid_i       (vote_a_valid && !voter_busy),
    .vote_a_i             (vote_a),
    .vote_b_valid_i       (vote_b_valid || voter_busy),
    .vote_b_i             (vote_b),
    .tripped_i            (tripped),
    .trip_new_i           (trip_new),
    .out_role_i           (pair_out_role),
    .side_i               (pair_side_held),
    .epoch_i              (pair_epoch),
    .primary_valid_i      (pair_primary_valid),
    .primary_pulse_i      (pair_primary_pulse),
    .pulse_cmd_i          (pulse_cmd),
    .pulse_cmd_taken_o    (pulse_cmd_taken),
    .job_pulse_arm_i      (job_pulse_arm),
    .job_pulse_i          (job_pulse),
    .job_pulse_taken_o    (job_pulse_taken),
    .job_pulse_done_o     (job_pulse_done),
    .job_pulse_result_o   (job_pulse_result),
    .cycle_pulse_o        (out_cycle_pulse),
    .m_tvalid_o           (om_tx_tvalid_o),
    .m_tready_i           (om_tx_tready_i),
    .m_tdata_o            (om_tx_tdata_o),
    .m_tlast_o            (om_tx_tlast_o),
    .s_tvalid_i           (om_rx_tvalid_i),
    .s_tready_o           (om_rx_tready_o),
    .s_tdata_i            (om_rx_tdata_i),
    .s_tlast_i            (om_rx_tlast_i),
    .vote_done_o          (vote_done),
    .frame_start_o        (out_frame_start),
    .frame_end_o          (frame_end),
    .frame_end_tripflag_o (frame_end_tripflag),
    .trip_frame_accepted_o(trip_frame_accepted),
    .readback_alarm_o     (readback_alarm),
    .readback_faults_o    (readback_faults),
    .pulse_result_o       (pulse_result),
    .output_frames_o      (output_frames),
    .payload_crc_o        (out_payload_crc),
    .readback_good_o      (out_readback_good),
    .readback_cycle_o     (out_readback_cycle),
    .readback_checked_o   (out_readback_checked),
    .readback_fault_o     (out_readback_fault),
    .event_valid_o        (out_event_valid),
    .event_o              (out_event)
  );

  // trip causes
  always_comb begin
    trip_cause                  = '0;
    trip_cause[TC_NO_VOTER]     = health_live.trip_no_voter;
    trip_cause[TC_DEGRADED]     = health_live.trip_degraded;
    trip_cause[TC_HASH_SPLIT]   = health_live.trip_hash_split;
    trip_cause[TC_DUP]          = dup_mismatch || selftest_port_fault || restore_fault_q;
    trip_cause[TC_ECC]          = sweep_ecc_trip || xcheck_uncorr || analog_uncorr ||
                                  agreed_uncorr || atab_uncorr || regfile_uncorr ||
                                  march_trip || proof_ecc_uncorr || resync_ecc_uncorr ||
                                  soe_ecc_uncorr;
    trip_cause[TC_CFG_CRC]      = cfg_crc_trip;
    trip_cause[TC_SOFTWARE]     = sw_trip;
    trip_cause[TC_PEER]         = peer_trip;
    trip_cause[TC_PAIR_PRIMARY] = pair_trip_primary;
    trip_cause[TC_PAIR]         = pair_trip;
  end

  ery_safe_state u_safe_state (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .cause_i               (trip_cause),
    .wdog_kick_i           (frame_end),
    .wdog_min_i            (core_cfg.wdog_min),
    .wdog_max_i            (core_cfg.wdog_max),
    .frame_end_i           (frame_end),
    .frame_end_tripflag_i  (frame_end_tripflag),
    .trip_frame_accepted_i (trip_frame_accepted),
    .ack_arm_i             (ack_arm),
    .ack_confirm_i         (ack_confirm),
    .ack_window_i          (core_cfg.ack_window),
    .maint_arm_i           (maint_arm),
    .maint_confirm_i       (maint_confirm),
    .tripped_o             (tripped),
    .trip_new_o            (trip_new),
    .out_enable_o          (out_enable_o),
    .out_enable_n_o        (out_enable_n_o),
    .trip_latched_o        (trip_latched),
    .trip_present_o        (trip_present),
    .maintenance_o         (maintenance),
    .ack_status_o          (ack_status),
    .ack_refused_o         (ack_refused),
    .event_valid_o         (safe_event_valid),
    .event_o               (safe_event)
  );

  // status for the register file
  always_comb begin
    status                     = '0;
    status.cycle               = cycle;
    status.eval_cycle          = eval_cycle;
    status.health              = health_live;
    status.probation_count     = live_held ? live_probation_q : probation_count_a;
    status.persist_count       = live_held ? live_persist_q : persist_count_a;
    status.degraded_remaining  = live_held ? live_remaining_q : degraded_remaining_a;
    status.tripped             = tripped;
    status.maintenance         = maintenance;
    status.trip_latched        = trip_latched;
    status.trip_present        = trip_present;
    status.trip_frame_accepted = trip_frame_accepted;
    status.ack_status          = ack_status;
    status.rx_status           = rx_status;
    status.cmp                 = cmp;
    status.xcheck_alarms       = xcheck_alarms;
    status.analog_alarms       = analog_alarms;
    status.eval_latency        = eval_latency;
    status.eval_latency_max    = eval_latency_max;
    status.ecc_corrected       = ecc_corrected;
    status.ecc_uncorrectable   = ecc_uncorrectable;
    status.readback_alarm      = readback_alarm;
    status.readback_faults     = readback_faults;
    status.pulse_result        = pulse_result;
    status.output_frames       = output_frames;
  end


  logic soe_irq_frozen;
  logic soe_irq_lost;
  logic proof_irq_overdue;

  always_comb begin
    unit_irq                = diag_irq;
    unit_irq[IrqAckRefused] = ack_refused;
    unit_irq[IrqResync]     = resync_irq;
    unit_irq[IrqOverdue]    = proof_irq_overdue;
    unit_irq[IrqSoeFrozen]  = soe_irq_frozen;
    unit_irq[IrqSoeLost]    = soe_irq_lost;
    unit_irq[IrqPeer]       = peer_state_change;
  end

  ery_regfile u_regfile (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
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
    .standby_i        (pair_standby),
    .status_i         (status),
    .cfg_boundary_i   (cfg_boundary),
    .idle_i           (idle),
    .core_cfg_o       (core_cfg),
    .pair_cfg_o       (pair_cfg),
    .crc_pending_o    (pair_crc_pending),
    .matched_o        (pair_matched),
    .swap_allow_i     (pair_swap_allow),
    .swap_reject_i    (pair_swap_reject),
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
    .atab_mt_req_i    (mt_req[RAM_ATAB]),
    .atab_mt_gnt_o    (atab_mt_gnt),
    .atab_mt_access_i (mt_access[RAM_ATAB]),
    .atab_mt_we_i     (mt_we),
    .atab_mt_addr_i   (mt_addr[8:0]),
    .atab_mt_wdata_i  (mt_wdata),
    .atab_mt_rdata_o  (atab_mt_rdata),
    .jtab_mt_req_i    (mt_req[RAM_JTAB]),
    .jtab_mt_gnt_o    (jtab_mt_gnt),
    .jtab_mt_access_i (mt_access[RAM_JTAB]),
    .jtab_mt_we_i     (mt_we),
    .jtab_mt_addr_i   (mt_addr[7:0]),
    .jtab_mt_wdata_i  (mt_wdata),
    .jtab_mt_rdata_o  (jtab_mt_rdata),
    .cmd_o            (sw_cmd),
    .cmd_taken_i      (sw_cmd_taken),
    .sw_trip_o        (sw_trip),
    .ack_arm_o        (ack_arm),
    .ack_confirm_o    (ack_confirm),
    .maint_arm_o      (maint_arm),
    .maint_confirm_o  (maint_confirm),
    .pulse_cmd_o      (pulse_cmd),
    .pulse_cmd_taken_i(pulse_cmd_taken),
    .ecc_uncorr_o     (regfile_uncorr),
    .irq_o            (irq_o)
  );

  ery_resync u_resync (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .tick_i        (tick),
    .cycle_i       (cycle),
    .eval_cycle_i  (eval_cycle),
    .timeout_i     (core_cfg.resync_timeout),
    .standby_i     (pair_standby),
    .leave_primary_i(pair_leave_primary),
    .decide_i      (decide),
    .decide_done_i (decide_done),
    .health_i      (health_a),
    .cmp_i         (cmp),
    .isolate_i     (decide_cmd.isolate),
    .result_o      (resync_result),
    .sweep_valid_i (sweep_valid),
    .sweep_word_i  (sweep_word),
    .side_valid_i  (side_valid),
    .side_type_i   (side_type),
    .side_data_i   (side_data),
    .side_last_i   (side_last),
    .side_ok_i     (side_ok),
    .relearn_o     (rx_relearn),
    .cmd_valid_o   (resync_cmd_valid),
    .cmd_ready_i   (resync_cmd_ready),
    .cmd_hdr_o     (resync_cmd_hdr),
    .cmd_data_o    (resync_cmd_data),
    .cmd_last_o    (resync_cmd_last),
    .cmd_bad_o     (resync_cmd_bad),
    .cmd_sent_i    (resync_cmd_sent),
    .sync_skipped_i(sync_skipped),
    .win_req_i     (win_req[WIN_RESYNC]),
    .win_rsp_o     (win_rsp[WIN_RESYNC]),
    .irq_o         (resync_irq),
    .event_valid_o (resync_event_valid),
    .event_o       (resync_event),
    .ecc_corr_o    (resync_ecc_corr),
    .ecc_uncorr_o  (resync_ecc_uncorr),
    .mt_req_i      (mt_req[RAM_RESYNC]),
    .mt_access_i   (mt_access[RAM_RESYNC]),
    .mt_we_i       (mt_we),
    .mt_addr_i     (mt_addr[8:0]),
    .mt_wdata_i    (mt_wdata[38:0]),
    .mt_rdata_o    (resync_mt_rdata),
    .mt_gnt_o      (resync_mt_gnt)
  );

  ery_diag_sched u_diag_sched (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cfg_boundary_i     (cfg_boundary),
    .idle_i             (idle),
    .idle_left_i        (idle_left),
    .jobs_commit_i      (jobs_commit),
    .standby_i          (pair_standby),
    .out_role_i         (pair_out_role),
    .skip_pulse_o       (pair_skip_pulse),
    .skip_loopback_o    (pair_skip_loopback),
    .jtab_re_o          (jtab_re),
    .jtab_addr_o        (jtab_addr),
    .jtab_rvalid_i      (jtab_rvalid),
    .jtab_rdata_i       (jtab_rdata),
    .jtab_uncorr_i      (jtab_uncorr),
    .exec_entry_o       (exec_entry),
    .exec_job_o         (exec_job),
    .exec_budget_left_o (exec_budget_left),
    .selftest_start_o   (selftest_start),
    .selftest_done_i    (selftest_done),
    .selftest_result_i  (selftest_result),
    .selftest_chan_i    (selftest_chan),
    .march_start_o      (march_start),
    .march_done_i       (march_done),
    .march_result_i     (march_result),
    .march_chan_i       (march_chan),
    .crc_start_o        (crc_start),
    .crc_done_i         (crc_done),
    .crc_result_i       (crc_result),
    .crc_chan_i         (crc_chan),
    .loop_start_o       (loop_start),
    .loop_done_i        (loop_done),
    .loop_result_i      (loop_result),
    .loop_chan_i        (loop_chan),
    .loop_busy_i        (loop_busy),
    .loop_report_i      (loop_report),
    .loop_report_ready_o(loop_report_ready),
    .pulse_arm_o        (job_pulse_arm),
    .pulse_cmd_o        (job_pulse),
    .pulse_done_i       (job_pulse_done),
    .pulse_result_i     (job_pulse_result),
    .job_report_o       (job_report),
    .job_plan_o         (job_plan),
    .plan_done_o        (plan_done),
    .win_req_i          (win_req[WIN_DIAG]),
    .win_rsp_o          (win_rsp[WIN_DIAG]),
    .irq_o              (diag_irq),
    .event_valid_o      (diag_event_valid),
    .event_o            (diag_event)
  );

  ery_cfg_crc u_cfg_crc (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .start_i       (crc_start),
    .entry_i       (exec_entry),
    .budget_left_i (exec_budget_left),
    .done_o        (crc_done),
    .result_o      (crc_result),
    .chan_o        (crc_chan),
    .cfg_re_o      (cfg_re),
    .cfg_bank_o    (cfg_bank),
    .cfg_addr_o    (cfg_addr),
    .cfg_rvalid_i  (cfg_rvalid),
    .cfg_rdata_i   (cfg_rdata),
    .cfg_uncorr_i  (cfg_uncorr),
    .cfg_crc_ref_i (cfg_crc_ref),
    .cfg_crc_trip_o(cfg_crc_trip)
  );

  ery_loopback u_loopback (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cycle_i       (cycle),
    .cfg_boundary_i(cfg_boundary),
    .start_i       (loop_start),
    .entry_i       (exec_entry),
    .job_i         (exec_job),
    .budget_left_i (exec_budget_left),
    .done_o        (loop_done),
    .result_o      (loop_result),
    .chan_o        (loop_chan),
    .busy_o        (loop_busy),
    .report_o      (loop_report),
    .report_ready_i(loop_report_ready),
    .cmd_valid_o   (loop_cmd_valid),
    .cmd_ready_i   (loop_cmd_ready),
    .cmd_hdr_o     (loop_cmd_hdr),
    .cmd_data_o    (loop_cmd_data),
    .cmd_last_o    (loop_cmd_last),
    .side_valid_i  (side_valid),
    .side_type_i   (side_type),
    .side_data_i   (side_data),
    .side_last_i   (side_last),
    .side_ok_i     (side_ok)
  );

  ery_march u_march (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .start_i      (march_start),
    .entry_i      (exec_entry),
    .budget_left_i(exec_budget_left),
    .eval_bank_i  (eval_bank),
    .done_o       (march_done),
    .result_o     (march_result),
    .chan_o       (march_chan),
    .march_trip_o (march_trip),
    .mt_req_o     (mt_req),
    .mt_gnt_i     (mt_gnt),
    .mt_access_o  (mt_access),
    .mt_we_o      (mt_we),
    .mt_bank_o    (mt_bank),
    .mt_addr_o    (mt_addr),
    .mt_wdata_o   (mt_wdata),
    .mt_rdata_i   (mt_rdata)
  );

  // march grants and read data by RAM number
  always_comb begin
    mt_gnt   = '0;
    mt_rdata = '0;
    for (int c = 0; c < NumChan; c++) begin
      mt_gnt[int'(RAM_IMAGE0)+c]   = img_mt_gnt[c];
      mt_rdata[int'(RAM_IMAGE0)+c] = 72'(img_test_rdata[c]);
    end
    mt_gnt[RAM_AGREED]   = agreed_mt_gnt;
    mt_rdata[RAM_AGREED] = 72'(agreed_mt_rdata);
    mt_gnt[RAM_XCHECK]   = xcheck_mt_gnt;
    mt_rdata[RAM_XCHECK] = 72'(xcheck_mt_rdata);
    mt_gnt[RAM_ANALOG]   = analog_mt_gnt;
    mt_rdata[RAM_ANALOG] = 72'(analog_mt_rdata);
    mt_gnt[RAM_ATAB]     = atab_mt_gnt;
    mt_rdata[RAM_ATAB]   = atab_mt_rdata;
    mt_gnt[RAM_JTAB]     = jtab_mt_gnt;
    mt_rdata[RAM_JTAB]   = jtab_mt_rdata;
    mt_gnt[RAM_RESYNC]   = resync_mt_gnt;
    mt_rdata[RAM_RESYNC] = 72'(resync_mt_rdata);
    mt_gnt[RAM_PROOF]    = proof_mt_gnt;
    mt_rdata[RAM_PROOF]  = proof_mt_rdata;
    mt_gnt[RAM_SOE]      = soe_mt_gnt;
    mt_rdata[RAM_SOE]    = soe_mt_rdata;
  end

  ery_diag_port u_diag_port (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .tck_i           (tck_i),
    .trst_ni         (trst_ni),
    .sys_rst_ni      (rst_ni),
    .tms_i           (tms_i),
    .tdi_i           (tdi_i),
    .tdo_o           (tdo_o),
    .tdo_oe_o        (tdo_oe_o),
    .trng_data_i     (trng_data_i),
    .trng_valid_i    (trng_valid_i),
    .trng_ready_o    (trng_ready_o),
    .trng_health_ok_i(trng_health_ok_i),
    .otp_key_i       (otp_key_i),
    .otp_key_valid_i (otp_key_valid_i),
    .dap_req_o       (dap_req),
    .dap_we_o        (dap_we),
    .dap_addr_o      (dap_addr),
    .dap_wdata_o     (dap_wdata),
    .dap_gnt_i       (dap_gnt),
    .dap_rvalid_i    (dap_rvalid),
    .dap_rdata_i     (dap_rdata),
    .dap_err_i       (dap_err),
    .dap_err_reason_i(dap_err_reason),
    .win_req_i       (win_req[WIN_PORT]),
    .win_rsp_o       (win_rsp[WIN_PORT]),
    .event_valid_o   (port_event_valid),
    .event_o         (port_event)
  );

  // event sources in recording order
  always_comb begin
    soe_valid            = '0;
    soe_event            = '0;
    soe_valid[ES_SAFE]   = safe_event_valid;
    soe_event[ES_SAFE]   = safe_event;
    soe_valid[ES_HEALTH] = health_event_valid && !health_busy;
    soe_event[ES_HEALTH] = health_event;
    soe_valid[ES_OUT]    = out_event_valid;
    soe_event[ES_OUT]    = out_event;
    soe_valid[ES_RESYNC] = resync_event_valid;
    soe_event[ES_RESYNC] = resync_event;
    soe_valid[ES_DIAG]   = diag_event_valid;
    soe_event[ES_DIAG]   = diag_event;
    soe_valid[ES_PORT]   = port_event_valid;
    soe_event[ES_PORT]   = port_event;
    soe_valid[ES_PEER]   = peer_event_valid;
    soe_event[ES_PEER]   = peer_event;
    soe_valid[ES_PAIR]   = pair_event_valid;
    soe_event[ES_PAIR]   = pair_event;
  end

  ery_soe u_soe (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .event_valid_i     (soe_valid),
    .event_i           (soe_event),
    .usec_i            (usec),
    .sec_i             (sec),
    .posttrip_records_i(core_cfg.posttrip_records),
    .no_voter_i        (health_live.trip_no_voter),
    .win_req_i         (win_req[WIN_SOE]),
    .win_rsp_o         (win_rsp[WIN_SOE]),
    .irq_frozen_o      (soe_irq_frozen),
    .irq_lost_o        (soe_irq_lost),
    .init_done_o       (soe_init_done),
    .ecc_uncorr_o      (soe_ecc_uncorr),
    .mt_req_i          (mt_req[RAM_SOE]),
    .mt_gnt_o          (soe_mt_gnt),
    .mt_access_i       (mt_access[RAM_SOE]),
    .mt_we_i           (mt_we),
    .mt_addr_i         (mt_addr),
    .mt_wdata_i        (mt_wdata),
    .mt_rdata_o        (soe_mt_rdata)
  );

  ery_proof_track u_proof_track (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cycle_i      (cycle),
    .jobs_commit_i(jobs_commit),
    .job_report_i (job_report),
    .job_plan_i   (job_plan),
    .plan_done_i  (plan_done),
    .win_req_i    (win_req[WIN_PROOF]),
    .win_rsp_o    (win_rsp[WIN_PROOF]),
    .irq_overdue_o(proof_irq_overdue),
    .ecc_corr_o   (proof_ecc_corr),
    .ecc_uncorr_o (proof_ecc_uncorr),
    .init_done_o  (proof_init_done),
    .mt_req_i     (mt_req[RAM_PROOF]),
    .mt_gnt_o     (proof_mt_gnt),
    .mt_access_i  (mt_access[RAM_PROOF]),
    .mt_we_i      (mt_we),
    .mt_addr_i    (mt_addr[8:0]),
    .mt_wdata_i   (mt_wdata),
    .mt_rdata_o   (proof_mt_rdata)
  );

  // outputs with no consumer
  assign unused_outputs = ^{
    resync_ecc_corr, proof_ecc_corr, job_pulse_taken, cmd_sent, eval_busy, win_close, sweep_done,
    sec_tick
  };

  // every RAM is clear before the first tick
  `ERY_ASSERT(a_ram_init_before_tick,
              tick |-> &{img_init_done, xcheck_init_done, analog_init_done, agreed_init_done,
                         soe_init_done, proof_init_done},
              clk_i, rst_n)

  // Receivers raise tready on the first clock after reset and keep it high. The attempt is
  // gated by the sampled reset, because disable iff reads the current value and so does not
  // cover the attempt on the release edge, which would demand tready one clock early.
  `ERY_ASSERT(a_rx_ready, rst_n |=> (&ch_rx_tready_o) && peer_rx_tready_o && pair_rx_tready_o,
              clk_i, rst_n)
  `ERY_ASSERT(a_enable_pair, out_enable_o == !out_enable_n_o, clk_i, rst_n)
  `ERY_ASSERT(a_tripped_disabled, tripped |-> ##2 !out_enable_o, clk_i, rst_n)

endmodule
