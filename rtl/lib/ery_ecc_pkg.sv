package ery_ecc_pkg;

  localparam int unsigned ECC39_DATA_WIDTH = 32;
  localparam int unsigned ECC39_CHECK_WIDTH = 7;
  localparam int unsigned ECC39_WIDTH = ECC39_DATA_WIDTH + ECC39_CHECK_WIDTH;
  localparam int unsigned ECC72_DATA_WIDTH = 64;
  localparam int unsigned ECC72_CHECK_WIDTH = 8;
  localparam int unsigned ECC72_WIDTH = ECC72_DATA_WIDTH + ECC72_CHECK_WIDTH;

  // Check bit k covers the data bits set in mask k. The (39,32) columns are 32 of the 35
  // weight-3 patterns of 7 bits, leaving out {0,1,2}, {3,4,5} and {0,1,6} so that the rows
  // carry 13 or 14 ones. The (72,64) columns are all 56 weight-3 patterns of 8 bits followed
  // by the 8 rotations of {0,1,2,3,4}, which gives every row 26 ones.
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_0 = 32'h0000_1FFF;
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_1 = 32'h007F_E007;
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_2 = 32'h1F81_E078;
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_3 = 32'h638E_2389;
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_4 = 32'hACB2_4C92;
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_5 = 32'hD554_9524;
  localparam logic [ECC39_DATA_WIDTH-1:0] ECC39_MASK_6 = 32'hFA69_1A40;

  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_0 = 64'hF100_0000_001F_FFFF;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_1 = 64'hE300_000F_FFE0_003F;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_2 = 64'hC700_3FF0_03E0_07C1;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_3 = 64'h8F0F_C0F0_3C20_7842;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_4 = 64'h1F71_C711_C443_8884;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_5 = 64'h3EB6_5926_488C_9108;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_6 = 64'h7CDA_AA4A_9115_2210;
  localparam logic [ECC72_DATA_WIDTH-1:0] ECC72_MASK_7 = 64'hF8ED_348D_221A_4420;

  function automatic logic [ECC39_DATA_WIDTH-1:0] ecc39_mask(int unsigned k);
    case (k)
      0: return ECC39_MASK_0;
      1: return ECC39_MASK_1;
      2: return ECC39_MASK_2;
      3: return ECC39_MASK_3;
      4: return ECC39_MASK_4;
      5: return ECC39_MASK_5;
      default: return ECC39_MASK_6;
    endcase
  endfunction

  function automatic logic [ECC72_DATA_WIDTH-1:0] ecc72_mask(int unsigned k);
    case (k)
      0: return ECC72_MASK_0;
      1: return ECC72_MASK_1;
      2: return ECC72_MASK_2;
      3: return ECC72_MASK_3;
      4: return ECC72_MASK_4;
      5: return ECC72_MASK_5;
      6: return ECC72_MASK_6;
      default: return ECC72_MASK_7;
    endcase
  endfunction

  typedef struct packed {
    logic [ECC39_DATA_WIDTH-1:0] data;
    logic corrected;
    logic uncorrectable;
  } ecc39_dec_t;

  typedef struct packed {
    logic [ECC72_DATA_WIDTH-1:0] data;
    logic corrected;
    logic uncorrectable;
  } ecc72_dec_t;

  function automatic logic [ECC39_WIDTH-1:0] ecc39_encode(logic [ECC39_DATA_WIDTH-1:0] data);
    logic [ECC39_CHECK_WIDTH-1:0] check;
    for (int k = 0; k < ECC39_CHECK_WIDTH; k++) begin
      check[k] = ^(data & ecc39_mask(k));
    end
    return {check, data};
  endfunction

  function automatic ecc39_dec_t ecc39_decode(logic [ECC39_WIDTH-1:0] codeword);
    logic [ECC39_DATA_WIDTH-1:0] data;
    logic [ECC39_DATA_WIDTH-1:0] mask;
    logic [ECC39_CHECK_WIDTH-1:0] syndrome;
    logic [ECC39_DATA_WIDTH-1:0] data_flip;
    logic [ECC39_CHECK_WIDTH-1:0] check_flip;
    ecc39_dec_t result;

    data = codeword[ECC39_DATA_WIDTH-1:0];
    syndrome = codeword[ECC39_WIDTH-1:ECC39_DATA_WIDTH];
    data_flip = '1;

    // A data bit is in error when its column equals the syndrome, so every
    // check bit must agree with that bit's mask.
    for (int k = 0; k < ECC39_CHECK_WIDTH; k++) begin
      mask = ecc39_mask(k);
      syndrome[k] ^= ^(data & mask);
    end
    for (int k = 0; k < ECC39_CHECK_WIDTH; k++) begin
      mask = ecc39_mask(k);
      data_flip &= syndrome[k] ? mask : ~mask;
      check_flip[k] = (syndrome == (ECC39_CHECK_WIDTH'(1) << k));
    end

    result.data = data ^ data_flip;
    result.corrected = (|data_flip) | (|check_flip);
    result.uncorrectable = (|syndrome) & ~result.corrected;
    return result;
  endfunction

  function automatic logic [ECC72_WIDTH-1:0] ecc72_encode(logic [ECC72_DATA_WIDTH-1:0] data);
    logic [ECC72_CHECK_WIDTH-1:0] check;
    for (int k = 0; k < ECC72_CHECK_WIDTH; k++) begin
      check[k] = ^(data & ecc72_mask(k));
    end
    return {check, data};
  endfunction

  function automatic ecc72_dec_t ecc72_decode(logic [ECC72_WIDTH-1:0] codeword);
    logic [ECC72_DATA_WIDTH-1:0] data;
    logic [ECC72_DATA_WIDTH-1:0] mask;
    logic [ECC72_CHECK_WIDTH-1:0] syndrome;
    logic [ECC72_DATA_WIDTH-1:0] data_flip;
    logic [ECC72_CHECK_WIDTH-1:0] check_flip;
    ecc72_dec_t result;

    data = codeword[ECC72_DATA_WIDTH-1:0];
    syndrome = codeword[ECC72_WIDTH-1:ECC72_DATA_WIDTH];
    data_flip = '1;

    // A data bit is in error when its column equals the syndrome, so every
    // check bit must agree with that bit's mask.
    for (int k = 0; k < ECC72_CHECK_WIDTH; k++) begin
      mask = ecc72_mask(k);
      syndrome[k] ^= ^(data & mask);
    end
    for (int k = 0; k < ECC72_CHECK_WIDTH; k++) begin
      mask = ecc72_mask(k);
      data_flip &= syndrome[k] ? mask : ~mask;
      check_flip[k] = (syndrome == (ECC72_CHECK_WIDTH'(1) << k));
    end

    result.data = data ^ data_flip;
    result.corrected = (|data_flip) | (|check_flip);
    result.uncorrectable = (|syndrome) & ~result.corrected;
    return result;
  endfunction

endpackage
