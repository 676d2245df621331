package ery_crc_pkg;

  localparam int unsigned CRC_WORD_WIDTH = 32;

  // reflected polynomials, shifted out lsb first
  localparam logic [31:0] CRC32C_POLY = 32'h82F63B78;
  localparam logic [63:0] CRC64_POLY = 64'hC96C5795D7870F42;
  localparam logic [31:0] CRC32P4_POLY = 32'hC8DF352F;

  localparam logic [31:0] CRC32C_INIT = 32'hFFFF_FFFF;
  localparam logic [63:0] CRC64_INIT = 64'hFFFF_FFFF_FFFF_FFFF;

  // Bits go in from bit 0 upwards, which is byte 0 first, lsb first.
  function automatic logic [31:0] crc32c_word(logic [31:0] crc, logic [CRC_WORD_WIDTH-1:0] word);
    logic [31:0] state;
    state = crc ^ word;
    for (int i = 0; i < CRC_WORD_WIDTH; i++) begin
      state = (state >> 1) ^ (state[0] ? CRC32C_POLY : 32'h0);
    end
    return state;
  endfunction

  function automatic logic [31:0] crc32p4_word(logic [31:0] crc, logic [CRC_WORD_WIDTH-1:0] word);
    logic [31:0] state;
    state = crc ^ word;
    for (int i = 0; i < CRC_WORD_WIDTH; i++) begin
      state = (state >> 1) ^ (state[0] ? CRC32P4_POLY : 32'h0);
    end
    return state;
  endfunction

  function automatic logic [63:0] crc64_word(logic [63:0] crc, logic [CRC_WORD_WIDTH-1:0] word);
    logic [63:0] state;
    state = crc ^ {32'h0, word};
    for (int i = 0; i < CRC_WORD_WIDTH; i++) begin
      state = (state >> 1) ^ (state[0] ? CRC64_POLY : 64'h0);
    end
    return state;
  endfunction

endpackage
