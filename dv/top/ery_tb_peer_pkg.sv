package ery_tb_peer_pkg;

  import ery_pkg::*;

  // core bank words of the peer link
  localparam int unsigned CorePeerMap = 14;
  localparam int unsigned CorePeerTxId = 16;
  localparam int unsigned CorePeerRxId = 17;
  localparam int unsigned CorePeerWords = 18;

  localparam logic [31:0] PeerCtrlReset = 32'h0000_0300;
  localparam logic [31:0] PeerWdogReset = 32'd300_000;
  localparam int unsigned PeerWdogMax = 1_048_575;

  // trip cause and interrupt bits
  localparam int unsigned TripPeer = 9;
  localparam int unsigned IrqPeer = 14;
  localparam int unsigned EventPeer = 14;

  // peer link window
  localparam logic [15:0] RegPeerStatus = 16'h900;
  localparam logic [15:0] RegPeerCmd = 16'h904;
  localparam logic [15:0] RegPeerRxSeq = 16'h908;
  localparam logic [15:0] RegPeerTxSeq = 16'h90C;
  localparam logic [15:0] RegPeerMark = 16'h910;
  localparam logic [15:0] RegPeerWdogCount = 16'h914;
  localparam logic [15:0] RegPeerHeld = 16'h918;
  localparam logic [15:0] RegPeerApplied = 16'h920;
  localparam logic [15:0] RegPeerValid = 16'h928;
  localparam logic [15:0] RegPeerErrLen = 16'h92C;
  localparam logic [15:0] RegPeerErrCheck = 16'h930;
  localparam logic [15:0] RegPeerErrSeq = 16'h934;
  localparam logic [15:0] RegPeerTxCount = 16'h938;
  localparam logic [15:0] RegPeerTxReplaced = 16'h93C;

  // reflected form of 0xF4ACFB13
  localparam logic [31:0] Crc32P4Reflected = 32'hC8DF_352F;

  // CRC-32P4 register after one more word, bit 0 first; the start value is the connection ID
  // and the caller inverts the result
  function automatic logic [31:0] crc32p4_next(logic [31:0] crc, logic [31:0] word);
    logic [31:0] next;
    next = crc ^ word;
    for (int b = 0; b < 32; b++) next = next[0] ? ((next >> 1) ^ Crc32P4Reflected) : (next >> 1);
    return next;
  endfunction

  function automatic logic [31:0] telegram_crc(logic [31:0] id, logic [31:0] w0, logic [31:0] w1,
                                               logic [31:0] w2, logic [31:0] w3, logic [31:0] w4);
    logic [31:0] crc;
    crc = crc32p4_next(id, w0);
    crc = crc32p4_next(crc, w1);
    crc = crc32p4_next(crc, w2);
    crc = crc32p4_next(crc, w3);
    crc = crc32p4_next(crc, w4);
    return ~crc;
  endfunction

  function automatic logic [31:0] telegram_header(bit tripped, logic [2:0] mode, logic [1:0] state);
    return {PeerTelegramType, 8'h00, tripped, mode, 2'b00, state, 8'h00};
  endfunction

  // later or equal in sequence order, modulo 2^32
  function automatic bit seq_reached(logic [31:0] value, logic [31:0] mark);
    logic [31:0] diff;
    diff = value - mark;
    return !diff[31];
  endfunction

  // transport faults the peer model injects
  typedef enum int {
    PF_NONE,
    PF_CORRUPT,
    PF_FOREIGN_ID,
    PF_REFLECT,
    PF_REPEAT,
    PF_DELETE,
    PF_INSERT,
    PF_REORDER,
    PF_SHORT,
    PF_LONG,
    PF_TYPE
  } peer_fault_e;

endpackage
