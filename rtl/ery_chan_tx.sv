`include "ery_assert.svh"

module ery_chan_tx
  import ery_pkg::*;
#(
    parameter int unsigned ChanId = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            tick_i,
    input  logic        [              31:0]                cycle_i,
    input  health_out_t                                     health_i,
    input  logic                                            tripped_i,
    input  pair_role_e                                      role_i,
    input  logic                                            side_i,
    input  logic        [PairEpochWidth-1:0]                epoch_i,
    output logic                                            agreed_req_o,
    output logic        [               1:0]                agreed_slot_o,
    output logic        [               7:0]                agreed_index_o,
    input  logic                                            agreed_gnt_i,
    input  logic                                            agreed_rvalid_i,
    input  logic        [     WordWidth-1:0]                agreed_rdata_i,
    input  logic        [   AgreedSlots-1:0]                agreed_valid_i,
    input  logic        [   NumCmdPorts-1:0]                cmd_valid_i,
    output logic        [   NumCmdPorts-1:0]                cmd_ready_o,
    input  cmd_hdr_t    [   NumCmdPorts-1:0]                cmd_hdr_i,
    input  logic        [   NumCmdPorts-1:0][WordWidth-1:0] cmd_data_i,
    input  logic        [   NumCmdPorts-1:0]                cmd_last_i,
    input  logic        [   NumCmdPorts-1:0]                cmd_bad_i,
    output logic        [   NumCmdPorts-1:0]                cmd_sent_o,
    output logic                                            m_tvalid_o,
    input  logic                                            m_tready_i,
    output logic        [     WordWidth-1:0]                m_tdata_o,
    output logic                                            m_tlast_o,
    output logic        [              15:0]                sync_skipped_o
);

  localparam int unsigned SlotWidth = $clog2(AgreedSlots);
  localparam int unsigned IndexWidth = 8;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned StateBits = 4;
  localparam int unsigned PortWidth = (NumCmdPorts > 1) ? $clog2(NumCmdPorts) : 1;
  localparam int unsigned LengthWidth = 16;
  localparam logic [IndexWidth-1:0] LastAgreedIndex = IndexWidth'(AgreedWords - 1);
  localparam int unsigned HeaderRoleLsb = 24;
  localparam int unsigned HeaderSide = 26;

  typedef enum logic [3:0] {
    TX_IDLE,
    TX_CYCLE,
    TX_LENGTH,
    TX_STATUS,
    TX_STATES,
    TX_AGREED,
    TX_CMD_WORD1,
    TX_CMD_WORD2,
    TX_COMMAND,
    TX_CRC
  } tx_state_e;

  // what a tick captures for its SYNC frame
  typedef struct packed {
    logic [31:0]               cycle;
    sys_mode_e                 mode;
    logic                      tripped;
    logic                      no_voter;
    logic                      agreed_valid;
    chan_state_e [NumChan-1:0] state;
    logic [SlotWidth-1:0]      slot;
  } sync_info_t;

  // payload word 0 of a SYNC frame
  typedef struct packed {
    logic [PairEpochWidth-1:0] epoch;
    logic [6:0]                reserved_mid;
    logic                      agreed_valid;
    logic [2:0]                reserved_low;
    logic                      no_voter;
    logic                      tripped;
    sys_mode_e                 mode;
  } sync_status_t;

  tx_state_e state_q;
  tx_state_e state_d;
  logic [IndexWidth-1:0] word_count_q;
  logic [15:0] seq_q;
  logic [15:0] skipped_q;

  // command ports, served in turn
  logic [PortWidth-1:0] port_q;
  logic [PortWidth-1:0] turn_q;
  logic [PortWidth-1:0] pick;
  logic pick_valid;
  logic start_command;
  cmd_hdr_t command_hdr;
  logic [LengthWidth-1:0] payload_count_q;
  logic command_frame_q;
  logic bad_frame_q;

  // pairing fields, taken with the header
  pair_role_e frame_role_q;
  logic frame_side_q;
  logic [PairEpochWidth-1:0] frame_epoch_q;

  // tick capture
  sync_info_t tick_info;
  logic [SlotWidth-1:0] tick_slot;
  logic [3:0] unused_health;
  logic pending_q;
  sync_info_t pending_info_q;
  sync_info_t frame_info_q;

  // agreed data reads
  logic reading;
  logic [IndexWidth-1:0] read_index_q;
  logic in_flight_q;
  logic [FifoDepth-1:0][WordWidth-1:0] fifo_q;
  logic [FifoPtrWidth-1:0] fifo_head_q;
  logic [FifoPtrWidth-1:0] fifo_tail_q;
  logic [FifoCountWidth-1:0] fifo_count_q;
  logic fifo_pop;

  // word choice
  logic load;
  logic word_ok;
  logic [WordWidth-1:0] word;
  logic word_last;
  logic advance;
  logic start_sync;
  logic start_frame;
  sync_status_t status_word;
  chan_state_e [NumChan-1:0] frame_state;
  logic [WordWidth-1:0] states_word;
  logic [WordWidth-1:0] crc;

  // output register
  logic out_valid_q;
  logic [WordWidth-1:0] out_data_q;
  logic out_last_q;
  logic out_command_q;
  logic [PortWidth-1:0] out_port_q;

  // tick capture
  assign unused_health = {
    health_i.startup, health_i.trip_no_voter, health_i.trip_degraded, health_i.trip_hash_split
  };
  assign tick_slot = SlotWidth'(cycle_i - 32'd2);

  always_comb begin
    tick_info              = '0;
    tick_info.cycle        = cycle_i;
    tick_info.mode         = health_i.mode;
    tick_info.tripped      = tripped_i;
    tick_info.no_voter     = health_i.voting == '0;
    tick_info.agreed_valid = agreed_valid_i[tick_slot];
    tick_info.state        = health_i.state;
    tick_info.slot         = tick_slot;
  end

  // A tick that finds the previous SYNC frame still waiting replaces it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      pending_info_q <= '0;
      frame_info_q   <= '0;
      skipped_q      <= '0;
    end else begin
      if (tick_i) begin
        pending_q      <= 1'b1;
        pending_info_q <= tick_info;
        if (pending_q && !start_sync && skipped_q != '1) begin
          skipped_q <= skipped_q + 16'd1;
        end
      end else if (start_sync) begin
        pending_q <= 1'b0;
      end
      if (start_sync) begin
        frame_info_q <= pending_info_q;
      end
    end
  end

  // agreed reads run ahead of the link, bounded by free fifo space
  assign reading = (state_q == TX_CYCLE || state_q == TX_LENGTH || state_q == TX_STATUS ||
                    state_q == TX_STATES || state_q == TX_AGREED) &&
                   frame_info_q.agreed_valid && 32'(read_index_q) < AgreedWords;

  assign agreed_req_o = reading && 32'(fifo_count_q) + 32'(in_flight_q) < FifoDepth;
  assign agreed_slot_o = frame_info_q.slot;
  assign agreed_index_o = read_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      in_flight_q  <= 1'b0;
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      in_flight_q <= agreed_gnt_i;
      if (start_sync) begin
        read_index_q <= '0;
      end else if (agreed_gnt_i) begin
        read_index_q <= read_index_q + IndexWidth'(1);
      end
      fifo_tail_q  <= fifo_tail_q + FifoPtrWidth'(agreed_rvalid_i);
      fifo_head_q  <= fifo_head_q + FifoPtrWidth'(fifo_pop);
      fifo_count_q <= fifo_count_q + FifoCountWidth'(agreed_rvalid_i) - FifoCountWidth'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (agreed_rvalid_i) begin
      fifo_q[fifo_tail_q] <= agreed_rdata_i;
    end
  end

  // payload words 0 and 1
  always_comb begin
    status_word              = '0;
    status_word.mode         = frame_info_q.mode;
    status_word.tripped      = frame_info_q.tripped;
    status_word.no_voter     = frame_info_q.no_voter;
    status_word.agreed_valid = frame_info_q.agreed_valid;
    status_word.epoch        = frame_epoch_q;

    frame_state              = frame_info_q.state;
    states_word              = '0;
    for (int c = 0; c < NumChan; c++) begin
      states_word[c*StateBits+:$bits(chan_state_e)] = frame_state[c];
    end
  end

  // command port choice, the port after the last one served goes first
  always_comb begin
    pick       = turn_q;
    pick_valid = 1'b0;
    for (int i = NumCmdPorts - 1; i >= 0; i--) begin
      logic [PortWidth-1:0] port;
      port = PortWidth'((32'(turn_q) + 32'(i)) % NumCmdPorts);
      if (cmd_valid_i[port]) begin
        pick       = port;
        pick_valid = 1'b1;
      end
    end
  end

  assign command_hdr = cmd_hdr_i[port_q];

  // next word of the frame
  assign load = !out_valid_q || m_tready_i;

  // role and side in word 2 of every frame
  logic [WordWidth-1:0] sync_word2;
  logic [WordWidth-1:0] command_word2;

  always_comb begin
    hdr_word2_t length;
    length                                  = '0;
    length.length                           = 16'(SyncPayloadWords);
    sync_word2                              = length;
    command_word2                           = command_hdr.word2;
    sync_word2[HeaderSide:HeaderRoleLsb]    = {frame_side_q, frame_role_q};
    command_word2[HeaderSide:HeaderRoleLsb] = {frame_side_q, frame_role_q};
  end

  always_comb begin
    hdr_word0_t header;

    header     = '0;
    header.id  = 8'(ChanId);
    header.seq = seq_q;

    word       = '0;
    word_ok    = 1'b0;
    word_last  = 1'b0;
    start_sync = 1'b0;
    state_d    = state_q;
    case (state_q)
      TX_IDLE: begin
        if (pending_q) begin
          header.ftype = FT_SYNC;
          word         = header;
          word_ok      = 1'b1;
          start_sync   = load;
          state_d      = TX_CYCLE;
        end else if (pick_valid) begin
          header.ftype = cmd_hdr_i[pick].ftype;
          word         = header;
          word_ok      = 1'b1;
          state_d      = TX_CMD_WORD1;
        end
      end
      TX_CYCLE: begin
        word    = frame_info_q.cycle;
        word_ok = 1'b1;
        state_d = TX_LENGTH;
      end
      TX_LENGTH: begin
        word    = sync_word2;
        word_ok = 1'b1;
        state_d = TX_STATUS;
      end
      TX_STATUS: begin
        word    = status_word;
        word_ok = 1'b1;
        state_d = TX_STATES;
      end
      TX_STATES: begin
        word    = states_word;
        word_ok = 1'b1;
        state_d = TX_AGREED;
      end
      TX_AGREED: begin
        if (frame_info_q.agreed_valid) begin
          word    = fifo_q[fifo_head_q];
          word_ok = fifo_count_q != '0;
        end else begin
          word_ok = 1'b1;
        end
        if (word_count_q == LastAgreedIndex) begin
          state_d = TX_CRC;
        end
      end
      TX_CMD_WORD1: begin
        word    = command_hdr.word1;
        word_ok = 1'b1;
        state_d = TX_CMD_WORD2;
      end
      TX_CMD_WORD2: begin
        word    = command_word2;
        word_ok = 1'b1;
        state_d = TX_COMMAND;
      end
      TX_COMMAND: begin
        word    = cmd_data_i[port_q];
        word_ok = cmd_valid_i[port_q];
        if (cmd_last_i[port_q]) begin
          state_d = TX_CRC;
        end
      end
      // a frame that carried a word flagged bad goes out with its check word inverted
      TX_CRC: begin
        word      = bad_frame_q ? ~crc : crc;
        word_ok   = 1'b1;
        word_last = 1'b1;
        state_d   = TX_IDLE;
      end
      default: begin
        state_d = TX_IDLE;
      end
    endcase
  end

  assign advance       = load && word_ok;
  assign start_frame   = advance && state_q == TX_IDLE;
  assign start_command = start_frame && !start_sync;
  assign fifo_pop      = advance && state_q == TX_AGREED && frame_info_q.agreed_valid;

  always_comb begin
    cmd_ready_o = '0;
    cmd_sent_o = '0;
    cmd_ready_o[port_q] = load && state_q == TX_COMMAND;
    cmd_sent_o[out_port_q] = out_valid_q && m_tready_i && out_last_q && out_command_q;
  end

  ery_crc32c u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start_frame),
      .valid_i(advance && state_q != TX_CRC),
      .data_i (word),
      .crc_o  (crc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= TX_IDLE;
      word_count_q    <= '0;
      seq_q           <= '0;
      out_valid_q     <= 1'b0;
      out_data_q      <= '0;
      out_last_q      <= 1'b0;
      out_command_q   <= 1'b0;
      out_port_q      <= '0;
      port_q          <= '0;
      turn_q          <= '0;
      payload_count_q <= '0;
      command_frame_q <= 1'b0;
      bad_frame_q     <= 1'b0;
      frame_role_q    <= ROLE_ALONE;
      frame_side_q    <= 1'b0;
      frame_epoch_q   <= '0;
    end else begin
      if (start_frame) begin
        command_frame_q <= !start_sync;
        bad_frame_q     <= 1'b0;
        frame_role_q    <= role_i;
        frame_side_q    <= side_i && role_i != ROLE_ALONE;
        frame_epoch_q   <= epoch_i;
      end else if (advance && state_q == TX_COMMAND && cmd_bad_i[port_q]) begin
        bad_frame_q <= 1'b1;
      end
      if (start_command) begin
        port_q <= pick;
        turn_q <= PortWidth'((32'(pick) + 1) % NumCmdPorts);
        payload_count_q <= '0;
      end else if (advance && state_q == TX_COMMAND) begin
        payload_count_q <= payload_count_q + 1'b1;
      end
      if (advance) begin
        state_q <= state_d;
      end
      if (start_frame) begin
        seq_q        <= seq_q + 16'd1;
        word_count_q <= '0;
      end else if (advance && state_q == TX_AGREED) begin
        word_count_q <= word_count_q + IndexWidth'(1);
      end
      if (load) begin
        out_valid_q <= word_ok;
        out_data_q <= word;
        out_last_q <= word_last;
        out_command_q <= (state_q == TX_IDLE) ? !start_sync : command_frame_q;
        out_port_q <= start_command ? pick : port_q;
      end
    end
  end

  assign m_tvalid_o     = out_valid_q;
  assign m_tdata_o      = out_data_q;
  assign m_tlast_o      = out_last_q;
  assign sync_skipped_o = skipped_q;

  `ERY_ASSERT_KNOWN(RoleKnown_A, {role_i, side_i}, clk_i, rst_ni)
  `ERY_ASSERT_KNOWN(ControlKnown_A, {tick_i, m_tready_i, agreed_gnt_i, agreed_rvalid_i, cmd_valid_i
                    }, clk_i, rst_ni)
  `ERY_ASSERT(OutputHeld_A, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(m_tdata_o)
                            && $stable(m_tlast_o), clk_i, rst_ni)
  `ERY_ASSERT(
      CommandHeld_A,
      cmd_valid_i[port_q] && !cmd_ready_o[port_q] && state_q == TX_COMMAND |=> cmd_valid_i[port_q],
      clk_i, rst_ni)
  `ERY_ASSERT(
      CommandHeaderHeld_A,
      state_q == TX_CMD_WORD1 || state_q == TX_CMD_WORD2 || state_q == TX_COMMAND && !(advance && cmd_last_i[port_q]) |=> $stable
      (command_hdr), clk_i, rst_ni)
  `ERY_ASSERT(
      CommandLength_A,
      advance && state_q == TX_COMMAND && cmd_last_i[port_q] |-> payload_count_q + 1'b1 == command_hdr.word2.length,
      clk_i, rst_ni)
  `ERY_ASSERT(CommandWaitsForSync_A, start_frame && pending_q |-> start_sync, clk_i, rst_ni)
  `ERY_ASSERT(SentIsCommandEnd_A, cmd_sent_o != '0 |-> m_tvalid_o && m_tready_i && m_tlast_o,
              clk_i, rst_ni)
  `ERY_ASSERT(GrantRequested_A, agreed_gnt_i |-> agreed_req_o, clk_i, rst_ni)
  `ERY_ASSERT(DataAfterGrant_A, agreed_rvalid_i |-> in_flight_q, clk_i, rst_ni)
  `ERY_ASSERT(FifoNoOverflow_A, 32'(fifo_count_q) + 32'(agreed_rvalid_i) <= FifoDepth, clk_i,
              rst_ni)
  `ERY_ASSERT(FifoEmptyAtStart_A, start_frame |-> fifo_count_q == '0 && !in_flight_q, clk_i, rst_ni)
  `ERY_ASSERT(
      ReadsMatchWords_A,
      state_q == TX_CRC && frame_info_q.agreed_valid |-> 32'(read_index_q) == AgreedWords && fifo_count_q == '0,
      clk_i, rst_ni)
  `ERY_ASSERT(AgreedCountRange_A, state_q == TX_AGREED |-> word_count_q <= LastAgreedIndex, clk_i,
              rst_ni)
  `ERY_ASSERT(BadOnlyInCommand_A, bad_frame_q |-> command_frame_q, clk_i, rst_ni)
  `ERY_COVER(SyncSkipped_C, tick_i && pending_q && !start_sync, clk_i, rst_ni)
  `ERY_COVER(SyncAfterCommand_C, start_sync && $past(state_q == TX_CRC), clk_i, rst_ni)

endmodule
