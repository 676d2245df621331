module ery_tb_peer_bfm
  import ery_pkg::*;
  import ery_tb_pkg::*;
  import ery_tb_peer_pkg::*;
(
  input  logic                 clk_i,

  // telegrams to the block
  output logic                 tx_tvalid_o,
  input  logic                 tx_tready_i,
  output logic [WordWidth-1:0] tx_tdata_o,
  output logic                 tx_tlast_o,

  // telegrams from the block
  input  logic                 rx_tvalid_i,
  output logic                 rx_tready_o,
  input  logic [WordWidth-1:0] rx_tdata_i,
  input  logic                 rx_tlast_i
);

  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueueWords = 8;
  localparam int unsigned SentDepth = 4096;
  localparam int unsigned BlockDepth = 16;
  localparam int unsigned BoundaryLate = 2 * OutputLatencyMax;

  // controls
  bit sending;
  int unsigned period = 6400;
  longint unsigned next_build;
  logic [31:0] send_id;
  logic [31:0] expect_id;
  logic [31:0] seq_next;
  logic [31:0] word[PeerCrossWords];
  bit tripped;
  logic [2:0] mode = MODE_2OO4;
  peer_fault_e fault_next;
  int unsigned delay_clocks;
  int unsigned delay_max;
  bit babble;
  int unsigned ready_pct = 100;
  bit echo_frozen;
  logic [31:0] echo_offset;
  logic [31:0] demand_once[PeerCrossWords];
  bit check_block = 1'b1;

  // transport queue toward the block, whole telegrams with their due clock
  logic [31:0] queue_word[QueueDepth][QueueWords];
  int unsigned queue_length[QueueDepth];
  longint unsigned queue_release[QueueDepth];
  int unsigned queue_head;
  int unsigned queue_tail;
  longint unsigned last_release;
  logic [31:0] held_word[QueueWords];
  bit held_valid;
  int unsigned beat;
  int unsigned babble_left;

  // build clock of every telegram sent, by sequence number
  logic [31:0] sent_seq[SentDepth];
  longint unsigned sent_clock[SentDepth];
  int unsigned sent_count;

  // the block's telegrams, checked once the reference model has evaluated their cycle
  logic [31:0] rx_words[8];
  int unsigned rx_size;
  longint unsigned rx_offer;
  bit rx_offer_seen;
  logic [31:0] block_word[BlockDepth][PeerTelegramWords];
  longint unsigned block_built[BlockDepth];
  int unsigned block_head;
  int unsigned block_tail;
  logic [31:0] echo;
  bit echo_valid;
  logic [31:0] block_seq_next;
  longint unsigned block_last_built;
  logic [31:0] last_block[PeerTelegramWords];
  bit last_block_valid;
  logic [31:0] received[PeerCrossWords];

  // results
  int unsigned telegrams_sent;
  int unsigned telegrams_built;
  int unsigned block_telegrams;
  int unsigned block_checked;
  int unsigned block_crc_failures;
  int unsigned block_cut;
  int unsigned cross_unchecked;
  int unsigned remap_checked;
  int unsigned remap_moved;
  int unsigned bfm_errors;
  int unsigned seen_epoch;

  function automatic void bfm_error(string text);
    bfm_errors++;
    tb_fail({"peer: ", text});
  endfunction

  function automatic void reset_peer();
    sending = 1'b0;
    seq_next = '0;
    foreach (word[k]) word[k] = '1;
    tripped = 1'b0;
    fault_next = PF_NONE;
    delay_clocks = 0;
    delay_max = 0;
    babble = 1'b0;
    echo_frozen = 1'b0;
    echo_offset = '0;
    foreach (demand_once[k]) demand_once[k] = '1;
    foreach (received[k]) received[k] = '1;
    babble_left = 0;
    queue_head = 0;
    queue_tail = 0;
    last_release = 0;
    held_valid = 1'b0;
    beat = 0;
    sent_count = 0;
    rx_size = 0;
    rx_offer_seen = 1'b0;
    block_head = 0;
    block_tail = 0;
    echo = '0;
    echo_valid = 1'b0;
    block_seq_next = '0;
    block_last_built = 0;
    last_block_valid = 1'b0;
  endfunction

  initial begin
    reset_peer();
    send_id = '0;
    expect_id = '0;
    tx_tvalid_o = 1'b0;
    tx_tdata_o = '0;
    tx_tlast_o = 1'b0;
    rx_tready_o = 1'b1;
  end

  // start sending at a random phase of the peer's own cycle
  function automatic void start(int unsigned clocks);
    period = clocks;
    next_build = clk_count + 1 + $urandom_range(clocks - 1, 0);
    sending = 1'b1;
  endfunction

  function automatic longint unsigned built_at(logic [31:0] seq);
    for (int i = 0; i < SentDepth && i < sent_count; i++) begin
      if (sent_seq[(sent_count-1-i)%SentDepth] == seq) return sent_clock[(sent_count-1-i)%SentDepth];
    end
    return 0;
  endfunction

  // transport queue

  function automatic void push(logic [QueueWords-1:0][31:0] words, int unsigned length,
                               longint unsigned due);
    int unsigned slot;
    if (queue_tail - queue_head == QueueDepth) begin
      bfm_error("transport queue full");
      return;
    end
    slot = queue_tail % QueueDepth;
    for (int i = 0; i < QueueWords; i++) queue_word[slot][i] = words[i];
    queue_length[slot] = length;
    if (due < last_release) due = last_release;
    queue_release[slot] = due;
    last_release = due;
    queue_tail++;
  endfunction

  function automatic void build();
    logic [QueueWords-1:0][31:0] words;
    logic [QueueWords-1:0][31:0] other;
    logic [QueueWords-1:0][31:0] kept;
    longint unsigned due;
    int unsigned length;
    peer_fault_e fault;
    fault = fault_next;
    fault_next = PF_NONE;
    words = '0;
    words[0] = telegram_header(tripped, mode, echo_valid ? PEER_OK : PEER_STARTUP);
    if (fault == PF_TYPE) words[0][31:24] = ~PeerTelegramType;
    words[1] = seq_next;
    words[2] = echo + echo_offset;
    for (int k = 0; k < PeerCrossWords; k++) begin
      words[3+k] = tripped ? '0 : word[k] & demand_once[k];
      demand_once[k] = '1;
    end
    words[5] = telegram_crc(fault == PF_FOREIGN_ID ? send_id ^ 32'h5A5A_0001 : send_id, words[0],
                            words[1], words[2], words[3], words[4]);
    sent_seq[sent_count%SentDepth] = seq_next;
    sent_clock[sent_count%SentDepth] = clk_count;
    sent_count++;
    seq_next++;
    telegrams_built++;
    length = PeerTelegramWords;
    due = clk_count + delay_clocks;
    if (delay_max != 0) due = clk_count + $urandom_range(delay_max, 0);
    case (fault)
      PF_CORRUPT: words[$urandom_range(4, 0)] ^= 32'h1 << $urandom_range(31, 0);
      PF_SHORT: length = PeerTelegramWords - 1;
      PF_LONG: begin
        words[6] = 32'h0BAD_0BAD;
        length = PeerTelegramWords + 1;
      end
      PF_INSERT: begin
        for (int i = 0; i < QueueWords; i++) other[i] = $urandom();
        push(other, PeerTelegramWords, due);
      end
      PF_REFLECT: begin
        if (!last_block_valid) bfm_error("no telegram of the block to reflect");
        other = '0;
        for (int i = 0; i < PeerTelegramWords; i++) other[i] = last_block[i];
        push(other, PeerTelegramWords, due);
      end
      default: ;
    endcase
    if (fault == PF_DELETE) return;
    if (fault == PF_REORDER) begin
      for (int i = 0; i < QueueWords; i++) held_word[i] = words[i];
      held_valid = 1'b1;
      return;
    end
    push(words, length, due);
    if (fault == PF_REPEAT) push(words, length, due);
    if (held_valid) begin
      for (int i = 0; i < QueueWords; i++) kept[i] = held_word[i];
      push(kept, PeerTelegramWords, due);
      held_valid = 1'b0;
    end
  endfunction

  // the block's telegrams

  function automatic void block_done();
    int unsigned slot;
    logic [31:0] crc;
    if (rx_size != PeerTelegramWords) begin
      bfm_error($sformatf("block telegram of %0d words", rx_size));
      return;
    end
    crc = telegram_crc(expect_id, rx_words[0], rx_words[1], rx_words[2], rx_words[3], rx_words[4]);
    if (crc != rx_words[5]) begin
      block_crc_failures++;
      if (check_block) bfm_error($sformatf("block telegram %0d fails the CRC", rx_words[1]));
    end else begin
      if (!echo_frozen) echo = rx_words[1];
      echo_valid = 1'b1;
      for (int k = 0; k < PeerCrossWords; k++) received[k] = rx_words[3+k];
    end
    for (int i = 0; i < PeerTelegramWords; i++) last_block[i] = rx_words[i];
    last_block_valid = 1'b1;
    if (block_tail - block_head == BlockDepth) begin
      bfm_error("block telegrams not checked");
      return;
    end
    slot = block_tail % BlockDepth;
    for (int i = 0; i < PeerTelegramWords; i++) block_word[slot][i] = rx_words[i];
    block_built[slot] = tb_top.u_peer_ref.built_for(rx_offer);
    block_tail++;
  endfunction

  // cycle whose configuration boundary built the telegram, 0 while its evaluation is missing
  function automatic int unsigned block_cycle(longint unsigned built);
    int unsigned cycle;
    cycle = tb_top.u_model.eval_cycle;
    for (int back = 0; back < 4 && cycle > back; back++) begin
      if (tb_top.u_model.eval_start_of(cycle - back) != 0 &&
          tb_top.u_model.eval_start_of(cycle - back) <= built) return cycle - back;
    end
    return 0;
  endfunction

  function automatic void check_block_telegram(int unsigned slot, int unsigned cycle);
    logic [PeerTelegramWords-1:0][31:0] words;
    logic [31:0] expected;
    longint unsigned built;
    bit trip_known;
    bit trip_then;
    int unsigned group;
    for (int i = 0; i < PeerTelegramWords; i++) words[i] = block_word[slot][i];
    built = block_built[slot];
    block_checked++;
    if (built - tb_top.u_model.eval_start_of(cycle) > BoundaryLate) begin
      bfm_error($sformatf("block telegram built at %0d, %0d clocks after the evaluation start",
                          built, built - tb_top.u_model.eval_start_of(cycle)));
    end
    if (check_block && !tb_top.u_peer_ref.tx_id_ok(built, words)) begin
      bfm_error($sformatf("block telegram %0d not under PEER_TX_ID", words[1]));
    end
    if (words[0][31:24] != PeerTelegramType || (words[0] & 32'h00FF_0CFF) != 0) begin
      bfm_error($sformatf("block telegram header %08h", words[0]));
    end

    // sequence from 0 at each enable
    if (tb_top.u_peer_ref.enabled_clock > block_last_built) block_seq_next = '0;
    if (words[1] != block_seq_next) begin
      bfm_error($sformatf("block telegram sequence %0d, expected %0d", words[1], block_seq_next));
    end
    block_seq_next = words[1] + 1;
    block_last_built = built;
    if (!tb_top.u_peer_ref.echo_ok(built, words[2])) begin
      bfm_error($sformatf("block telegram %0d echoes %0d", words[1], words[2]));
    end

    // header against the reference model at the boundary
    trip_then = tb_top.u_model.tripped_at(built);
    trip_known = !(tb_top.u_model.last_cause_time + 80 > built &&
                   tb_top.u_model.last_cause_time < built + 4) &&
                 !(tb_top.u_model.released_at + 4 > built && tb_top.u_model.released_at < built + 4);
    if (trip_known && words[0][15] != trip_then) begin
      bfm_error($sformatf("block telegram %0d tripped flag %0b, expected %0b", words[1], words[0][15],
                          trip_then));
    end
    if (words[0][14:12] != tb_top.u_model.cycle_mode[cycle%64]) begin
      bfm_error($sformatf("block telegram %0d mode %0d, expected %0d", words[1], words[0][14:12],
                          tb_top.u_model.cycle_mode[cycle%64]));
    end
    if (!tb_top.u_peer_ref.state_ok(built, words[0][9:8])) begin
      bfm_error($sformatf("block telegram %0d link state %0d, model %0d", words[1], words[0][9:8],
                          tb_top.u_peer_ref.state_at(built)));
    end

    // Cross-trip words: the vote before the peer AND, zero while tripped. A boundary that
    // changes the map still sends the groups of the vote pass that ended there.
    for (int k = 0; k < PeerCrossWords; k++) begin
      group = tb_top.u_peer_ref.tx_group_sent(built, k);
      if (!trip_known || (tb_top.u_model.cycle_trip[cycle%64] && !trip_then)) begin
        cross_unchecked++;
        continue;
      end
      expected = trip_then ? '0 : tb_top.u_model.cycle_image[cycle%64][32*group+:32];
      if (tb_top.u_peer_ref.map_changed == built) begin
        remap_checked++;
        if (tb_top.u_peer_ref.tx_group_at(built, k) != group) remap_moved++;
      end
      if (words[3+k] != expected) begin
        bfm_error($sformatf("block telegram %0d cross-trip %0d (group %0d) %08h, expected %08h",
                            words[1], k, group, words[3+k], expected));
      end
    end
  endfunction

  // block telegrams wait for the evaluation of their cycle
  function automatic void check_waiting();
    int unsigned slot;
    int unsigned cycle;
    longint unsigned built;
    while (block_head != block_tail) begin
      slot = block_head % BlockDepth;
      built = block_built[slot];
      cycle = block_cycle(built);
      if (cycle == 0 || (cycle == tb_top.u_model.eval_cycle &&
                         built > tb_top.u_model.eval_start_of(cycle) + BoundaryLate)) begin
        if (clk_count > built + 2 * cfg_period) begin
          bfm_error($sformatf("block telegram built at %0d outside a configuration boundary", built));
          block_head++;
          continue;
        end
        break;
      end
      if (clk_count < built + 4) break;
      check_block_telegram(slot, cycle);
      block_head++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (seen_epoch != reset_epoch) begin
      if (rx_size != 0) block_cut++;
      rx_size = 0;
      rx_offer_seen = 1'b0;
      block_head = block_tail;
      seen_epoch = reset_epoch;
    end

    // receive side
    if (rx_tvalid_i && !rx_offer_seen && rx_size == 0) begin
      rx_offer_seen = 1'b1;
      rx_offer = clk_count;
    end
    if (rx_tvalid_i && rx_tready_o) begin
      if (rx_size < 8) rx_words[rx_size] = rx_tdata_i;
      rx_size++;
      if (rx_tlast_i) begin
        block_telegrams++;
        block_done();
        rx_size = 0;
        rx_offer_seen = 1'b0;
      end
    end
    if (hub_in_reset && rx_size != 0) begin
      block_cut++;
      rx_size = 0;
      rx_offer_seen = 1'b0;
    end
    rx_tready_o <= ($urandom_range(99, 0) < ready_pct);
    check_waiting();

    // transmit side: a beat stays offered until it transfers
    if (tx_tvalid_o && tx_tready_i) begin
      if (tx_tlast_o) telegrams_sent++;
      tx_tvalid_o <= 1'b0;
      tx_tlast_o <= 1'b0;
    end
    if (sending && clk_count >= next_build) begin
      if (!babble) build();
      next_build += period;
    end
    if (!(tx_tvalid_o && !tx_tready_i)) begin
      if (babble || babble_left != 0) begin
        if (babble_left == 0) babble_left = $urandom_range(2, 1);
        babble_left--;
        tx_tvalid_o <= 1'b1;
        tx_tdata_o <= $urandom();
        tx_tlast_o <= (babble_left == 0);
      end else if (queue_head != queue_tail &&
                   clk_count >= queue_release[queue_head%QueueDepth]) begin
        tx_tvalid_o <= 1'b1;
        tx_tdata_o <= queue_word[queue_head%QueueDepth][beat];
        tx_tlast_o <= (beat + 1 == queue_length[queue_head%QueueDepth]);
        beat++;
        if (beat == queue_length[queue_head%QueueDepth]) begin
          beat = 0;
          queue_head++;
        end
      end
    end
  end

  final begin
    if (block_checked != 0) begin
      $display("peer: %0d block telegrams checked, %0d cross-trip words on a map change (%0d of them with the group moved), %0d left unchecked",
               block_checked, remap_checked, remap_moved, cross_unchecked);
    end
  end

endmodule
