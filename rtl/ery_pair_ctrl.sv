`include "ery_assert.svh"

module ery_pair_ctrl
  import ery_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // pair link
    input  logic                                      s_tvalid_i,
    output logic                                      s_tready_o,
    input  logic            [WordWidth-1:0]           s_tdata_i,
    input  logic                                      s_tlast_i,
    output logic                                      m_tvalid_o,
    input  logic                                      m_tready_i,
    output logic            [WordWidth-1:0]           m_tdata_o,
    output logic                                      m_tlast_o,
    input  logic                                      side_i,
    // configuration
    input  pair_cfg_t                                 cfg_i,
    input  logic            [31:0]                    period_i,
    input  logic                                      cfg_boundary_i,
    input  logic                                      us_tick_i,
    // sequencer
    input  logic                                      tick_i,
    input  logic            [31:0]                    cycle_i,
    input  logic            [31:0]                    since_tick_i,
    input  logic                                      eval_start_i,
    input  logic            [31:0]                    eval_cycle_i,
    input  logic                                      vote_ready_i,
    input  logic                                      vote_start_i,
    output logic                                      vote_wait_o,
    output logic                                      vote_go_o,
    output logic                                      tick_adjust_valid_o,
    output logic signed     [PairTickWidth:0]         tick_adjust_o,
    output logic                                      cycle_load_valid_o,
    output logic            [31:0]                    cycle_load_o,
    // health decision
    input  health_result_t                            health_i,
    output logic                                      health_load_o,
    output health_result_t                            health_load_result_o,
    // analog selection
    input  logic            [NumAnalog-1:0]           analog_trip_i,
    input  logic            [NumGroups-1:0]           analog_group_trip_i,
    output logic                                      analog_load_o,
    output logic            [NumAnalog-1:0]           analog_trip_o,
    // words of the primary for this vote pass
    output logic                                      primary_valid_o,
    output logic            [NumGroups-1:0]           primary_group_trip_o,
    output logic            [PeerCrossWords-1:0][31:0] primary_applied_o,
    output pulse_cmd_t                                primary_pulse_o,
    // peer link
    input  peer_mirror_t                              peer_mirror_i,
    input  logic            [PeerCrossWords-1:0][31:0] peer_applied_i,
    output logic                                      peer_mirror_load_o,
    output peer_mirror_t                              peer_mirror_o,
    // output frames and their readback
    input  logic            [31:0]                    payload_crc_i,
    input  pulse_cmd_t                                pulse_i,
    input  logic                                      readback_good_i,
    input  logic            [31:0]                    readback_cycle_i,
    input  logic                                      readback_checked_i,
    input  logic                                      readback_fault_i,
    // safe state
    input  logic                                      tripped_i,
    input  logic                                      trip_new_i,
    input  logic            [NumTripCauses-1:0]       trip_latched_i,
    // configuration banks: core, analog points, jobs
    input  logic            [NumCfgBanks-1:0][31:0]   crc_active_i,
    input  logic            [NumCfgBanks-1:0][31:0]   crc_pending_i,
    input  logic            [NumCfgBanks-1:0]         matched_i,
    output logic            [NumCfgBanks-1:0]         swap_allow_o,
    output logic            [NumCfgBanks-1:0]         swap_reject_o,
    // scheduler jobs reported as not run while STANDBY
    input  logic                                      skip_pulse_i,
    input  logic                                      skip_loopback_i,
    // role
    output pair_role_e                                role_o,
    output logic            [PairEpochWidth-1:0]      epoch_o,
    output logic                                      side_o,
    output pair_role_e                                out_role_o,
    output logic                                      standby_o,
    output logic                                      leave_primary_o,
    output logic                                      isolate_resync_o,
    output logic                                      trip_primary_o,
    output logic                                      trip_pair_o,
    // register window and records
    input  win_req_t                                  win_req_i,
    output win_rsp_t                                  win_rsp_o,
    output logic                                      event_valid_o,
    output event_req_t                                event_o,
    output logic                                      irq_o
);

endmodule
